// Search job hand-off from the slot sequencer to the search controller.
interface hps_srch_job_if;
  import hps_pkg::*;

  logic valid;
  logic ready;
  srch_job_t job;

  modport source(output valid, output job, input ready);
  modport sink(input valid, input job, output ready);
  modport monitor(input valid, input job, input ready);
endinterface
