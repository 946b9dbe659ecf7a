module hps_llrbuf_inner_chk
  import hps_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    // Checking starts with the port checker bound beside this one
    input logic                    checking,
    input logic                    tvalid,
    input logic                    tready,
    input logic                    beat_future,
    input logic                    beat_write,
    input logic                    beat_drop,
    input logic                    llr_drop,
    input logic [     WordAddrW:0] packet_word,
    input logic                    loop_valid,
    input logic                    write_valid,
    input logic                    write_bank,
    input logic [LlrReadPorts-1:0] read_en,
    input logic [LlrReadPorts-1:0] read_bank,
    input logic [LlrReadPorts-1:0] lookup_valid,
    input logic [LlrReadPorts-1:0] data_valid,
    input logic [LlrReadPorts-1:0] port_word_valid
);

  // RESET
  assert property (@(posedge clk) !rst_n |=> !llr_drop && !write_valid)
  else $error("hps_llrbuf: activity in reset");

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
  assert property (@(posedge clk) disable iff (!checking) !(loop_valid && beat_write))
  else $error("hps_llrbuf: stream and loopback write in one cycle");

  // A single-port bank cannot be read and written in one cycle
  for (genvar port = 0; port < LlrReadPorts; port++) begin : g_port
    assert property (@(posedge clk) disable iff (!checking)
        !(write_valid && read_en[port] && (read_bank[port] == write_bank)))
    else $error("hps_llrbuf: read port %0d reads the bank being written", port);

    // The port's valid bit is the one looked up in the address cycle
    assert property (@(posedge clk) disable iff (!checking)
        data_valid[port] |-> port_word_valid[port] == $past(lookup_valid[port], LlrReadLatency))
    else $error("hps_llrbuf: read port %0d valid bit is not the word's", port);
  end

endmodule
