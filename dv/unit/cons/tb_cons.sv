// Construction unit testbench: two clients, PDCCH and UCI, against the reference model.
module tb;
  import hps_pkg::*;

  localparam int unsigned TimeoutCycles = 400000;

  logic clk;
  logic rst_n;
  int   cycle;

  hps_gen_cons_if gen_port ();
  hps_cons_if srch_port ();

  int checked[2];
  int errors[2];
  int flushes[2];
  int resets[2];
  logic [1:0] done;

  // DUT
  hps_cons u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .gen_port (gen_port.server),
      .srch_port(srch_port.server)
  );

  cons_gen_client #(
      .Client(0)
  ) u_gen (
      .clk    (clk),
      .rst_n  (rst_n),
      .port   (gen_port.client),
      .checked(checked[0]),
      .errors (errors[0]),
      .flushes(flushes[0]),
      .resets (resets[0]),
      .done   (done[0])
  );

  cons_client #(
      .Client(1)
  ) u_srch (
      .clk    (clk),
      .rst_n  (rst_n),
      .port   (srch_port.client),
      .checked(checked[1]),
      .errors (errors[1]),
      .flushes(flushes[1]),
      .resets (resets[1]),
      .done   (done[1])
  );

  // CLOCK AND RESETS
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Two resets land in mid-traffic at drawn cycles
  initial begin
    int first_reset;
    int second_reset;
    cycle = 0;
    rst_n = 1'b0;
    first_reset = 5000 + int'($urandom_range(5000, 0));
    second_reset = 20000 + int'($urandom_range(5000, 0));
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    wait (cycle == first_reset);
    rst_n <= 1'b0;
    repeat (3 + $urandom_range(3, 0)) @(posedge clk);
    rst_n <= 1'b1;
    wait (cycle == second_reset);
    rst_n <= 1'b0;
    repeat (3 + $urandom_range(3, 0)) @(posedge clk);
    rst_n <= 1'b1;
  end

  // UCI MEETINGS
  // A UCI request counts when it is accepted after waiting on a UCI
  // construction of the other port
  localparam int unsigned MeetsWanted = 10;

  int uci_meets[2];
  logic busy;
  logic busy_srch;
  logic busy_uci;
  logic [1:0] waited;
  logic [1:0] offer_uci;
  logic [1:0] accept;
  logic [1:0] flush;

  assign offer_uci = {srch_port.req_valid && srch_port.req.kind == KindUci,
                      gen_port.req_valid && gen_port.req.kind == KindUci};
  assign accept = {srch_port.req_valid && srch_port.req_ready,
                   gen_port.req_valid && gen_port.req_ready};
  assign flush = {srch_port.flush, gen_port.flush};

  always @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      waited <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (accept[port] || flush[port]) begin
          waited[port] <= 1'b0;
        end else if (offer_uci[port] && busy && busy_uci && busy_srch != 1'(port)) begin
          waited[port] <= 1'b1;
        end
        if (accept[port] && offer_uci[port] && waited[port]) begin
          uci_meets[port] <= uci_meets[port] + 1;
        end
      end
      if (accept != '0) begin
        busy <= 1'b1;
        busy_srch <= accept[1];
        busy_uci <= accept[1] ? offer_uci[1] : offer_uci[0];
      end else if (busy && (busy_srch ? (srch_port.rsp_valid && srch_port.rsp_ready) || flush[1] :
                                        (gen_port.rsp_valid && gen_port.rsp_ready) || flush[0])) begin
        busy <= 1'b0;
      end
    end
  end

  // END OF TEST
  initial begin
    int total_checked;
    int total_errors;
    int planned;
    wait (done == 2'b11 || cycle == TimeoutCycles);
    total_checked = checked[0] + checked[1];
    total_errors = errors[0] + errors[1];
    planned = u_gen.planned() + u_srch.planned();
    $display(
        "cons: %0d of %0d constructions checked, %0d flushes, %0d requests cut by reset, %0d cycles",
        total_checked, planned, flushes[0] + flushes[1], resets[0] + resets[1], cycle);
    $display("cons: UCI requests accepted after a UCI request of the other port, %0d generate, %0d search",
             uci_meets[0], uci_meets[1]);
    if (done != 2'b11) begin
      $fatal(1, "cons: FAIL, timeout");
    end
    if (uci_meets[0] < int'(MeetsWanted) || uci_meets[1] < int'(MeetsWanted)) begin
      $fatal(1, "cons: FAIL, too few UCI requests met on both ports");
    end
    if (total_errors != 0 || total_checked != planned || u_dut.u_cons_chk.failures != 0) begin
      $fatal(1, "cons: FAIL, %0d mismatches, %0d assertion failures", total_errors,
             u_dut.u_cons_chk.failures);
    end
    $display("cons: PASS");
    $finish;
  end

endmodule

bind hps_cons hps_cons_chk u_cons_chk (.*);
