module hps_llrbuf_port_chk
  import hps_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    tvalid,
    input logic                    tready,
    input logic [   LlrTdataW-1:0] tdata,
    input logic [   LlrTuserW-1:0] tuser,
    input logic                    tlast,
    input logic                    loop_ready,
    input logic                    clear_valid,
    input logic [   WordAddrW-1:0] clear_first,
    input logic [   WordAddrW-1:0] clear_last,
    input logic [LlrReadPorts-1:0] read_en,
    input logic [LlrReadPorts-1:0] data_valid,
    input logic [LlrReadPorts-1:0] word_valid,
    input logic [LlrReadPorts-1:0][WordW-1:0] data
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

  // RESET
  assert property (@(posedge clk) !rst_n |=> !tready)
  else $error("hps_llrbuf: tready after a reset cycle");

  // STREAM
  // In hps_top tvalid falls with the port reset, two cycles before this
  // unit's reset, so a stalled beat can vanish here. The rule is checked two
  // cycles late, where the unit reset disables it, and only after three
  // cycles out of reset.
  logic [2:0] run_q;  // rst_n in each of the last three cycles

  always_ff @(posedge clk) begin
    run_q <= {run_q[1:0], rst_n};
  end

  assert property (@(posedge clk) disable iff (!checking)
      &run_q && $past(tvalid && !tready, 3) |-> $past(tvalid, 2)
      && $past({tdata, tuser, tlast}, 2) == $past({tdata, tuser, tlast}, 3))
  else $error("hps_llrbuf: LLR beat changed while stalled");

  // WRITE PORT
  assert property (@(posedge clk) disable iff (!checking) loop_ready)
  else $error("hps_llrbuf: loopback write refused");

  assert property (@(posedge clk) disable iff (!checking) clear_valid |-> clear_first <= clear_last)
  else $error("hps_llrbuf: clear range reversed");

  for (genvar port = 0; port < LlrReadPorts; port++) begin : g_port
    assert property (@(posedge clk) disable iff (!checking) $past(
        rst_n, 2
    ) |-> data_valid[port] == $past(
        read_en[port], LlrReadLatency
    ))
    else
      $error("hps_llrbuf: read port %0d data not %0d cycles after address", port, LlrReadLatency);

    assert property (@(posedge clk) disable iff (!checking)
        data_valid[port] && !word_valid[port] |-> data[port] == '0)
    else $error("hps_llrbuf: read port %0d returned data of a word not valid", port);
  end

endmodule
