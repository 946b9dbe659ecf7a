read_slang --top hps_cons_ports rtl/pkg/hps_pkg.sv rtl/pkg/hps_rom_pkg.sv rtl/if/hps_cons_if.sv rtl/if/hps_gen_cons_if.sv rtl/gen/hps_cons.sv dv/mutants/hps_cons_ports.sv
prep -flatten -top hps_cons_ports
rename hps_cons_ports gold
design -stash gold
read_slang --top hps_cons_ports rtl/pkg/hps_pkg.sv rtl/pkg/hps_rom_pkg.sv rtl/if/hps_cons_if.sv rtl/if/hps_gen_cons_if.sv build/mutants/m142/rtl/gen/hps_cons.sv dv/mutants/hps_cons_ports.sv
prep -flatten -top hps_cons_ports
rename hps_cons_ports gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
