// Handshake and invariant assertions for hps_llrbuf.
module hps_llrbuf_chk
  import hps_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    tvalid,
    input logic                    tready,
    input logic [   LlrTdataW-1:0] tdata,
    input logic [   LlrTuserW-1:0] tuser,
    input logic                    tlast,
    input logic                    beat_future,
    input logic                    beat_write,
    input logic                    beat_drop,
    input logic                    llr_drop,
    input logic [     WordAddrW:0] packet_word,
    input logic                    loop_valid,
    input logic                    loop_ready,
    input logic                    clear_valid,
    input logic [   WordAddrW-1:0] clear_first,
    input logic [   WordAddrW-1:0] clear_last,
    input logic                    write_valid,
    input logic                    write_bank,
    input logic [LlrReadPorts-1:0] read_en,
    input logic [LlrReadPorts-1:0] read_bank,
    input logic [LlrReadPorts-1:0] data_valid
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

  assert property (@(posedge clk) !rst_n |=> !llr_drop && !write_valid)
  else $error("hps_llrbuf: activity in reset");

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

  // HELD BEAT
  // These antecedents test rst_n as well, because one simulator evaluates
  // disable iff after the reset release of the same edge.
  assert property (@(posedge clk) disable iff (!checking)
      tvalid && tready && (beat_future || loop_valid) |=> !tready)
  else $error("hps_llrbuf: held beat without tready low");

  assert property (@(posedge clk) disable iff (!checking)
      tready && !(tvalid && (beat_future || loop_valid)) |=> tready || !rst_n)
  else $error("hps_llrbuf: tready dropped with no beat held");

  // tready is also low in the first cycle after reset, with no beat held
  assert property (@(posedge clk) disable iff (!checking)
      rst_n && $past(rst_n) && !tready && !beat_future && !loop_valid |-> beat_write || beat_drop)
  else $error("hps_llrbuf: held beat not handled");

  assert property (@(posedge clk) disable iff (!checking)
      rst_n && !tready && (beat_write || beat_drop) |=> tready || !rst_n)
  else $error("hps_llrbuf: tready low after the held beat was handled");

  assert property (@(posedge clk) disable iff (!checking)
      (beat_write || beat_drop) |-> !beat_future && !loop_valid)
  else $error("hps_llrbuf: beat of a later slot or under a loopback write handled");

  assert property (@(posedge clk) disable iff (!checking) packet_word <= (WordAddrW + 1)'(BankWords))
  else $error("hps_llrbuf: packet word counter past the bank");

  assert property (@(posedge clk) disable iff (!checking) llr_drop == $past(beat_drop))
  else $error("hps_llrbuf: drop pulse without a dropped beat");

  // WRITE PORT
  assert property (@(posedge clk) disable iff (!checking) loop_ready)
  else $error("hps_llrbuf: loopback write refused");

  assert property (@(posedge clk) disable iff (!checking) !(loop_valid && beat_write))
  else $error("hps_llrbuf: stream and loopback write in one cycle");

  assert property (@(posedge clk) disable iff (!checking) clear_valid |-> clear_first <= clear_last)
  else $error("hps_llrbuf: clear range reversed");

  // A single-port bank cannot be read and written in one cycle
  for (genvar port = 0; port < LlrReadPorts; port++) begin : g_port
    assert property (@(posedge clk) disable iff (!checking)
        !(write_valid && read_en[port] && (read_bank[port] == write_bank)))
    else $error("hps_llrbuf: read port %0d reads the bank being written", port);

    assert property (@(posedge clk) disable iff (!checking) $past(
        rst_n, 2
    ) |-> data_valid[port] == $past(
        read_en[port], LlrReadLatency
    ))
    else
      $error("hps_llrbuf: read port %0d data not %0d cycles after address", port, LlrReadLatency);
  end

endmodule
