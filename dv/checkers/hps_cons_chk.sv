// Bound checker of the code construction unit.
module hps_cons_chk
  import hps_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          hps_gen_cons_if.server gen_port,
          hps_cons_if.server     srch_port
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

  // Failures are counted so that a testbench can refuse to pass after one
  int unsigned failures = 0;

  function automatic void report_failure(input string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  localparam int unsigned LatencyMargin = 16;
  localparam int unsigned LatencyW = 8;

  // ENGINE TRACKING
  logic busy_q;
  logic [UciKW-1:0] k_q;
  logic uci_q;
  logic [LatencyW-1:0] age_q;
  logic gen_accept;
  logic srch_accept;
  logic gen_done;
  logic srch_done;
  logic owner_srch_q;

  assign gen_accept = gen_port.req_valid && gen_port.req_ready;
  assign srch_accept = srch_port.req_valid && srch_port.req_ready;
  assign gen_done = (gen_port.rsp_valid && gen_port.rsp_ready) || (!owner_srch_q && gen_port.flush);
  assign srch_done = (srch_port.rsp_valid && srch_port.rsp_ready) || (owner_srch_q && srch_port.flush);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      owner_srch_q <= 1'b0;
      age_q <= '0;
    end else if (gen_accept || srch_accept) begin
      busy_q <= 1'b1;
      owner_srch_q <= srch_accept;
      k_q <= srch_accept ? srch_port.req.k : gen_port.req.k;
      uci_q <= srch_accept ? srch_port.req.kind == KindUci : gen_port.req.kind == KindUci;
      age_q <= '0;
    end else if (busy_q && (owner_srch_q ? srch_done : gen_done)) begin
      busy_q <= 1'b0;
    end else if (busy_q && age_q != '1) begin
      age_q <= age_q + LatencyW'(1);
    end
  end

  // UCI constructions have N up to 1,024 and three parity-check bits for K 18 to 25
  function automatic logic info_ok(input cons_rsp_t rsp, input logic [UciKW-1:0] k,
                                   input logic uci);
    logic [UciNMax-1:0] above_n;
    int unsigned n_limit;
    int unsigned pc_count;
    above_n = {UciNMax{1'b1}} << (1 << rsp.n_log2);
    n_limit = uci ? UciNLog2Max : PdcchNLog2Max;
    pc_count = uci && k >= UciKW'(UciAMin + UciCrcShortW) && k < UciKW'(UciAShortCrc + UciCrcShortW) ?
        UciPcNum : 0;
    return rsp.n_log2 >= NLog2W'(NLog2Min) && rsp.n_log2 <= NLog2W'(n_limit) &&
        ((rsp.info | rsp.pc) & above_n) == '0 && (rsp.info & rsp.pc) == '0 &&
        $countones(rsp.info) == int'(k) && $countones(rsp.pc) == int'(pc_count);
  endfunction

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !gen_port.rsp_valid && !srch_port.rsp_valid)
  else report_failure("a_reset_quiet");

  // REQUESTS
  function automatic logic request_ok(input cons_req_t req);
    return req.k != '0 && UciEW'(req.k) <= req.e &&
        (req.kind == KindUci ? req.e <= UciEW'(UciEMax) :
         req.e <= UciEW'(EMax) && req.k <= UciKW'(KMax));
  endfunction

  a_k_within_e :
  assert property (@(posedge clk) disable iff (!checking) srch_accept |-> request_ok(srch_port.req))
  else report_failure("a_k_within_e");

  a_gen_k_within_e :
  assert property (@(posedge clk) disable iff (!checking) gen_accept |-> request_ok(gen_port.req))
  else report_failure("a_gen_k_within_e");

  a_one_grant :
  assert property (@(posedge clk) disable iff (!checking) !(gen_port.req_ready && srch_port.req_ready))
  else report_failure("a_one_grant");

  a_one_at_a_time :
  assert property (@(posedge clk) disable iff (!checking) busy_q |-> !gen_port.req_ready && !srch_port.req_ready)
  else report_failure("a_one_at_a_time");

  a_no_grant_in_flush :
  assert property (@(posedge clk) disable iff (!checking)
                   !(gen_port.flush && gen_port.req_ready) && !(srch_port.flush && srch_port.req_ready))
  else report_failure("a_no_grant_in_flush");

  a_gen_req_held :
  assert property (@(posedge clk) disable iff (!checking)
                   gen_port.req_valid && !gen_port.req_ready |=>
                   (gen_port.req_valid && $stable(
      gen_port.req
  )) || gen_port.flush)
  else report_failure("a_gen_req_held");

  a_srch_req_held :
  assert property (@(posedge clk) disable iff (!checking)
                   srch_port.req_valid && !srch_port.req_ready |=>
                   (srch_port.req_valid && $stable(
      srch_port.req
  )) || srch_port.flush)
  else report_failure("a_srch_req_held");

  // RESPONSES
  a_one_response :
  assert property (@(posedge clk) disable iff (!checking) !(gen_port.rsp_valid && srch_port.rsp_valid))
  else report_failure("a_one_response");

  a_response_owner :
  assert property (@(posedge clk) disable iff (!checking)
                   (!gen_port.rsp_valid || (busy_q && !owner_srch_q)) &&
                   (!srch_port.rsp_valid || (busy_q && owner_srch_q)))
  else report_failure("a_response_owner");

  a_gen_rsp_held :
  assert property (@(posedge clk) disable iff (!checking)
                   gen_port.rsp_valid && !gen_port.rsp_ready && !gen_port.flush |=>
                   gen_port.rsp_valid && $stable(
      gen_port.rsp
  ))
  else report_failure("a_gen_rsp_held");

  a_srch_rsp_held :
  assert property (@(posedge clk) disable iff (!checking)
                   srch_port.rsp_valid && !srch_port.rsp_ready && !srch_port.flush |=>
                   srch_port.rsp_valid && $stable(
      srch_port.rsp
  ))
  else report_failure("a_srch_rsp_held");

  a_gen_flush_drops :
  assert property (@(posedge clk) disable iff (!checking)
                   gen_port.flush && busy_q && !owner_srch_q |=> !gen_port.rsp_valid)
  else report_failure("a_gen_flush_drops");

  a_srch_flush_drops :
  assert property (@(posedge clk) disable iff (!checking)
                   srch_port.flush && busy_q && owner_srch_q |=> !srch_port.rsp_valid)
  else report_failure("a_srch_flush_drops");

  a_client_quiet_in_flush :
  assert property (@(posedge clk) disable iff (!checking)
                   (!gen_port.flush || (!gen_port.req_valid && !gen_port.rsp_ready)) &&
                   (!srch_port.flush || (!srch_port.req_valid && !srch_port.rsp_ready)))
  else report_failure("a_client_quiet_in_flush");

  a_gen_info :
  assert property (@(posedge clk) disable iff (!checking) gen_port.rsp_valid |-> info_ok(
      gen_port.rsp, k_q, uci_q
  ))
  else report_failure("a_gen_info");

  a_srch_info :
  assert property (@(posedge clk) disable iff (!checking) srch_port.rsp_valid |-> info_ok(
      srch_port.rsp, k_q, uci_q
  ))
  else report_failure("a_srch_info");

  // N / 8 + 16 cycles from acceptance to the response
  a_latency :
  assert property (@(posedge clk) disable iff (!checking)
                   busy_q && (gen_port.rsp_valid || srch_port.rsp_valid) && !$past(
      gen_port.rsp_valid || srch_port.rsp_valid
  ) |-> int'(age_q) + 1 <=
      (1 << (gen_port.rsp_valid ? gen_port.rsp.n_log2 : srch_port.rsp.n_log2)) / 8 + LatencyMargin)
  else report_failure("a_latency");

endmodule
