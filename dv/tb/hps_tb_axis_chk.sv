// AXI4-Stream rules on one port of the block, bound into hps_top.
// Testbench processes update shared counters and scoreboard state with blocking assignments
/* verilator lint_off BLKSEQ */
// Variables start from their declared values; only the block is reset
/* verilator lint_off PROCASSINIT */
// Monitors read only the fields they check
/* verilator lint_off UNUSEDSIGNAL */
module hps_tb_axis_chk #(
    parameter string Name = "stream",
    parameter int DataW = 32,
    parameter int UserW = 1,
    parameter bit BlockDrives = 1  // the block drives tvalid (1) or tready (0)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             tvalid,
    input logic             tready,
    input logic [DataW-1:0] tdata,
    input logic [UserW-1:0] tuser,
    input logic             tlast
);

  // Failures go to the model's error count as well as the simulator's
  function automatic void report(string text);
    $error("%s", text);
    hps_tb_pkg::hps_top_assert_fail(text);
  endfunction

  // HANDSHAKE
  hold_valid :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else report($sformatf("%s: tvalid dropped before the beat transferred", Name));

  hold_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
    tvalid && !tready |=> $stable(tdata) && $stable(tuser) && $stable(tlast))
  else report($sformatf("%s: payload changed while stalled", Name));

  known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid) && !$isunknown(tready))
  else report($sformatf("%s: tvalid or tready unknown", Name));

  known_payload :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown({tdata, tuser, tlast}))
  else report($sformatf("%s: payload unknown while valid", Name));

  // RESET: the block offers and accepts nothing while rst_n is low. The edge at
  // power-up is skipped because no flop has seen a reset before it.
  logic powered = 1'b0;
  always_ff @(posedge clk) powered <= 1'b1;

  quiet_in_reset :
  assert property (@(posedge clk) powered && !rst_n |-> (BlockDrives ? !tvalid : !tready))
  else report($sformatf("%s: %s high during reset", Name, BlockDrives ? "tvalid" : "tready"));

  // COVERAGE, also counted for the summary lines
  logic stall_seen;
  logic end_seen;
  int stalled_count = 0;
  int packet_end_count = 0;

  assign stall_seen = tvalid && !tready;
  assign end_seen = tvalid && tready && tlast;

  stalled : cover property (@(posedge clk) disable iff (!rst_n) stall_seen);
  packet_end : cover property (@(posedge clk) disable iff (!rst_n) end_seen);

  always @(posedge clk) begin
    if (rst_n && stall_seen) stalled_count++;
    if (rst_n && end_seen) packet_end_count++;
  end

endmodule
