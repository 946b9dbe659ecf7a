// Interleaved CRC-attached bits and the construction record of one generate job.
interface hps_cbits_if;
  import hps_pkg::*;

  logic valid;
  logic ready;
  gen_job_t job;
  logic [KMax-1:0] cbits;  // c'_0 at bit 0
  cons_rsp_t cons;  // meaningful when job.meta.status is StOk

  modport source(output valid, output job, output cbits, output cons, input ready);
  modport sink(input valid, input job, input cbits, input cons, output ready);
  modport monitor(input valid, input job, input cbits, input cons, input ready);
endinterface
