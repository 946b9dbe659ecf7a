// APB4 rules on the control port of the block, bound into hps_top.
// Testbench processes update shared counters and scoreboard state with blocking assignments
/* verilator lint_off BLKSEQ */
// Variables start from their declared values; only the block is reset
/* verilator lint_off PROCASSINIT */
// Monitors read only the fields they check
/* verilator lint_off UNUSEDSIGNAL */
module hps_tb_apb_chk (
    input logic clk,
    input logic rst_n,
    input logic slot_strobe,
    input logic psel,
    input logic penable,
    input logic pready,
    input logic pslverr,
    input logic slot_loaded
);

  // Failures go to the model's error count as well as the simulator's
  function automatic void report(string text);
    $error("%s", text);
    hps_tb_pkg::hps_top_assert_fail(text);
  endfunction

  // No access is taken in cycles 0 to 3 of strobe processing, so none
  // completes in cycles 1 to 4
  logic [hps_pkg::StrobeHoldCycles-1:0] strobe_history;

  always_ff @(posedge clk)
    if (!rst_n) strobe_history <= '0;
    else strobe_history <= {strobe_history[hps_pkg::StrobeHoldCycles-2:0], slot_strobe && slot_loaded};

  logic powered = 1'b0;
  always_ff @(posedge clk) powered <= 1'b1;

  quiet_in_reset :
  assert property (@(posedge clk) powered && !rst_n |-> !pready)
  else report($sformatf("apb: pready high during reset"));

  error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready && psel && penable)
  else report($sformatf("apb: pslverr outside a completing access"));

  no_completion_in_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
    psel && penable && pready |-> strobe_history == '0)
  else report($sformatf("apb: access completed in cycles 1 to 4 of strobe processing"));

  first_access_waits :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> !pready)
  else report($sformatf("apb: access completed without a wait state"));

  // COVERAGE, also counted for the summary lines
  logic wait_seen;
  logic error_seen;
  int wait_count = 0;
  int error_count = 0;

  assign wait_seen = psel && penable && !pready;
  assign error_seen = psel && penable && pready && pslverr;

  waited : cover property (@(posedge clk) disable iff (!rst_n) wait_seen);
  errored : cover property (@(posedge clk) disable iff (!rst_n) error_seen);

  always @(posedge clk) begin
    if (rst_n && wait_seen) wait_count++;
    if (rst_n && error_seen) error_count++;
  end

endmodule
