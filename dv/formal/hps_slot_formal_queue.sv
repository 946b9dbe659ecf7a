module hps_slot_formal_queue
  import hps_pkg::*;
#(
    parameter int unsigned DescW = $bits(gen_desc_t),
    parameter int unsigned Lag = 0,  // the window of tag t is slot t + Lag
    // With one record only the job numbered watch is followed. With a power
    // of two above the jobs a queue can hold every job is followed.
    parameter int unsigned Records = 1,
    localparam int unsigned RecordW = Records > 1 ? $clog2(Records) : 1
) (
    input logic            clk,
    input logic            rst_n,
    input logic [SeqW-1:0] watch,

    // TIMELINE
    input logic              busy,
    input logic              begin_cycle,
    input logic              apply_cycle,
    input logic [ SlotW-1:0] next_slot,
    input logic              loaded,
    input logic [ SlotW-1:0] slot,
    input logic [EpochW-1:0] epoch,
    input logic [EpochW-1:0] epoch_before,
    input logic              abort_take,
    input logic [ SlotW-1:0] abort_slot,
    input logic              abort_kill,
    input logic              abort_apply,

    // PUSH AND DISPATCH
    input logic                    push,
    input logic      [  DescW-1:0] push_desc,
    input logic      [QueueIdxW:0] count,
    input logic      [  SlotW-1:0] push_tag,
    input logic                    job_valid,
    input logic                    job_ready,
    input job_meta_t               job_meta,
    input logic      [  DescW-1:0] job_desc,
    input logic      [    UeW-1:0] cfg_ue,
    input logic                    cfg_parity,
    input ue_cfg_t                 cfg,

    output logic [SeqW-1:0] pushed,
    output logic [SeqW-1:0] handed,
    output logic [SeqW-1:0] outstanding,
    output logic            push_late,
    output logic            hand,
    output logic            checked,

    // RECORD OF THE JOB AT THE HEAD
    output logic              head_pending,
    output logic [ DescW-1:0] head_desc,
    output logic [ SlotW-1:0] head_tag,
    output logic [EpochW-1:0] head_stamp,         // epoch last stamped while queued
    output logic              head_late,
    output logic              head_opened,        // its window was open while pending
    output logic              head_doomed,        // a kill for it has gone out
    output logic              head_abort_seen,
    output logic              head_overrun_seen,
    output logic              head_open,

    // PRESENTATION AND SNAPSHOT
    output logic                  presented,    // a new job is on the dispatch port
    output logic      [  UeW-1:0] read_ue,
    output logic                  read_parity,
    output ue_cfg_t               read_cfg,
    output logic                  prev_valid,
    output logic                  prev_ready,
    output job_meta_t             prev_meta,
    output logic      [DescW-1:0] prev_desc,
    output logic      [ SeqW-1:0] wait_cycles,
    output logic                  eligible
);

  function automatic logic earlier(input logic [SlotW-1:0] slot_a, input logic [SlotW-1:0] slot_b);
    logic [SlotW-1:0] distance;
    distance = slot_diff(slot_a, slot_b);
    return distance[SlotW-1];
  endfunction

  logic [SlotW-1:0] window;
  logic [RecordW-1:0] push_index;
  logic [RecordW-1:0] head_index;
  logic record_push;

  assign window = slot - SlotW'(Lag);
  assign push_index = Records > 1 ? RecordW'(pushed) : '0;
  assign head_index = Records > 1 ? RecordW'(handed) : '0;
  assign record_push = push && (Records > 1 || pushed == watch);
  assign checked = Records > 1 || handed == watch;
  assign hand = job_valid && job_ready;
  assign outstanding = pushed - handed;
  assign push_late = loaded && earlier(push_tag, window);

  // COUNTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed <= '0;
      handed <= '0;
    end else begin
      if (push) begin
        pushed <= pushed + 1'b1;
      end
      if (hand) begin
        handed <= handed + 1'b1;
      end
    end
  end

  // JOB RECORDS
  logic [Records-1:0] pending;
  logic [SeqW-1:0] seq_rec[Records];
  logic [DescW-1:0] desc_rec[Records];
  logic [SlotW-1:0] tag_rec[Records];
  logic [EpochW-1:0] stamp_rec[Records];
  logic [Records-1:0] late_rec;
  logic [Records-1:0] opened_rec;
  logic [Records-1:0] doomed_rec;
  logic [Records-1:0] abort_seen_rec;
  logic [Records-1:0] abort_mark_rec;
  logic [Records-1:0] overrun_seen_rec;
  logic [Records-1:0] queued;

  // A pending job is still in the ring while it is among the last count jobs pushed
  always_comb begin
    for (int index = 0; index < Records; index++) begin
      queued[index] = pending[index] && seq_rec[index] - handed >= outstanding - SeqW'(count);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      late_rec <= '0;
      opened_rec <= '0;
      doomed_rec <= '0;
      abort_seen_rec <= '0;
      abort_mark_rec <= '0;
      overrun_seen_rec <= '0;
      for (int index = 0; index < Records; index++) begin
        seq_rec[index]   <= '0;
        desc_rec[index]  <= '0;
        tag_rec[index]   <= '0;
        stamp_rec[index] <= '0;
      end
    end else begin
      for (int index = 0; index < Records; index++) begin
        abort_mark_rec[index] <= 1'b0;
        if (pending[index]) begin
          if (loaded && tag_rec[index] == window) begin
            opened_rec[index] <= 1'b1;
          end
          // The strobe that begins slot t restamps the queued jobs of tag t
          // that have not ended. No abort is taken in cycles 0 to 3, so the
          // kill of an earlier abort has gone out by the apply cycle.
          if (apply_cycle && queued[index] && next_slot == tag_rec[index] && !late_rec[index] &&
              !doomed_rec[index]) begin
            stamp_rec[index] <= epoch;
          end
          if (begin_cycle && earlier(tag_rec[index], next_slot - SlotW'(Lag))) begin
            overrun_seen_rec[index] <= 1'b1;
            doomed_rec[index] <= 1'b1;
          end
          if (abort_take && tag_rec[index] == abort_slot) begin
            abort_seen_rec[index] <= 1'b1;
            abort_mark_rec[index] <= 1'b1;
          end
          // The abort kill goes out one cycle after the abort is taken
          if (abort_kill && abort_mark_rec[index]) begin
            doomed_rec[index] <= 1'b1;
          end
        end
      end

      if (hand && checked) begin
        pending[head_index] <= 1'b0;
      end

      // A job for the slot before the current one (search only) takes that
      // slot's epoch, every other job the epoch in force
      if (record_push) begin
        pending[push_index] <= 1'b1;
        seq_rec[push_index] <= pushed;
        desc_rec[push_index] <= push_desc;
        tag_rec[push_index] <= push_tag;
        late_rec[push_index] <= push_late;
        opened_rec[push_index] <= 1'b0;
        doomed_rec[push_index] <= 1'b0;
        abort_seen_rec[push_index] <= 1'b0;
        abort_mark_rec[push_index] <= 1'b0;
        overrun_seen_rec[push_index] <= 1'b0;
        if (Lag != 0 && loaded && push_tag == slot - 1'b1) begin
          stamp_rec[push_index] <= epoch_before;
        end else begin
          stamp_rec[push_index] <= epoch;
        end
      end
    end
  end

  assign head_pending = checked && pending[head_index];
  assign head_desc = desc_rec[head_index];
  assign head_tag = tag_rec[head_index];
  assign head_stamp = stamp_rec[head_index];
  assign head_late = late_rec[head_index];
  assign head_opened = opened_rec[head_index];
  assign head_doomed = doomed_rec[head_index];
  assign head_abort_seen = abort_seen_rec[head_index];
  assign head_overrun_seen = overrun_seen_rec[head_index];
  assign head_open = loaded && head_tag == window;

  // PREVIOUS CYCLE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_valid <= 1'b0;
      prev_ready <= 1'b0;
      prev_meta <= '0;
      prev_desc <= '0;
      read_ue <= '0;
      read_parity <= 1'b0;
      read_cfg <= '0;
    end else begin
      prev_valid <= job_valid;
      prev_ready <= job_ready;
      prev_meta <= job_meta;
      prev_desc <= job_desc;
      read_ue <= cfg_ue;
      read_parity <= cfg_parity;
      read_cfg <= cfg;
    end
  end

  assign presented = job_valid && (!prev_valid || prev_ready);

  // PROGRESS
  // Count the cycles in which the head job could leave: its window is open,
  // the pipeline is ready and no strobe or abort holds the queues.
  assign eligible = head_pending && head_open && !head_late && !head_doomed && job_ready &&
      !busy && !abort_kill && !abort_apply;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_cycles <= '0;
    end else if (eligible && !hand) begin
      wait_cycles <= wait_cycles + 1'b1;
    end else begin
      wait_cycles <= '0;
    end
  end

endmodule
