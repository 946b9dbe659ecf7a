// Configuration snapshot read of one UE record from an active bank.
interface hps_cfg_if;
  import hps_pkg::*;

  logic [UeW-1:0] ue;
  logic parity;  // epoch parity selects the active bank
  ue_cfg_t cfg;  // same cycle

  modport reader(output ue, output parity, input cfg);
  modport bank(input ue, input parity, output cfg);
  modport monitor(input ue, input parity, input cfg);
endinterface
