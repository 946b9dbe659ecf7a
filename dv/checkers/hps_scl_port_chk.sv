module hps_scl_port_chk
  import hps_pkg::*;
  import hps_scl_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input kill_t                                  kill,
    // PORTS
    input logic                                   cmd_valid,
    input logic                                   cmd_ready,
    input dec_cmd_t                               cmd_word,
    input logic                                   spare_free,
    input logic                                   wr_en,
    input logic                                   result_valid,
    input logic                                   result_ready,
    input core_result_t                           result_word,
    // LIFECYCLE
    input logic                                   start,
    input logic                                   flush,
    input logic                                   latch,
    input logic                                   active_half,
    input logic                                   seq_done,
    // DATAPATH
    input logic         [  NLog2W-1:0]            n_log2,
    input step_t                                  step_read,
    input step_t                                  step_compute,
    input step_t                                  step_penalty,
    input combine_t                               combine,
    input logic                                   sel_valid,
    input logic         [ListSize-1:0]            sel_live,
    input logic         [ListSize-1:0][CandW-1:0] sel_index,
    input logic         [ListSize-1:0][  PmW-1:0] sel_metric,
    input logic         [ListSize-1:0]            failed,
    input logic         [ListSize-1:0][  PmW-1:0] metric,
    input logic         [ PmBaseW-1:0]            base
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

  logic cmd_killed;

  assign cmd_killed = kill.valid && kill.srch_en && kill.srch_slot == cmd_word.slot;

  // RESET AND HANDSHAKES
  // Its neighbours are reset in the same cycles as the core, so only the
  // result register is cleared, and the core is ready in the first cycle
  // after the reset.
  a_reset_clear :
  assert property (@(posedge clk) reset_seen && !rst_n |=> !result_valid);

  a_reset_ready :
  assert property (@(posedge clk) reset_seen && !$past(rst_n) && rst_n |-> cmd_ready && spare_free);

  a_result_held :
  assert property (@(posedge clk) disable iff (!checking)
      result_valid && !result_ready |=> result_valid && $stable(
      result_word
  ));

  a_cmd_held :
  assert property (@(posedge clk) disable iff (!checking)
      cmd_valid && !cmd_ready && !cmd_killed |=> cmd_valid && $stable(
      cmd_word
  ));

  // A PDCCH command's size lies in the range that hps_srch_enum dispatches,
  // the only sizes whose store bits the CRC unit's order walk writes (m72).
  // A UCI command leaves A at zero.
  a_cmd_size :
  assert property (@(posedge clk) disable iff (!checking)
      cmd_valid && cmd_word.kind == KindPdcch |-> cmd_word.a >= AW'(AMin)
      && cmd_word.a <= AW'(AMax));

  a_cmd_uci_size :
  assert property (@(posedge clk) disable iff (!checking)
      cmd_valid && cmd_word.kind == KindUci |-> cmd_word.a == '0
      && cmd_word.cons.n_log2 >= NLog2W'(NLog2Min) && cmd_word.cons.n_log2 <= NLog2W'(NLog2Max));

  a_write_spare :
  assert property (@(posedge clk) disable iff (!checking) wr_en |-> spare_free);

  // SEQUENCER
  a_step_range :
  assert property (@(posedge clk) disable iff (!checking)
      step_read.valid |-> (step_read.stage < n_log2 || step_read.src == SrcRoot && step_read.stage == n_log2)
      && step_read.row < stage_rows(
      step_read.stage
  ));

  a_combine_range :
  assert property (@(posedge clk) disable iff (!checking)
      combine.valid |-> combine.low <= combine.high && combine.high < n_log2);

  a_update_alone :
  assert property (@(posedge clk) disable iff (!checking)
      sel_valid |-> !step_compute.valid && !combine.valid
      && !(step_penalty.valid && step_penalty.sink == SinkRate0));

  // ONE SET IN THE SORTER AT A TIME
  // Candidates are formed from path state that must already hold the previous
  // selection, so selections are at least four cycles apart.
  a_selection_spacing :
  assert property (@(posedge clk) disable iff (!checking) sel_valid |=> !sel_valid [* 3]);

  // METRICS NEVER DECREASE
  // Each survivor's full metric after a selection is compared with its
  // parent's before it. Between selections a live path's full metric only
  // grows, by a Rate-0 node or an SPC parity correction, whose normalisation
  // moves the least live metric into the base.
  logic [ListSize-1:0][PmBaseW-1:0] full;
  logic [ListSize-1:0][PmBaseW-1:0] full_before;
  logic [ListSize-1:0][PathW-1:0] parent_before;
  logic [ListSize-1:0] live_before;
  logic [PmW-1:0] least_before;
  logic selected;
  logic least_zero;

  always_comb begin
    least_zero = 1'b0;
    for (int path = 0; path < ListSize; path++) begin
      logic [PmBaseW:0] sum;
      sum = {1'b0, base} + (PmBaseW + 1)'(metric[path]);
      full[path] = sum[PmBaseW] ? '1 : sum[PmBaseW-1:0];
      if (!failed[path] && metric[path] == '0) least_zero = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    selected <= rst_n && sel_valid;
    full_before <= full;
    live_before <= sel_live;
    least_before <= sel_metric[0];
    for (int rank = 0; rank < ListSize; rank++) parent_before[rank] <= sel_index[rank][CandW-1:1];
  end

  // A FAILED PATH IS NEVER SELECTED
  // Two cycles before the selection the failed flags already hold every
  // failure of the offer cycle, checkpoints included.
  logic [ListSize-1:0] failed_1;
  logic [ListSize-1:0] failed_2;

  always_ff @(posedge clk) begin
    failed_1 <= failed;
    failed_2 <= failed_1;
  end

  a_survivors :
  assert property (@(posedge clk) disable iff (!checking) sel_valid |-> $countones(
      sel_live
  ) <= 2 * $countones(
      ~failed_2
  ));

  for (genvar path = 0; path < ListSize; path++) begin : g_path
    a_survivor_metric :
    assert property (@(posedge clk) disable iff (!checking)
        selected && live_before[path] |-> full[path] >= full_before[parent_before[path]]);

    a_full_between :
    assert property (@(posedge clk) disable iff (!checking)
        !sel_valid && !start && !failed[path] |=> full[path] >= $past(
        full[path]
    ));

    a_parent_live :
    assert property (@(posedge clk) disable iff (!checking)
        sel_valid && sel_live[path] |-> !failed_2[sel_index[path][CandW-1:1]]);
  end

  // Rank 0 holds 0 unless every candidate reached the ceiling
  a_normalized :
  assert property (@(posedge clk) disable iff (!checking)
      selected && live_before[0] && least_before != '1 |-> metric[0] == '0);

endmodule
