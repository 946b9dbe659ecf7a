# m506: hps_srch_rpt resets its mask-request flag to one. The flag is read
# only outside the idle state, and every idle cycle clears it, so the reset
# value never reaches an output. hps_srch_rpt_miter.sv proves the unit and
# the mutant copy equal from any common state in which the flags differ only
# when idle (one-step induction, smtbmc with bitwuzla, depth 2). Run it with
# dv/mutants/prove.sh m506, or with make mutant-proofs.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top hps_srch_rpt_miter hps_pkg.sv hps_rpt_if.sv hps_bch_if.sv hps_srch_pkg.sv hps_srch_rpt.sv gate.sv hps_srch_rpt_miter.sv
prep -top hps_srch_rpt_miter
memory_map
opt -fast

[files]
../../rtl/pkg/hps_pkg.sv
../../rtl/if/hps_rpt_if.sv
../../rtl/if/hps_bch_if.sv
../../rtl/ctl/hps_srch_pkg.sv
../../rtl/ctl/hps_srch_rpt.sv
../../build/mutants/m180/gate.sv
hps_srch_rpt_miter.sv
