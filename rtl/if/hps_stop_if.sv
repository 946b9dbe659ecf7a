// Metric-stop threshold read from an active bank of the register file.
interface hps_stop_if;
  import hps_pkg::*;

  logic parity;  // epoch parity selects the active bank
  al_code_t al;
  logic [StopKBinW-1:0] k_bin;
  logic [StopPoints-1:0][PmBaseW-1:0] threshold;  // registered, one cycle after the address

  modport reader(output parity, output al, output k_bin, input threshold);
  modport bank(input parity, input al, input k_bin, output threshold);
  modport monitor(input parity, input al, input k_bin, input threshold);
endinterface
