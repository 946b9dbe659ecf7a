// Code construction at gate level: the synthesized netlist behind the interface ports of hps_cons.
module hps_cons (
    input logic                  clk,
    input logic                  rst_n,
          hps_gen_cons_if.server gen_port,
          hps_cons_if.server     srch_port
);

  hps_cons_gates u_gates (
      .clk                  (clk),
      .rst_n                (rst_n),
      .\gen_port.req_valid  (gen_port.req_valid),
      .\gen_port.req        (gen_port.req),
      .\gen_port.req_ready  (gen_port.req_ready),
      .\gen_port.rsp_valid  (gen_port.rsp_valid),
      .\gen_port.rsp        (gen_port.rsp),
      .\gen_port.rsp_ready  (gen_port.rsp_ready),
      .\gen_port.flush      (gen_port.flush),
      .\srch_port.req_valid (srch_port.req_valid),
      .\srch_port.req       (srch_port.req),
      .\srch_port.req_ready (srch_port.req_ready),
      .\srch_port.rsp_valid (srch_port.rsp_valid),
      .\srch_port.rsp       (srch_port.rsp),
      .\srch_port.rsp_ready (srch_port.rsp_ready),
      .\srch_port.flush     (srch_port.flush)
  );

endmodule
