# m131: the lowest free payload entry defaults to 7 instead of 0 when every
# entry is held. free_entry is used only by a UCI push, and in hps_top the
# register file raises a UCI push only when pay_free is high, so the default
# is never used. hps_slot_entry_check.sv proves that no UCI push meets eight
# held entries, by induction (smtbmc with bitwuzla, depth 2). Run it with
# dv/mutants/prove.sh m131 after make mutants ID=m131. The task cover reaches
# a UCI push, so the check is not vacuous.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
read_slang --top hps_slot_entry_check hps_pkg.sv hps_slot_if.sv hps_host_if.sv hps_cfg_if.sv hps_stop_if.sv hps_csr_if.sv hps_gen_job_if.sv hps_srch_job_if.sv hps_rpt_if.sv hps_pay_if.sv hps_regs_bank.sv hps_regs_stage.sv hps_regs_stop.sv hps_regs.sv hps_ram_tp.sv hps_slot_queue.sv hps_slot_merge.sv hps_slot.sv hps_slot_entry_check.sv
prep -top hps_slot_entry_check
prove: chformal -cover -remove
setundef -anyseq
memory_map
opt -fast

[files]
../../rtl/pkg/hps_pkg.sv
../../rtl/if/hps_slot_if.sv
../../rtl/if/hps_host_if.sv
../../rtl/if/hps_cfg_if.sv
../../rtl/if/hps_stop_if.sv
../../rtl/if/hps_csr_if.sv
../../rtl/if/hps_gen_job_if.sv
../../rtl/if/hps_srch_job_if.sv
../../rtl/if/hps_rpt_if.sv
../../rtl/if/hps_pay_if.sv
../../rtl/ctl/hps_regs_bank.sv
../../rtl/ctl/hps_regs_stage.sv
../../rtl/ctl/hps_regs_stop.sv
../../rtl/ctl/hps_regs.sv
../../rtl/common/hps_ram_tp.sv
../../rtl/ctl/hps_slot_queue.sv
../../rtl/ctl/hps_slot_merge.sv
../../rtl/ctl/hps_slot.sv
hps_slot_entry_check.sv
