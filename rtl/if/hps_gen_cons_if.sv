// Generate client port of the code construction unit, both kinds.
interface hps_gen_cons_if;
  import hps_pkg::*;

  logic req_valid;
  logic req_ready;
  gen_cons_req_t req;
  logic rsp_valid;
  logic rsp_ready;
  gen_cons_rsp_t rsp;
  logic flush;  // drops this client's request in progress

  modport client(
      output req_valid,
      output req,
      input req_ready,
      input rsp_valid,
      input rsp,
      output rsp_ready,
      output flush
  );
  modport server(
      input req_valid,
      input req,
      output req_ready,
      output rsp_valid,
      output rsp,
      input rsp_ready,
      input flush
  );
  modport monitor(
      input req_valid,
      input req,
      input req_ready,
      input rsp_valid,
      input rsp,
      input rsp_ready,
      input flush
  );
endinterface
