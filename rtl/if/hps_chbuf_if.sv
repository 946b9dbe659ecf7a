// Rate recovery writes into the spare half of a core's channel memory.
interface hps_chbuf_if;
  import hps_pkg::*;

  logic spare_free;  // the spare half may be written
  logic clear;  // every position of the spare half to zero
  logic wr_en;
  logic wr_accumulate;  // add to the position with saturation, else overwrite
  logic [LlrReadPorts-1:0] wr_mask;
  logic [LlrReadPorts-1:0][NAddrW-1:0] wr_addr;
  logic [LlrReadPorts-1:0][LlrW-1:0] wr_data;

  modport writer(
      input spare_free,
      output clear,
      output wr_en,
      output wr_accumulate,
      output wr_mask,
      output wr_addr,
      output wr_data
  );
  modport core(
      output spare_free,
      input clear,
      input wr_en,
      input wr_accumulate,
      input wr_mask,
      input wr_addr,
      input wr_data
  );
  modport monitor(
      input spare_free,
      input clear,
      input wr_en,
      input wr_accumulate,
      input wr_mask,
      input wr_addr,
      input wr_data
  );
endinterface
