// Result register of a decoder core, released by the search controller.
interface hps_core_result_if;
  import hps_pkg::*;

  logic valid;
  logic ready;  // release
  core_result_t result;

  modport source(output valid, output result, input ready);
  modport sink(input valid, input result, output ready);
  modport monitor(input valid, input result, input ready);
endinterface
