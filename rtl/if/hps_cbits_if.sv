// CRC-attached bits of one code block and the construction record of its generate job.
interface hps_cbits_if;
  import hps_pkg::*;

  logic valid;
  logic ready;
  gen_job_t job;
  uci_blk_t blk;  // UCI block sizes, zero for PDCCH
  logic block;  // block index, 0 or 1
  logic last;  // last block of the job, always set for PDCCH
  logic [UciKMax-1:0] cbits;  // c'_0 at bit 0
  gen_cons_rsp_t cons;  // meaningful when job.meta.status is StOk

  modport source(
      output valid,
      output job,
      output blk,
      output block,
      output last,
      output cbits,
      output cons,
      input ready
  );
  modport sink(
      input valid,
      input job,
      input blk,
      input block,
      input last,
      input cbits,
      input cons,
      output ready
  );
  modport monitor(
      input valid,
      input job,
      input blk,
      input block,
      input last,
      input cbits,
      input cons,
      input ready
  );
endinterface
