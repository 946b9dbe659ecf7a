`verilator_config
// The shared package serves every unit, so a unit's lint sees many parameters it does not use
lint_off -rule UNUSEDPARAM -file "*hps_pkg.sv"
// Generated ROM tables are read in part by each unit
lint_off -rule UNUSEDPARAM -file "*hps_rom_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*hps_chan_rom_pkg.sv"
// c_init keeps n_RNTI modulo 2^15, so its top bit is unused by definition
lint_off -rule UNUSEDSIGNAL -file "*hps_pkg.sv" -match "*n_rnti*"
// These interfaces name their data signal like the top-level instance that carries it
lint_off -rule VARHIDDEN -file "*hps_cbits_if.sv"
lint_off -rule VARHIDDEN -file "*hps_cw_if.sv"
