# m27: hps_regs ties abort_wait to zero. In hps_top the register file and the
# sequencer share the host interface, the strobe and the reset, and there
# abort_wait is zero in every cycle from reset, so the tie changes nothing.
# hps_regs_abort_check.sv proves it by induction (smtbmc with bitwuzla,
# depth 2). Run it with dv/mutants/prove.sh m27 after make mutants ID=m27.
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top hps_regs_abort_check hps_pkg.sv hps_slot_if.sv hps_host_if.sv hps_cfg_if.sv hps_stop_if.sv hps_csr_if.sv hps_gen_job_if.sv hps_srch_job_if.sv hps_rpt_if.sv hps_pay_if.sv hps_regs_bank.sv hps_regs_stage.sv hps_regs_stop.sv hps_regs.sv hps_ram_tp.sv hps_slot_queue.sv hps_slot_merge.sv hps_slot.sv hps_regs_abort_check.sv
prep -top hps_regs_abort_check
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
hps_regs_abort_check.sv
