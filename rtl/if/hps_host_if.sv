// Job pushes, abort, slot load and epoch between the register file and the slot sequencer.
interface hps_host_if;
  import hps_pkg::*;

  // Pushes wait (ready low) during strobe processing
  logic gen_push_valid;
  logic gen_push_ready;
  gen_desc_t gen_push_desc;  // pay_entry is filled in by the slot sequencer
  // UCI payload staging, copied into the payload RAM after a UCI push
  logic [UciPayloadBits-1:0] uci_payload;
  logic pay_free;  // a payload entry is free, registered
  logic pay_busy;  // a copy is in progress, staging writes and UCI pushes wait
  logic srch_push_valid;
  logic srch_push_ready;
  srch_desc_t srch_push_desc;
  logic [QueueIdxW:0] gen_count;
  logic [QueueIdxW:0] srch_count;
  logic [SeqW-1:0] gen_seq;  // sequence number of the next push
  logic [SeqW-1:0] srch_seq;

  logic abort_valid;
  logic abort_ready;
  logic [SlotW-1:0] abort_slot;

  // Slot load, applied at the next strobe
  logic slot_load_armed;
  logic [SlotW-1:0] slot_load_value;
  logic slot_load_taken;

  // Slot begin, one cycle after the strobe and two before slot_start
  logic begin_valid;
  logic [SlotW-1:0] begin_slot;

  // Epoch in force, updated by a commit in the begin cycle
  logic [EpochW-1:0] epoch;

  // Counter events, the last three as a report header leaves the block
  logic late_event;
  logic overrun_event;
  logic table_full_event;
  logic hits_dropped_event;

  modport regs(
      output gen_push_valid,
      output gen_push_desc,
      input gen_push_ready,
      output uci_payload,
      input pay_free,
      input pay_busy,
      output srch_push_valid,
      output srch_push_desc,
      input srch_push_ready,
      input gen_count,
      input srch_count,
      input gen_seq,
      input srch_seq,
      output abort_valid,
      output abort_slot,
      input abort_ready,
      output slot_load_armed,
      output slot_load_value,
      input slot_load_taken,
      input begin_valid,
      input begin_slot,
      output epoch,
      input late_event,
      input overrun_event,
      input table_full_event,
      input hits_dropped_event
  );
  modport slot(
      input gen_push_valid,
      input gen_push_desc,
      output gen_push_ready,
      input uci_payload,
      output pay_free,
      output pay_busy,
      input srch_push_valid,
      input srch_push_desc,
      output srch_push_ready,
      output gen_count,
      output srch_count,
      output gen_seq,
      output srch_seq,
      input abort_valid,
      input abort_slot,
      output abort_ready,
      input slot_load_armed,
      input slot_load_value,
      output slot_load_taken,
      output begin_valid,
      output begin_slot,
      input epoch,
      output late_event,
      output overrun_event,
      output table_full_event,
      output hits_dropped_event
  );
  modport monitor(
      input gen_push_valid,
      input gen_push_desc,
      input gen_push_ready,
      input uci_payload,
      input pay_free,
      input pay_busy,
      input srch_push_valid,
      input srch_push_desc,
      input srch_push_ready,
      input gen_count,
      input srch_count,
      input gen_seq,
      input srch_seq,
      input abort_valid,
      input abort_slot,
      input abort_ready,
      input slot_load_armed,
      input slot_load_value,
      input slot_load_taken,
      input begin_valid,
      input begin_slot,
      input epoch,
      input late_event,
      input overrun_event,
      input table_full_event,
      input hits_dropped_event
  );
endinterface
