// Bound checker of the PBCH payload scrambling unit.
module hps_bch_chk
  import hps_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          hps_bch_if.server port
);

  // START OF CHECKING
  // The unit reset may be a registered copy of the port reset, so checking
  // starts after two reset cycles in a row, as in the other checkers.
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

  // Failures are counted so that a testbench can refuse to pass after one
  int unsigned failures = 0;

  function automatic void report_failure(input string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  // Unscrambled positions: the half-frame bit, the SFN's 3rd and 2nd LSB,
  // and for L_max 64 the three SSB index bits
  function automatic logic [PbchA-1:0] fixed_bits(input logic long_ssb);
    logic [PbchA-1:0] fixed;
    fixed = '0;
    fixed[PbchA-1-int'(PbchG[10])] = 1'b1;
    fixed[PbchA-1-int'(PbchG[7])] = 1'b1;
    fixed[PbchA-1-int'(PbchG[8])] = 1'b1;
    if (long_ssb) begin
      for (int unsigned j = 11; j < 14; j++) begin
        fixed[PbchA-1-int'(PbchG[j])] = 1'b1;
      end
    end
    return fixed;
  endfunction

  // REQUEST TRACKING
  logic take;
  logic give;
  logic owed_q;
  logic long_ssb_q;

  assign take = port.req_valid && port.req_ready;
  assign give = port.rsp_valid && port.rsp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_q <= 1'b0;
    end else if (take) begin
      owed_q <= 1'b1;
    end else if (give) begin
      owed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      long_ssb_q <= port.req_lmax == Lmax64;
    end
  end

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !port.rsp_valid && !port.req_ready)
  else report_failure("a_reset_quiet");

  // HANDSHAKES
  a_req_held :
  assert property (@(posedge clk) disable iff (!checking)
                   port.req_valid && !port.req_ready |=> port.req_valid &&
                   $stable(
      {port.req_bits, port.req_cell, port.req_lmax}
  ))
  else report_failure("a_req_held");

  a_rsp_held :
  assert property (@(posedge clk) disable iff (!checking)
                   port.rsp_valid && !port.rsp_ready |=> port.rsp_valid && $stable(
      port.rsp_mask
  ))
  else report_failure("a_rsp_held");

  // Every request gets exactly one response, in the next cycle
  a_rsp_next :
  assert property (@(posedge clk) disable iff (!checking) take |=> port.rsp_valid)
  else report_failure("a_rsp_next");

  a_rsp_owed :
  assert property (@(posedge clk) disable iff (!checking) port.rsp_valid |-> owed_q)
  else report_failure("a_rsp_owed");

  a_one_owed :
  assert property (@(posedge clk) disable iff (!checking) take && owed_q |-> give)
  else report_failure("a_one_owed");

  // MASK
  a_fixed_clear :
  assert property (@(posedge clk) disable iff (!checking)
                   port.rsp_valid |-> (port.rsp_mask & fixed_bits(
      long_ssb_q
  )) == '0)
  else report_failure("a_fixed_clear");

endmodule
