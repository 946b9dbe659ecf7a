[tasks]
timeline prove depth2
gen prove depth2
srch prove depth2
merge prove depth2
gen4 prove depth4
cover depth2

[options]
vcd_sim on
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
depth2: read_slang --top hps_slot_formal -G Depth=2 -f hps_slot_formal.f
depth4: read_slang --top hps_slot_formal -G Depth=4 -f hps_slot_formal.f
prep -top hps_slot_formal
flatten

# Each task keeps its own group of assertions, with the timeline facts that
# the queue groups need.
timeline: chformal -assert -remove hps_slot_formal/*_* hps_slot_formal/p_load_taken hps_slot_formal/p_begin_* %u hps_slot_formal/p_push_ready %u hps_slot_formal/p_abort_ready %u hps_slot_formal/l_pay_idle %u hps_slot_formal/p_slot_* %u hps_slot_formal/p_fill_bank %u hps_slot_formal/p_kill_* %u hps_slot_formal/p_late_event %u hps_slot_formal/l_slot %u hps_slot_formal/l_prev_slot %u hps_slot_formal/l_epoch_* %u hps_slot_formal/l_phase_* %u hps_slot_formal/l_begin_phase %u %d
gen: chformal -assert -remove hps_slot_formal/*_* hps_slot_formal/u_gen_check.* hps_slot_formal/p_load_taken %u hps_slot_formal/p_begin_* %u hps_slot_formal/p_push_ready %u hps_slot_formal/p_abort_ready %u hps_slot_formal/l_pay_idle %u hps_slot_formal/p_slot_* %u hps_slot_formal/p_fill_bank %u hps_slot_formal/p_kill_* %u hps_slot_formal/l_slot %u hps_slot_formal/l_prev_slot %u hps_slot_formal/l_epoch_* %u hps_slot_formal/l_phase_* %u hps_slot_formal/l_begin_phase %u %d
gen4: chformal -assert -remove hps_slot_formal/*_* hps_slot_formal/u_gen_check.* hps_slot_formal/p_load_taken %u hps_slot_formal/p_begin_* %u hps_slot_formal/p_push_ready %u hps_slot_formal/p_abort_ready %u hps_slot_formal/l_pay_idle %u hps_slot_formal/p_slot_* %u hps_slot_formal/p_fill_bank %u hps_slot_formal/p_kill_* %u hps_slot_formal/l_slot %u hps_slot_formal/l_prev_slot %u hps_slot_formal/l_epoch_* %u hps_slot_formal/l_phase_* %u hps_slot_formal/l_begin_phase %u %d
srch: chformal -assert -remove hps_slot_formal/*_* hps_slot_formal/u_srch_check.* hps_slot_formal/p_load_taken %u hps_slot_formal/p_begin_* %u hps_slot_formal/p_push_ready %u hps_slot_formal/p_abort_ready %u hps_slot_formal/l_pay_idle %u hps_slot_formal/p_slot_* %u hps_slot_formal/p_fill_bank %u hps_slot_formal/p_kill_* %u hps_slot_formal/l_slot %u hps_slot_formal/l_prev_slot %u hps_slot_formal/l_epoch_* %u hps_slot_formal/l_phase_* %u hps_slot_formal/l_begin_phase %u %d
merge: chformal -assert -remove hps_slot_formal/*_* hps_slot_formal/p_rpt_* hps_slot_formal/p_merge_* %u hps_slot_formal/p_overrun_event %u hps_slot_formal/l_fill %u hps_slot_formal/l_gen_fill %u hps_slot_formal/l_tail %u hps_slot_formal/l_first %u hps_slot_formal/l_second %u hps_slot_formal/l_out_open %u hps_slot_formal/l_chain_* %u hps_slot_formal/l_locked %u hps_slot_formal/l_owner %u hps_slot_formal/l_last_served %u hps_slot_formal/g_record* %u %d
cover: chformal -assert -remove
prove: chformal -cover -remove

memory_map
opt -full

[files]
hps_slot_formal.f
../../rtl/pkg/hps_pkg.sv
../../rtl/if/hps_host_if.sv
../../rtl/if/hps_cfg_if.sv
../../rtl/if/hps_slot_if.sv
../../rtl/if/hps_gen_job_if.sv
../../rtl/if/hps_srch_job_if.sv
../../rtl/if/hps_rpt_if.sv
../../rtl/if/hps_pay_if.sv
../../rtl/common/hps_ram_tp.sv
../../rtl/ctl/hps_slot_queue.sv
../../rtl/ctl/hps_slot_merge.sv
../../rtl/ctl/hps_slot.sv
hps_slot_formal_timeline.sv
hps_slot_formal_queue.sv
hps_slot_formal_reports.sv
hps_slot_formal_check.sv
hps_slot_formal.sv
