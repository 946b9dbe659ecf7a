// Settings from the register file and event pulses back to its counters.
interface hps_csr_if;
  import hps_pkg::*;

  logic [GainW-1:0] gain;
  logic llr_drop;  // one LLR beat dropped

  modport regs(output gain, input llr_drop);
  modport chan(input gain);
  modport llrbuf(output llr_drop);
endinterface
