// Loopback write port into the fill bank of the LLR buffer.
interface hps_llr_wr_if;
  import hps_pkg::*;

  logic valid;
  logic ready;
  logic [WordAddrW-1:0] addr;
  logic [WordW-1:0] data;

  // Clears the valid bits of words first..last of bank clear_bank in one cycle
  logic clear_valid;
  logic clear_bank;
  logic [WordAddrW-1:0] clear_first;
  logic [WordAddrW-1:0] clear_last;

  modport source(
      output valid,
      output addr,
      output data,
      input ready,
      output clear_valid,
      output clear_bank,
      output clear_first,
      output clear_last
  );
  modport sink(
      input valid,
      input addr,
      input data,
      output ready,
      input clear_valid,
      input clear_bank,
      input clear_first,
      input clear_last
  );
  modport monitor(
      input valid,
      input addr,
      input data,
      input ready,
      input clear_valid,
      input clear_bank,
      input clear_first,
      input clear_last
  );
endinterface
