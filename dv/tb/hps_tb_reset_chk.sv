// Port rules of the block around a reset, bound into hps_top.
// Testbench processes update shared counters and scoreboard state with blocking assignments
/* verilator lint_off BLKSEQ */
// Variables start from their declared values; only the block is reset
/* verilator lint_off PROCASSINIT */
module hps_tb_reset_chk (
    input logic clk,
    input logic rst_n,
    input logic slot_strobe,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic pready,
    input logic pslverr,
    input logic s_axis_llr_tvalid,
    input logic s_axis_llr_tready,
    input logic s_axis_llr_tlast,
    input logic m_axis_sym_tvalid,
    input logic m_axis_sym_tready,
    input logic m_axis_sym_tlast,
    input logic m_axis_rpt_tvalid,
    input logic m_axis_rpt_tready,
    input logic m_axis_rpt_tlast,
    input logic irq
);

  localparam int MinLow = 3;
  localparam int QuietAfter = 2;  // R to R + 2 stay quiet
  localparam int IrqAfter = 3;  // irq low from F + 3
  localparam int StrobeHold = hps_pkg::StrobeHoldCycles;
  localparam int Saturate = 1000;

  // Failures go to the model's error count as well as the simulator's
  function automatic void report(string text);
    $error("%s", text);
    hps_tb_pkg::hps_top_assert_fail(text);
  endfunction

  // HISTORY UP TO THE LAST EDGE
  // F is the first cycle with rst_n sampled low, R the first sampled high again
  logic powered = 1'b0;
  logic reset_seen = 1'b0;
  longint cycle = 0;  // numbered as in the testbench
  logic rst_n_last = 1'b1;
  int high_run = Saturate;  // cycles sampled high since R
  int low_run = 0;  // cycles sampled low since F
  int since_fall = Saturate;
  logic irq_quiet = 1'b0;  // no write access since the last reset

  // THIS EDGE
  logic fall;
  logic rise;
  logic quiet;  // F to R + 2
  logic in_r2;
  logic in_r3;
  int from_fall;

  assign fall = !rst_n && rst_n_last;
  assign rise = rst_n && !rst_n_last;
  assign quiet = !rst_n || high_run <= QuietAfter;
  assign in_r2 = rst_n && high_run == QuietAfter;
  assign in_r3 = rst_n && high_run == QuietAfter + 1;
  assign from_fall = fall ? 0 : since_fall + 1;

  always_ff @(posedge clk) begin
    powered <= 1'b1;
    if (!rst_n) reset_seen <= 1'b1;
    cycle <= cycle + 1;
    rst_n_last <= rst_n;
    high_run <= !rst_n ? 0 : high_run < Saturate ? high_run + 1 : high_run;
    low_run <= rst_n ? 0 : low_run + 1;
    since_fall <= from_fall < Saturate ? from_fall : Saturate;
    // A write ends the irq rule in its take cycle, R + 2 at the earliest
    if (!rst_n) irq_quiet <= 1'b1;
    else if (psel && penable && pwrite && (high_run >= QuietAfter || pready)) irq_quiet <= 1'b0;
  end

  function automatic string where(logic high, int cycles);
    return high ? $sformatf("in R + %0d", cycles) : "while rst_n is low";
  endfunction

  // RULES
  shortest_reset :
  assert property (@(posedge clk) powered && rise |-> low_run >= MinLow)
  else
    report($sformatf("reset: rst_n low for %0d cycles, at least %0d needed", $sampled(low_run),
                     MinLow));

  quiet_apb :
  assert property (@(posedge clk) powered && quiet |-> !pready)
  else report($sformatf("reset: pready high %s", where($sampled(rst_n), $sampled(high_run))));

  quiet_llr :
  assert property (@(posedge clk) powered && quiet |-> !s_axis_llr_tready)
  else
    report($sformatf("reset: s_axis_llr_tready high %s", where($sampled(rst_n), $sampled(high_run))));

  quiet_sym :
  assert property (@(posedge clk) powered && quiet |-> !m_axis_sym_tvalid)
  else
    report($sformatf("reset: m_axis_sym_tvalid high %s", where($sampled(rst_n), $sampled(high_run))));

  quiet_rpt :
  assert property (@(posedge clk) powered && quiet |-> !m_axis_rpt_tvalid)
  else
    report($sformatf("reset: m_axis_rpt_tvalid high %s", where($sampled(rst_n), $sampled(high_run))));

  // An access phase open in R + 2 is taken there and completes in R + 3. A
  // strobe in R + 2 holds it through strobe processing to R + 7.
  first_access :
  assert property (@(posedge clk) powered && in_r2 && psel && penable && !slot_strobe |=> pready)
  else report("reset: an access pending in R + 2 did not complete in R + 3");

  first_access_held :
  assert property (@(posedge clk) powered && in_r2 && psel && penable && slot_strobe
                   |=> !pready [* StrobeHold] ##1 pready)
  else report("reset: an access pending in R + 2 behind a strobe did not complete in R + 7");

  first_llr_ready :
  assert property (@(posedge clk) powered && in_r3 |-> s_axis_llr_tready)
  else report("reset: s_axis_llr_tready low in R + 3");

  // IRQ_ENABLE is zero after reset, so only a write can raise irq
  irq_low :
  assert property (@(posedge clk) powered && irq_quiet && from_fall >= IrqAfter |-> !irq)
  else report($sformatf("reset: irq high in F + %0d with no write since", $sampled(from_fall)));

  // KNOWN CONTROL OUTPUTS
  // The reset rules define the quiet handshakes from F and irq from F + 3.
  // pslverr has no reset value of its own but must be known from R, as no
  // control output may be unknown out of reset, and so must both tlast, which
  // are low while their tvalid is low. Only a run from unknown register
  // values can fail the known checks.
  logic handshake_defined;
  logic irq_defined;
  logic out_of_reset;

  assign handshake_defined = powered && (!rst_n || reset_seen);
  assign irq_defined = powered && reset_seen && from_fall >= IrqAfter;
  assign out_of_reset = powered && reset_seen && rst_n;

  known_pready :
  assert property (@(posedge clk) handshake_defined |-> !$isunknown(pready))
  else report($sformatf("reset: pready unknown in cycle %0d", $sampled(cycle)));

  known_llr_tready :
  assert property (@(posedge clk) handshake_defined |-> !$isunknown(s_axis_llr_tready))
  else report($sformatf("reset: s_axis_llr_tready unknown in cycle %0d", $sampled(cycle)));

  known_sym_tvalid :
  assert property (@(posedge clk) handshake_defined |-> !$isunknown(m_axis_sym_tvalid))
  else report($sformatf("reset: m_axis_sym_tvalid unknown in cycle %0d", $sampled(cycle)));

  known_rpt_tvalid :
  assert property (@(posedge clk) handshake_defined |-> !$isunknown(m_axis_rpt_tvalid))
  else report($sformatf("reset: m_axis_rpt_tvalid unknown in cycle %0d", $sampled(cycle)));

  known_irq :
  assert property (@(posedge clk) irq_defined |-> !$isunknown(irq))
  else report($sformatf("reset: irq unknown in cycle %0d", $sampled(cycle)));

  // pslverr may only be high in a completing access, so it is low, not
  // unknown, in every other cycle out of reset
  known_pslverr :
  assert property (@(posedge clk) out_of_reset |-> !$isunknown(pslverr))
  else report($sformatf("reset: pslverr unknown in cycle %0d", $sampled(cycle)));

  known_sym_tlast :
  assert property (@(posedge clk) out_of_reset |-> !$isunknown(m_axis_sym_tlast))
  else report($sformatf("reset: m_axis_sym_tlast unknown in cycle %0d", $sampled(cycle)));

  known_rpt_tlast :
  assert property (@(posedge clk) out_of_reset |-> !$isunknown(m_axis_rpt_tlast))
  else report($sformatf("reset: m_axis_rpt_tlast unknown in cycle %0d", $sampled(cycle)));

  sym_tlast_idle :
  assert property (@(posedge clk) powered && !m_axis_sym_tvalid |-> !m_axis_sym_tlast)
  else report($sformatf("m_axis_sym_tlast high without tvalid in cycle %0d", $sampled(cycle)));

  rpt_tlast_idle :
  assert property (@(posedge clk) powered && !m_axis_rpt_tvalid |-> !m_axis_rpt_tlast)
  else report($sformatf("m_axis_rpt_tlast high without tvalid in cycle %0d", $sampled(cycle)));

  // PACKETS OPEN AT F
  logic sym_open = 1'b0;
  logic rpt_open = 1'b0;
  logic llr_open = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) sym_open <= 1'b0;
    else if (m_axis_sym_tvalid && m_axis_sym_tready) sym_open <= !m_axis_sym_tlast;
    if (!rst_n) rpt_open <= 1'b0;
    else if (m_axis_rpt_tvalid && m_axis_rpt_tready) rpt_open <= !m_axis_rpt_tlast;
    if (s_axis_llr_tvalid && s_axis_llr_tready) llr_open <= !s_axis_llr_tlast;
  end

  // COVERAGE, also counted for the summary lines
  logic cut_sym;
  logic cut_rpt;
  logic cut_llr;
  logic held_apb;
  logic shortest;
  logic strobe_r1;
  logic strobe_r2;

  assign cut_sym = powered && fall && sym_open;
  assign cut_rpt = powered && fall && rpt_open;
  assign cut_llr = powered && fall && llr_open;
  assign held_apb = powered && in_r2 && psel && penable;
  assign shortest = powered && rise && low_run == MinLow;
  assign strobe_r1 = rst_n && high_run == 1 && slot_strobe;
  assign strobe_r2 = in_r2 && slot_strobe;

  int resets = 0;
  int cut_sym_count = 0;
  int cut_rpt_count = 0;
  int cut_llr_count = 0;
  int held_apb_count = 0;
  int shortest_count = 0;
  int strobe_r1_count = 0;
  int strobe_r2_count = 0;

  always @(posedge clk) begin
    if (powered && fall) resets++;
    if (cut_sym) cut_sym_count++;
    if (cut_rpt) cut_rpt_count++;
    if (cut_llr) cut_llr_count++;
    if (held_apb) held_apb_count++;
    if (shortest) shortest_count++;
    if (strobe_r1) strobe_r1_count++;
    if (strobe_r2) strobe_r2_count++;
  end

  reset_mid_symbols : cover property (@(posedge clk) cut_sym);
  reset_mid_report : cover property (@(posedge clk) cut_rpt);
  reset_mid_llr : cover property (@(posedge clk) cut_llr);
  reset_apb_held : cover property (@(posedge clk) held_apb);
  reset_shortest : cover property (@(posedge clk) shortest);
  reset_strobe_r1 : cover property (@(posedge clk) strobe_r1);
  reset_strobe_r2 : cover property (@(posedge clk) strobe_r2);

endmodule
