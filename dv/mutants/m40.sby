# m40: the default arm of with_word in hps_regs_bank clears the record. Two
# tasks make the proof. bank: sequential equivalence from reset by a miter of
# the banks against the mutant copy, with shadow writes in the UE words only.
# decode: hps_regs gives the banks only such writes, for any input that
# follows the APB4 protocol. Both by induction (smtbmc with bitwuzla, depth
# 2). Run it with dv/mutants/prove.sh m40, or with make mutant-proofs.
[tasks]
bank
decode

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
bank: read_slang --top hps_regs_bank_miter hps_pkg.sv hps_cfg_if.sv hps_regs_bank.sv gate.sv hps_regs_bank_miter.sv
decode: read_slang --top hps_regs_decode_check hps_pkg.sv hps_slot_if.sv hps_host_if.sv hps_cfg_if.sv hps_stop_if.sv hps_csr_if.sv hps_regs_bank.sv hps_regs_stage.sv hps_regs_stop.sv hps_regs.sv hps_regs_decode_check.sv
bank: prep -top hps_regs_bank_miter
decode: prep -top hps_regs_decode_check
decode: setundef -anyseq
memory_map
opt -fast

[files]
../../rtl/pkg/hps_pkg.sv
../../rtl/if/hps_slot_if.sv
../../rtl/if/hps_host_if.sv
../../rtl/if/hps_cfg_if.sv
../../rtl/if/hps_stop_if.sv
../../rtl/if/hps_csr_if.sv
../../rtl/ctl/hps_regs_bank.sv
../../rtl/ctl/hps_regs_stage.sv
../../rtl/ctl/hps_regs_stop.sv
../../rtl/ctl/hps_regs.sv
../../build/mutants/m40/gate.sv
hps_regs_bank_miter.sv
hps_regs_decode_check.sv
