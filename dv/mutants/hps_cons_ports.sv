// Construction unit with its client interfaces opened into flat ports, for the equivalence proof of a mutant.
module hps_cons_ports
  import hps_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  logic          gen_req_valid,
    output logic          gen_req_ready,
    input  gen_cons_req_t gen_req,
    output logic          gen_rsp_valid,
    input  logic          gen_rsp_ready,
    output gen_cons_rsp_t gen_rsp,
    input  logic          gen_flush,
    input  logic          srch_req_valid,
    output logic          srch_req_ready,
    input  cons_req_t     srch_req,
    output logic          srch_rsp_valid,
    input  logic          srch_rsp_ready,
    output cons_rsp_t     srch_rsp,
    input  logic          srch_flush
);

  hps_gen_cons_if gen_port ();
  hps_cons_if srch_port ();

  assign gen_port.req_valid = gen_req_valid;
  assign gen_req_ready = gen_port.req_ready;
  assign gen_port.req = gen_req;
  assign gen_rsp_valid = gen_port.rsp_valid;
  assign gen_port.rsp_ready = gen_rsp_ready;
  assign gen_rsp = gen_port.rsp;
  assign gen_port.flush = gen_flush;

  assign srch_port.req_valid = srch_req_valid;
  assign srch_req_ready = srch_port.req_ready;
  assign srch_port.req = srch_req;
  assign srch_rsp_valid = srch_port.rsp_valid;
  assign srch_port.rsp_ready = srch_rsp_ready;
  assign srch_rsp = srch_port.rsp;
  assign srch_port.flush = srch_flush;

  hps_cons u_cons (
      .clk      (clk),
      .rst_n    (rst_n),
      .gen_port (gen_port.server),
      .srch_port(srch_port.server)
  );

endmodule
