# GOLD
read_slang --top hps_cons_ports rtl/pkg/hps_pkg.sv rtl/pkg/hps_rom_pkg.sv rtl/if/hps_cons_if.sv rtl/if/hps_gen_cons_if.sv rtl/gen/hps_cons.sv dv/mutants/hps_cons_ports.sv
hierarchy -top hps_cons_ports
proc
flatten
# Every x of the source is read as 0 in both copies, before an optimization
# can resolve it differently in each.
setundef -zero
prep -top hps_cons_ports
dffunmap
select -assert-none t:$mem* t:$*latch* t:$sr t:$*_SR_*
# Only the flip-flops are everted (t:* selects no wire): each register becomes
# an input for its value and an output for its next value, so the miter
# compares them from any common state.
expose -evert-dff t:*
opt_clean
select -assert-none t:$*ff* t:$*FF*
check -assert
rename hps_cons_ports gold
design -stash gold

# GATE
read_slang --top hps_cons_ports rtl/pkg/hps_pkg.sv rtl/pkg/hps_rom_pkg.sv rtl/if/hps_cons_if.sv rtl/if/hps_gen_cons_if.sv build/mutants/m142/rtl/gen/hps_cons.sv dv/mutants/hps_cons_ports.sv
hierarchy -top hps_cons_ports
proc
flatten
setundef -zero
prep -top hps_cons_ports
dffunmap
select -assert-none t:$mem* t:$*latch* t:$sr t:$*_SR_*
expose -evert-dff t:*
opt_clean
select -assert-none t:$*ff* t:$*FF*
check -assert
rename hps_cons_ports gate
design -stash gate

# MITER
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert -make_outputs gold gate miter
hierarchy -top miter
opt
sat -verify -prove-asserts -show-ports miter
