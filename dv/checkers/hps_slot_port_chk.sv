module hps_slot_port_chk
  import hps_pkg::*;
#(
    parameter  int unsigned Depth = QueueDepth,
    localparam int unsigned IdxW  = $clog2(Depth)
) (
    input logic clk,
    input logic rst_n,
    input logic slot_strobe,

    // SLOT BUS
    input logic              slot_start,
    input logic              slot_loaded,
    input logic  [SlotW-1:0] slot,
    input logic              fill_bank,
    input kill_t             kill,

    // DISPATCH
    input logic      gen_valid,
    input logic      gen_ready,
    input gen_job_t  gen_job,
    input logic      srch_valid,
    input logic      srch_ready,
    input srch_job_t srch_job,

    // REPORTS
    input logic            gen_rpt_valid,
    input logic            gen_rpt_ready,
    input logic            srch_rpt_valid,
    input logic            srch_rpt_ready,
    input logic            rpt_valid,
    input logic            rpt_ready,
    input logic [RptW-1:0] rpt_data,
    input logic            rpt_last,

    // HOST SIDE
    input logic gen_push_valid,
    input logic gen_push_ready,
    input kind_e gen_push_kind,
    input logic pay_free,
    input logic pay_busy,
    input logic pay_rd_en,
    input logic pay_release,
    input logic srch_push_valid,
    input logic srch_push_ready,
    input logic late_event,
    input logic overrun_event,
    input logic table_full_event,
    input logic hits_dropped_event,
    input logic [IdxW:0] gen_count,
    input logic [IdxW:0] srch_count
);

  // START OF CHECKING
  // In hps_top the unit reset is a registered copy of the port reset and
  // holds no known value until the port reset has reached it. Its first two
  // values can make a one-cycle pulse, so checking starts after two reset
  // cycles in a row.
  logic reset_prev = 1'b0;
  logic reset_seen = 1'b0;
  logic checking;

  always_ff @(posedge clk) begin
    reset_prev <= !rst_n;
    if (!rst_n && reset_prev) begin
      reset_seen <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!checking);

  // DISPATCH HANDSHAKES
  // Only a kill may change a waiting job, and only from OK to the kill status.
  gen_held :
  assert property (gen_valid && !gen_ready |=> gen_valid);

  gen_stable :
  assert property (gen_valid && !gen_ready |=> gen_job.desc == $past(
      gen_job.desc
  ) && gen_job.meta.seq == $past(
      gen_job.meta.seq
  ) && gen_job.meta.epoch == $past(
      gen_job.meta.epoch
  ) && gen_job.meta.cfg == $past(
      gen_job.meta.cfg
  ));

  gen_status_kill_only :
  assert property (gen_valid && !gen_ready |=> gen_job.meta.status == $past(
      gen_job.meta.status
  ) || ($past(
      gen_job.meta.status
  ) == StOk && $past(
      kill.valid
  ) && gen_job.meta.status == $past(
      kill.status
  )));

  srch_held :
  assert property (srch_valid && !srch_ready |=> srch_valid);

  srch_stable :
  assert property (srch_valid && !srch_ready |=> srch_job.desc == $past(
      srch_job.desc
  ) && srch_job.meta.seq == $past(
      srch_job.meta.seq
  ) && srch_job.meta.epoch == $past(
      srch_job.meta.epoch
  ) && srch_job.meta.cfg == $past(
      srch_job.meta.cfg
  ));

  srch_status_kill_only :
  assert property (srch_valid && !srch_ready |=> srch_job.meta.status == $past(
      srch_job.meta.status
  ) || ($past(
      srch_job.meta.status
  ) == StOk && $past(
      kill.valid
  ) && srch_job.meta.status == $past(
      kill.status
  )));

  // QUEUE ORDER
  logic [SeqW-1:0] gen_seq_expected;
  logic [SeqW-1:0] srch_seq_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gen_seq_expected  <= '0;
      srch_seq_expected <= '0;
    end else begin
      if (gen_valid && gen_ready) begin
        gen_seq_expected <= gen_seq_expected + 1'b1;
      end
      if (srch_valid && srch_ready) begin
        srch_seq_expected <= srch_seq_expected + 1'b1;
      end
    end
  end

  gen_seq_in_order :
  assert property (gen_valid |-> gen_job.meta.seq == gen_seq_expected);

  srch_seq_in_order :
  assert property (srch_valid |-> srch_job.meta.seq == srch_seq_expected);

  gen_count_bound :
  assert property (32'(gen_count) <= Depth);

  srch_count_bound :
  assert property (32'(srch_count) <= Depth);

  gen_no_push_when_full :
  assert property (gen_push_valid && gen_push_ready |-> 32'(gen_count) < Depth);

  srch_no_push_when_full :
  assert property (srch_push_valid && srch_push_ready |-> 32'(srch_count) < Depth);

  late_with_push :
  assert property (late_event |-> (gen_push_valid && gen_push_ready) ||
                                  (srch_push_valid && srch_push_ready));

  // UCI PAYLOADS
  // Entries held, counted from UCI pushes and releases, and the cycles of
  // copy left after the last push
  localparam int unsigned HeldW = $clog2(UciPayloadEntries + 1);
  localparam int unsigned CopyW = $clog2(UciPayloadWords + 1);
  logic uci_push;
  logic [HeldW-1:0] held_count;
  logic [CopyW-1:0] copy_left;

  assign uci_push = gen_push_valid && gen_push_ready && gen_push_kind == KindUci;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_count <= '0;
      copy_left  <= '0;
    end else begin
      held_count <= held_count + HeldW'(uci_push) - HeldW'(pay_release);
      if (uci_push) begin
        copy_left <= CopyW'(UciPayloadWords);
      end else if (copy_left != '0) begin
        copy_left <= copy_left - 1'b1;
      end
    end
  end

  uci_push_has_entry :
  assert property (uci_push |-> pay_free && !pay_busy && 32'(held_count) < UciPayloadEntries);

  held_bound :
  assert property (32'(held_count) <= UciPayloadEntries);

  release_of_held :
  assert property (pay_release |-> held_count != '0);

  pay_free_follows_count :
  assert property (pay_free == (32'(held_count) < UciPayloadEntries));

  pay_busy_for_copy :
  assert property (pay_busy == (copy_left != '0));

  read_of_held :
  assert property (pay_rd_en |-> held_count != '0);

  // SLOT TIMING
  start_after_strobe :
  assert property (slot_start |-> slot_loaded && $past(slot_strobe, StrobeHoldCycles - 1));

  fill_bank_is_parity :
  assert property (fill_bank == slot[0]);

  slot_steady :
  assert property (!slot_start |-> $stable(slot));

  kill_status_valid :
  assert property (kill.valid |-> kill.status inside {StAborted, StOverrun});

  // REPORT STREAM
  rpt_held :
  assert property (rpt_valid && !rpt_ready |=> rpt_valid);

  rpt_stable :
  assert property (rpt_valid && !rpt_ready |=> $stable(rpt_data) && $stable(rpt_last));

  one_source_taken :
  assert property (!(gen_rpt_valid && gen_rpt_ready && srch_rpt_valid && srch_rpt_ready));

  overrun_on_header :
  assert property (overrun_event |-> rpt_valid && rpt_ready && rpt_data[2:0] == StOverrun);

  // FLAG EVENTS
  logic rpt_in_packet;  // the next beat out is not a header
  logic header_out;
  rpt_header_t header;

  always_ff @(posedge clk) begin
    if (!rst_n) rpt_in_packet <= 1'b0;
    else if (rpt_valid && rpt_ready) rpt_in_packet <= !rpt_last;
  end

  assign header_out = rpt_valid && rpt_ready && !rpt_in_packet;
  assign header = rpt_header_t'(rpt_data);

  table_full_on_header :
  assert property (table_full_event == (header_out && header.is_search && header.flags.table_full));

  hits_dropped_on_header :
  assert property (hits_dropped_event == (header_out && header.is_search && header.flags.hits_dropped));

endmodule
