hps_pkg.sv
hps_slot_if.sv
hps_srch_job_if.sv
hps_cons_if.sv
hps_dec_cmd_if.sv
hps_missing_if.sv
hps_core_result_if.sv
hps_rpt_if.sv
hps_stop_if.sv
hps_bch_if.sv
hps_ram_sp.sv
hps_ram_tp.sv
hps_bch.sv
hps_srch_pkg.sv
hps_srch_jobs.sv
hps_srch_enum.sv
hps_srch_table.sv
hps_srch_disp.sv
hps_srch_walk.sv
hps_srch_hits.sv
hps_srch_rpt.sv
hps_srch_store.sv
hps_srch.sv
hps_srch_formal_model.sv
hps_srch_formal_lists.sv
hps_srch_formal.sv
