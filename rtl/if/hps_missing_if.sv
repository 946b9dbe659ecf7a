// LLRs-missing flag of a decode entry, from rate recovery to the search controller.
interface hps_missing_if;
  import hps_pkg::*;

  logic valid;  // the cycle after the entry's hand-off to a core
  logic [DecIdxW-1:0] entry;
  logic missing;  // a word the entry read was not valid

  modport source(output valid, output entry, output missing);
  modport sink(input valid, input entry, input missing);
  modport monitor(input valid, input entry, input missing);
endinterface
