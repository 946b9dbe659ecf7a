// Generate job hand-off from the slot sequencer to the generate chain.
interface hps_gen_job_if;
  import hps_pkg::*;

  logic valid;
  logic ready;
  gen_job_t job;

  modport source(output valid, output job, input ready);
  modport sink(input valid, input job, output ready);
  modport monitor(input valid, input job, input ready);
endinterface
