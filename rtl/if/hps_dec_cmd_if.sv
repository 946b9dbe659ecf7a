// Decode command between the search controller, rate recovery and a core.
interface hps_dec_cmd_if;
  import hps_pkg::*;

  logic valid;
  logic ready;
  dec_cmd_t cmd;

  modport source(output valid, output cmd, input ready);
  modport sink(input valid, input cmd, output ready);
  modport monitor(input valid, input cmd, input ready);
endinterface
