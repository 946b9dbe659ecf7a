// Polar codeword of one generate job.
interface hps_cw_if;
  import hps_pkg::*;

  logic valid;
  logic ready;
  gen_job_t job;
  cons_rsp_t cons;
  logic [NMax-1:0] codeword;  // d_0 at bit 0

  modport source(output valid, output job, output cons, output codeword, input ready);
  modport sink(input valid, input job, input cons, input codeword, output ready);
  modport monitor(input valid, input job, input cons, input codeword, input ready);
endinterface
