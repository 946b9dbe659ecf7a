hps_pkg.sv
hps_host_if.sv
hps_cfg_if.sv
hps_slot_if.sv
hps_gen_job_if.sv
hps_srch_job_if.sv
hps_rpt_if.sv
hps_pay_if.sv
hps_ram_tp.sv
hps_slot_queue.sv
hps_slot_merge.sv
hps_slot.sv
hps_slot_formal_timeline.sv
hps_slot_formal_queue.sv
hps_slot_formal_reports.sv
hps_slot_formal_check.sv
hps_slot_formal.sv
