// Handshake and invariant assertions for hps_chan.
module hps_chan_chk
  import hps_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      sym_valid,
    input logic                      sym_ready,
    input sym_beat_t                 sym_beat,
    input logic                      sym_tvalid,
    input logic                      sym_tready,
    input logic      [SymTdataW-1:0] sym_tdata,
    input logic      [SymTuserW-1:0] sym_tuser,
    input logic                      sym_tlast,
    input logic                      rpt_valid,
    input logic                      rpt_ready,
    input logic      [     RptW-1:0] rpt_data,
    input logic                      rpt_last,
    input logic                      loop_valid,
    input logic                      loop_ready,
    input logic      [WordAddrW-1:0] loop_addr,
    input logic      [WordAddrW-1:0] loop_first,
    input logic      [WordAddrW-1:0] loop_last,
    input logic                      clear_valid,
    input logic      [WordAddrW-1:0] clear_first,
    input logic      [WordAddrW-1:0] clear_last,
    input logic      [          2:0] job_count,
    input logic      [          1:0] out_count,
    input logic                      alloc,
    input logic      [          1:0] alloc_tag,
    input logic                      amp_done,
    input logic      [          1:0] amp_tag,
    input logic                      amp_use,
    input logic      [          1:0] amp_use_tag,
    input logic                      advance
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

  localparam int unsigned JobSlots = 4;

  // RESET
  assert property (@(posedge clk) !rst_n |=> !sym_tvalid && !rpt_valid && !loop_valid)
  else $error("hps_chan: output valid in reset");

  // HANDSHAKES
  assert property (@(posedge clk) disable iff (!checking)
      sym_valid && !sym_ready |=> sym_valid && $stable(
      sym_beat
  ))
  else $error("hps_chan: symbol input beat changed while stalled");

  assert property (@(posedge clk) disable iff (!checking)
      sym_tvalid && !sym_tready |=> sym_tvalid && $stable(
      {sym_tdata, sym_tuser, sym_tlast}
  ))
  else $error("hps_chan: m_axis_sym beat changed while stalled");

  assert property (@(posedge clk) disable iff (!checking)
      rpt_valid && !rpt_ready |=> rpt_valid && $stable(
      {rpt_data, rpt_last}
  ))
  else $error("hps_chan: report beat changed while stalled");

  assert property (@(posedge clk) disable iff (!checking) loop_valid |-> loop_ready)
  else $error("hps_chan: loopback write offered while refused");

  // STREAM CONTENT
  assert property (@(posedge clk) disable iff (!checking)
      sym_tvalid && sym_tuser[SeqW] |-> sym_tlast && (sym_tdata == '0))
  else $error("hps_chan: truncated beat without tlast or with data");

  assert property (@(posedge clk) disable iff (!checking) clear_valid |-> clear_first <= clear_last)
  else $error("hps_chan: clear range reversed");

  // Every loopback word lies in its job's clear range
  assert property (@(posedge clk) disable iff (!checking)
      loop_valid |-> loop_first <= loop_addr && loop_addr <= loop_last)
  else
    $error(
        "hps_chan: loopback word %0d outside the job's range %0d to %0d",
        loop_addr,
        loop_first,
        loop_last
    );

  // REPORT SHAPE
  localparam int unsigned KindLsb = 61;
  localparam int unsigned UgenUsedW = 52;
  localparam int unsigned BgenUsedW = 45;

  logic  report_phase;
  kind_e report_kind;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      report_phase <= 1'b0;
    end else if (rpt_valid && rpt_ready) begin
      report_phase <= !report_phase;
    end
  end

  always_ff @(posedge clk) begin
    if (rpt_valid && rpt_ready && !report_phase) begin
      report_kind <= kind_e'(rpt_data[KindLsb+:KindW]);
    end
  end

  assert property (@(posedge clk) disable iff (!checking)
      rpt_valid && report_phase && report_kind == KindUci |-> rpt_data[RptW-1:UgenUsedW] == '0)
  else $error("hps_chan: UCI generate beat with bits set above W");

  assert property (@(posedge clk) disable iff (!checking)
      rpt_valid && report_phase && report_kind == KindPbch |-> rpt_data[RptW-1:BgenUsedW] == '0)
  else $error("hps_chan: PBCH generate beat with bits set above W");

  assert property (@(posedge clk) disable iff (!checking)
      rpt_valid && !report_phase |-> kind_e'(rpt_data[KindLsb+:KindW]) != KindReserved)
  else $error("hps_chan: report header with the reserved kind");

  assert property (@(posedge clk) disable iff (!checking)
      rpt_valid && !report_phase |-> !rpt_last && !rpt_data[3])
  else $error("hps_chan: report header malformed");

  assert property (@(posedge clk) disable iff (!checking) rpt_valid && report_phase |-> rpt_last)
  else $error("hps_chan: generate report without tlast on beat 1");

  // OCCUPANCY
  assert property (@(posedge clk) disable iff (!checking) job_count <= 3'(JobSlots))
  else $error("hps_chan: job table overflow");

  assert property (@(posedge clk) disable iff (!checking) out_count <= 2'd2)
  else $error("hps_chan: output buffer overflow");

  // AMPLITUDE READY BEFORE USE
  logic [JobSlots-1:0] amp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      amp_ready <= '0;
    end else begin
      if (amp_done) begin
        amp_ready[amp_tag] <= 1'b1;
      end
      if (alloc) begin
        amp_ready[alloc_tag] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!checking)
      amp_use && advance |-> amp_ready[amp_use_tag])
  else $error("hps_chan: noise amplitude used before it was written");

  // ONE AMPLITUDE PER JOB
  // hps_chan_amp answers each start (the allocation of a job) with one done
  // for its tag and gives no done of its own, from reset on. A job's tag is
  // taken again only after its report, long after its amplitude came.
  logic [JobSlots-1:0] amp_waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      amp_waiting <= '0;
    end else begin
      if (amp_done) begin
        amp_waiting[amp_tag] <= 1'b0;
      end
      if (alloc) begin
        amp_waiting[alloc_tag] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!checking) amp_done |-> amp_waiting[amp_tag])
  else $error("hps_chan: noise amplitude done without a job waiting for it");

  assert property (@(posedge clk) disable iff (!checking) alloc |-> !amp_waiting[alloc_tag])
  else $error("hps_chan: job allocated while its tag still waits for an amplitude");

endmodule
