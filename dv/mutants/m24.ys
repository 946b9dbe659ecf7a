# GOLD
read_slang --top hps_enc_ports rtl/pkg/hps_pkg.sv rtl/if/hps_slot_if.sv rtl/if/hps_cbits_if.sv rtl/if/hps_cw_if.sv rtl/gen/hps_enc.sv dv/mutants/hps_enc_ports.sv
hierarchy -top hps_enc_ports
proc
flatten
# Every x of the source is read as 0 in both copies, before an optimization
# can resolve it differently in each.
setundef -zero
prep -top hps_enc_ports
dffunmap
select -assert-none t:$mem* t:$*latch* t:$sr t:$*_SR_*
# Only the flip-flops are everted (t:* selects no wire): each register becomes
# an input for its value and an output for its next value, so the miter
# compares them from any common state.
expose -evert-dff t:*
opt_clean
select -assert-none t:$*ff* t:$*FF*
check -assert
rename hps_enc_ports gold
design -stash gold

# GATE
read_slang --top hps_enc_ports rtl/pkg/hps_pkg.sv rtl/if/hps_slot_if.sv rtl/if/hps_cbits_if.sv rtl/if/hps_cw_if.sv build/mutants/m24/rtl/gen/hps_enc.sv dv/mutants/hps_enc_ports.sv
hierarchy -top hps_enc_ports
proc
flatten
setundef -zero
prep -top hps_enc_ports
dffunmap
select -assert-none t:$mem* t:$*latch* t:$sr t:$*_SR_*
expose -evert-dff t:*
opt_clean
select -assert-none t:$*ff* t:$*FF*
check -assert
rename hps_enc_ports gate
design -stash gate

# MITER
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert -make_outputs gold gate miter
hierarchy -top miter
opt
sat -verify -prove-asserts -show-ports miter
