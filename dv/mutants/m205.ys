# m205: hps_scl_pe marks every lane of a stage-5 step as in the node only
# through lane < 2^5, which holds for all 32 lanes, so in_node is unchanged
# for every stage. Proved by equivalence of the unit against the mutant copy.
read_slang --top hps_scl_pe rtl/pkg/hps_pkg.sv rtl/pkg/hps_rom_pkg.sv rtl/rx/hps_scl_pkg.sv rtl/rx/hps_scl_pe.sv
prep -flatten -top hps_scl_pe
rename hps_scl_pe gold
design -stash gold
read_slang --top hps_scl_pe rtl/pkg/hps_pkg.sv rtl/pkg/hps_rom_pkg.sv rtl/rx/hps_scl_pkg.sv build/mutants/m205/rtl/rx/hps_scl_pe.sv
prep -flatten -top hps_scl_pe
rename hps_scl_pe gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
async2sync
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
