`verilator_config
// The shared package serves every unit, so a unit's lint sees many parameters it does not use
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/hps_pkg.sv"
// Generated ROM tables are read in part by each unit
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/hps_rom_pkg.sv"
