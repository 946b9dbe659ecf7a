# m199: hps_scl_llr loads its operand registers also in a cycle with no
# valid step or with a bypass step. Three tasks make the proof, each by
# induction with smtbmc and bitwuzla.
# llr: a miter of hps_scl_llr against the mutant copy, with a free RAM
# stand-in tied between the copies. The RAMs of both copies take the same
# ports, and the operands match wherever the step reads them, given write
# data that match in every valid compute step (depth 1).
# pe: two copies of hps_scl_pe whose operands match only where the step
# reads them give the same result in every valid compute step and the same
# registered outputs (depth 1).
# seq: hps_scl_seq issues every step as the other two tasks assume, and its
# step pipeline is the one of the llr miter (depth 3).
# The llr task's operands at a cycle come from registers, so they depend on
# the write data of earlier cycles only, and the two results chain by
# induction over the cycles into the equivalence of the core's arrays and
# processing elements. Run it with dv/mutants/prove.sh m199, or with make
# mutant-proofs.
[tasks]
llr
pe
seq

[options]
mode prove
llr: depth 1
pe: depth 1
seq: depth 3

[engines]
smtbmc bitwuzla

[script]
llr: read_slang --top hps_scl_llr_miter hps_pkg.sv hps_scl_pkg.sv hps_scl_step_pkg.sv hps_ram_tp_free.sv hps_scl_llr.sv gate.sv hps_scl_llr_miter.sv
pe: read_slang --top hps_scl_pe_miter hps_pkg.sv hps_scl_pkg.sv hps_scl_step_pkg.sv hps_scl_pe.sv hps_scl_pe_miter.sv
seq: read_slang --top hps_scl_seq_step_check hps_pkg.sv hps_scl_pkg.sv hps_scl_step_pkg.sv hps_scl_seq.sv hps_scl_seq_step_check.sv
llr: prep -top hps_scl_llr_miter
pe: prep -top hps_scl_pe_miter
seq: prep -top hps_scl_seq_step_check
opt -fast

[files]
../../rtl/pkg/hps_pkg.sv
../../rtl/rx/hps_scl_pkg.sv
../../rtl/rx/hps_scl_llr.sv
../../rtl/rx/hps_scl_pe.sv
../../rtl/rx/hps_scl_seq.sv
../../build/mutants/m199/gate.sv
hps_scl_step_pkg.sv
hps_ram_tp_free.sv
hps_scl_llr_miter.sv
hps_scl_pe_miter.sv
hps_scl_seq_step_check.sv
