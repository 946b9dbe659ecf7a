// Report packet stream, 64-bit beats.
interface hps_rpt_if;
  import hps_pkg::*;

  logic valid;
  logic ready;
  logic [RptW-1:0] data;
  logic last;

  modport source(output valid, output data, output last, input ready);
  modport sink(input valid, input data, input last, output ready);
  modport monitor(input valid, input data, input last, input ready);
endinterface
