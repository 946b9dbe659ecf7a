// One read port of the LLR buffer, fixed latency of LlrReadLatency cycles.
interface hps_llr_rd_if;
  import hps_pkg::*;

  logic en;
  logic bank;
  logic [WordAddrW-1:0] addr;
  logic data_valid;
  logic word_valid;  // valid bit of the word read, beside data_valid
  logic [WordW-1:0] data;  // unwritten words read as zero

  modport master(
      output en,
      output bank,
      output addr,
      input data_valid,
      input word_valid,
      input data
  );
  modport slave(
      input en,
      input bank,
      input addr,
      output data_valid,
      output word_valid,
      output data
  );
  modport monitor(input en, input bank, input addr, input data_valid, input word_valid, input data);
endinterface
