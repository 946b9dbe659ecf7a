// Polar codeword of one code block of a generate job.
interface hps_cw_if;
  import hps_pkg::*;

  logic valid;
  logic ready;
  gen_job_t job;
  uci_blk_t blk;
  logic block;
  logic last;
  gen_cons_rsp_t cons;
  logic [UciNMax-1:0] codeword;  // d_0 at bit 0

  modport source(
      output valid,
      output job,
      output blk,
      output block,
      output last,
      output cons,
      output codeword,
      input ready
  );
  modport sink(
      input valid,
      input job,
      input blk,
      input block,
      input last,
      input cons,
      input codeword,
      output ready
  );
  modport monitor(
      input valid,
      input job,
      input blk,
      input block,
      input last,
      input cons,
      input codeword,
      input ready
  );
endinterface
