// PBCH scrambling mask testbench: hps_bch against the reference model.
module tb;
  import hps_pkg::*;

  import "DPI-C" function int tb_bch_mask(
    input int interleaved,
    input int cell_id,
    input int lmax_code
  );

  localparam int unsigned RandomRequests = 4000;
  localparam int unsigned Resets = 3;
  localparam int unsigned TimeoutCycles = 200000;
  localparam int unsigned LmaxCodes = 3;
  localparam int unsigned VNum = 4;
  localparam int unsigned CellKinds = 3;  // 0, 1,007 and random

  typedef struct {
    logic [PbchA-1:0] bits;
    logic [PbchCellW-1:0] cell_id;
    lmax_e lmax;
    int cell_kind;
  } request_t;

  request_t plan[$];
  request_t sent[$];

  logic clk;
  logic rst_n;
  int cycle;
  int errors;
  int checked;
  int dropped;
  int first_cycle_requests;
  int back_to_back;
  int hits[LmaxCodes][VNum][CellKinds];
  int next_plan;
  logic burst;
  logic reset_pending;
  logic last_take;

  // DUT
  hps_bch_if port ();

  hps_bch u_bch (
      .clk  (clk),
      .rst_n(rst_n),
      .port (port.server)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // PLAN
  // Every L_max and v with cells 0, 1,007 and random first, then a random mix
  function automatic logic [PbchA-1:0] with_v(input logic [PbchA-1:0] bits, input int v);
    logic [PbchA-1:0] result = bits;
    result[PbchA-1-int'(PbchG[7])] = 1'(v >> 1);
    result[PbchA-1-int'(PbchG[8])] = 1'(v);
    return result;
  endfunction

  function automatic request_t make_request(input int lmax_code, input int v, input int cell_kind);
    request_t request;
    request.bits = with_v($urandom, v);
    request.lmax = lmax_e'(lmax_code);
    request.cell_kind = cell_kind;
    unique case (cell_kind)
      0: request.cell_id = '0;
      1: request.cell_id = PbchCellW'(PbchCellMax);
      default: request.cell_id = PbchCellW'($urandom_range(PbchCellMax, 0));
    endcase
    return request;
  endfunction

  initial begin
    for (int lmax_code = 0; lmax_code < int'(LmaxCodes); lmax_code++) begin
      for (int v = 0; v < int'(VNum); v++) begin
        for (int cell_kind = 0; cell_kind < int'(CellKinds); cell_kind++) begin
          for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
            plan.push_back(make_request(lmax_code, v, cell_kind));
          end
        end
      end
    end
    for (int index = 0; index < int'(RandomRequests); index++) begin
      plan.push_back(make_request(
                     int'($urandom_range(
                         LmaxCodes - 1, 0
                     )),
                     int'($urandom_range(
                         3, 0
                     )),
                     $urandom_range(
                         99, 0
                     ) < 10 ? int'($urandom_range(
                         1, 0)) : 2
                     ));
    end
  end

  // SCOREBOARD
  task automatic check_response();
    request_t request;
    logic [PbchA-1:0] expected;
    int v;
    if (sent.size() == 0) begin
      $display("bch: response with no request at cycle %0d", cycle);
      errors++;
      return;
    end
    request = sent.pop_front();
    expected = PbchA'(tb_bch_mask(int'(request.bits), int'(request.cell_id), int'(request.lmax)));
    v = 2 * int'(request.bits[PbchA-1-int'(PbchG[7])]) + int'(request.bits[PbchA-1-int'(PbchG[8])]);
    if (port.rsp_mask != expected) begin
      $display("bch: cell_id %0d L_max code %0d bits %08h: mask %08h, expected %08h",
               request.cell_id, request.lmax, request.bits, port.rsp_mask, expected);
      errors++;
    end
    hits[request.lmax][v][request.cell_kind]++;
    checked++;
  endtask

  // DRIVER
  // Bursts hold the request valid and the response ready for back-to-back
  // requests; elsewhere both sides pause at random
  always @(posedge clk) begin
    int upcoming;
    cycle <= cycle + 1;
    if (!rst_n) begin
      port.rsp_ready <= 1'b0;
    end else begin
      upcoming = next_plan;
      if (port.rsp_valid && port.rsp_ready) begin
        check_response();
      end
      if (port.req_valid && port.req_ready) begin
        sent.push_back(plan[next_plan]);
        if (last_take) begin
          back_to_back++;
        end
        upcoming = next_plan + 1;
        next_plan <= upcoming;
      end
      last_take <= port.req_valid && port.req_ready;
      if ($urandom_range(99, 0) < 3) begin
        burst <= !burst;
      end
      port.rsp_ready <= burst || $urandom_range(99, 0) < 60;
      if (!port.req_valid || port.req_ready) begin
        if (upcoming < plan.size() && (burst || $urandom_range(99, 0) < 50)) begin
          port.req_valid <= 1'b1;
          port.req_bits  <= plan[upcoming].bits;
          port.req_cell  <= plan[upcoming].cell_id;
          port.req_lmax  <= plan[upcoming].lmax;
        end else begin
          port.req_valid <= 1'b0;
        end
      end
    end
  end

  // RESETS
  // Each reset lands while a request waits or a response is owed. The
  // request in flight is lost, and the next one is offered in the first
  // cycle after the reset.
  initial begin
    cycle = 0;
    errors = 0;
    checked = 0;
    dropped = 0;
    first_cycle_requests = 0;
    back_to_back = 0;
    next_plan = 0;
    burst = 1'b0;
    last_take = 1'b0;
    foreach (hits[lmax_code, v, cell_kind]) begin
      hits[lmax_code][v][cell_kind] = 0;
    end
    port.req_valid = 1'b0;
    port.req_bits = '0;
    port.req_cell = '0;
    port.req_lmax = Lmax4;
    port.rsp_ready = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int index = 1; index <= int'(Resets); index++) begin
      wait (next_plan >= index * plan.size() / (Resets + 1));
      do begin
        @(negedge clk);
      end while (!(port.req_valid || port.rsp_valid));
      rst_n = 1'b0;
      dropped += sent.size();
      sent.delete();
      port.req_valid = 1'b0;
      last_take = 1'b0;
      repeat (2 + $urandom_range(3, 0)) @(posedge clk);
      // The request rises with the reset's end
      @(negedge clk);
      rst_n = 1'b1;
      port.req_valid = 1'b1;
      port.req_bits = plan[next_plan].bits;
      port.req_cell = plan[next_plan].cell_id;
      port.req_lmax = plan[next_plan].lmax;
      first_cycle_requests++;
    end
  end

  // END OF TEST
  initial begin
    int missing;
    do begin
      @(negedge clk);
    end while (!(next_plan == plan.size() && sent.size() == 0 && !port.rsp_valid) &&
               cycle < TimeoutCycles);
    repeat (4) @(posedge clk);
    missing = 0;
    foreach (hits[lmax_code, v, cell_kind]) begin
      if (hits[lmax_code][v][cell_kind] == 0) begin
        $display("bch: no mask checked for L_max code %0d, v %0d, cell_id kind %0d", lmax_code, v,
                 cell_kind);
        missing++;
      end
    end
    $display(
        "bch: %0d masks checked, %0d back-to-back requests, %0d lost to %0d resets, %0d cycles",
        checked, back_to_back, dropped, Resets, cycle);
    if (cycle >= TimeoutCycles) begin
      $fatal(1, "bch: FAIL, timeout with %0d of %0d requests offered", next_plan, plan.size());
    end
    if (errors != 0 || missing != 0 || u_bch.u_bch_chk.failures != 0 ||
        first_cycle_requests != int'(Resets) || checked + dropped != plan.size()) begin
      $fatal(1, "bch: FAIL, %0d mismatches, %0d combinations missed, %0d assertion failures",
             errors, missing, u_bch.u_bch_chk.failures);
    end
    $display("bch: PASS");
    $finish;
  end

endmodule

bind hps_bch hps_bch_chk u_bch_chk (.*);
