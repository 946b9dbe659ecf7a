module hps_scl_inner_chk
  import hps_pkg::*;
  import hps_scl_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    // Checking starts with the port checker bound beside this one
    input logic                   checking,
    input logic                   result_valid,
    input logic                   result_ready,
    // LIFECYCLE
    input logic                   start,
    input logic                   flush,
    input logic                   latch,
    input logic                   complete,
    input logic    [         1:0] busy,
    input logic                   pending_valid,
    input logic                   pending_half,
    input logic                   active_valid,
    input logic                   active_held,
    input logic                   active_half,
    input logic                   seq_done,
    // DATAPATH
    input step_t                  step_read,
    input combine_t               combine,
    input logic                   sel_valid,
    input logic    [ListSize-1:0] failed,
    input logic    [ PmBaseW-1:0] base,
    input logic                   normalize,
    // Some live path has metric 0, from the port checker
    input logic                   least_zero,
    // UCI MODE
    input node_t                  node_head,
    input logic                   node_valid,
    input logic                   uci,
    input logic    [  NLog2W-1:0] n_log2,
    input logic                   settled,
    input logic                   pick_begin,
    input logic                   pick_done
);

  // BUFFER HALVES AND LIFECYCLE
  a_halves_apart :
  assert property (@(posedge clk) disable iff (!checking)
      pending_valid && active_valid |-> pending_half != active_half);

  a_pending_busy :
  assert property (@(posedge clk) disable iff (!checking) pending_valid |-> busy[pending_half]);

  a_active_busy :
  assert property (@(posedge clk) disable iff (!checking)
      active_valid && !active_held |-> busy[active_half]);

  a_start_free :
  assert property (@(posedge clk) disable iff (!checking) start |-> !active_valid || latch);

  a_latch_complete :
  assert property (@(posedge clk) disable iff (!checking)
      latch |-> active_valid && (active_held || complete) && (!result_valid || result_ready));

  a_flush_idle :
  assert property (@(posedge clk) disable iff (!checking)
      flush |=> !active_valid && !step_read.valid && !combine.valid && !seq_done);

  a_held_done :
  assert property (@(posedge clk) disable iff (!checking) active_held |-> seq_done);

  // EARLY END
  a_dead_complete :
  assert property (@(posedge clk) disable iff (!checking)
      active_valid && !active_held && !start && !$past(
      start
  ) && &failed && !flush |-> complete);

  // METRIC NORMALISATION
  logic normalized;

  always_ff @(posedge clk) begin
    normalized <= rst_n && normalize && !sel_valid && !start;
  end

  a_base_between :
  assert property (@(posedge clk) disable iff (!checking)
      !sel_valid && !start && !normalize |=> $stable(base));

  a_normalize_alone :
  assert property (@(posedge clk) disable iff (!checking) normalize |-> !sel_valid);

  a_normalized_least :
  assert property (@(posedge clk) disable iff (!checking) normalized && !(&failed) |-> least_zero);

  // UCI MODE
  // Without CRC checks or a metric stop a UCI decode never loses a path, and
  // the payload walk reads a path state that no longer moves.
  a_pc_leaf :
  assert property (@(posedge clk) disable iff (!checking)
      node_valid && node_head.kind == NodePc |-> node_head.stage == '0
      && node_head.info_count == '0);

  a_uci_paths_kept :
  assert property (@(posedge clk) disable iff (!checking)
      uci && active_valid && !start && !$past(start) && !flush
      |-> $countones(~failed) >= $past($countones(~failed)));

  logic walking;
  int walk_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      walking <= 1'b0;
    end else if (pick_begin) begin
      walking <= 1'b1;
      walk_cycles <= 0;
    end else if (walking) begin
      walk_cycles <= walk_cycles + 1;
      if (pick_done) walking <= 1'b0;
    end
  end

  a_walk_settled :
  assert property (@(posedge clk) disable iff (!checking)
      walking |-> settled && !sel_valid && !combine.valid);

  a_walk_length :
  assert property (@(posedge clk) disable iff (!checking)
      walking && pick_done |-> walk_cycles + 1 == 4 + (1 << (int'(n_log2) - LaneLog2)));

endmodule
