// Bit pairs of one generate job from the rate matcher to the channel unit.
interface hps_sym_if;
  import hps_pkg::*;

  logic valid;
  logic ready;
  sym_beat_t beat;

  modport source(output valid, output beat, input ready);
  modport sink(input valid, input beat, output ready);
  modport monitor(input valid, input beat, input ready);
endinterface
