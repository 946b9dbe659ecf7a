// Port assertions of the hps_llrbuf checker, bound to the gate-level LLR buffer.
module hps_llrbuf_port_chk
  import hps_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 tvalid,
    input logic                 tready,
    input logic [LlrTdataW-1:0] tdata,
    input logic [LlrTuserW-1:0] tuser,
    input logic                 tlast,
    input logic                 loop_ready,
    input logic                 clear_valid,
    input logic [WordAddrW-1:0] clear_first,
    input logic [WordAddrW-1:0] clear_last
);

  // RESET
  assert property (@(posedge clk) !rst_n |-> !tready)
  else $error("hps_llrbuf: tready in reset");

  // STREAM
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      {tdata, tuser, tlast}
  ))
  else $error("hps_llrbuf: LLR beat changed while stalled");

  // WRITE PORT
  assert property (@(posedge clk) disable iff (!rst_n) loop_ready)
  else $error("hps_llrbuf: loopback write refused");

  assert property (@(posedge clk) disable iff (!rst_n) clear_valid |-> clear_first <= clear_last)
  else $error("hps_llrbuf: clear range reversed");

endmodule

bind hps_llrbuf hps_llrbuf_port_chk u_port_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .tvalid     (s_axis_llr_tvalid),
    .tready     (s_axis_llr_tready),
    .tdata      (s_axis_llr_tdata),
    .tuser      (s_axis_llr_tuser),
    .tlast      (s_axis_llr_tlast),
    .loop_ready (loop_wr.ready),
    .clear_valid(loop_wr.clear_valid),
    .clear_first(loop_wr.clear_first),
    .clear_last (loop_wr.clear_last)
);
