rtl/pkg/hps_pkg.sv
rtl/pkg/hps_rom_pkg.sv
rtl/if/hps_slot_if.sv
rtl/if/hps_srch_job_if.sv
rtl/if/hps_cons_if.sv
rtl/if/hps_dec_cmd_if.sv
rtl/if/hps_missing_if.sv
rtl/if/hps_core_result_if.sv
rtl/if/hps_rpt_if.sv
rtl/if/hps_stop_if.sv
rtl/if/hps_bch_if.sv
rtl/common/hps_ram_sp.sv
rtl/common/hps_ram_tp.sv
rtl/gen/hps_bch.sv
rtl/ctl/hps_srch_pkg.sv
rtl/ctl/hps_srch_jobs.sv
rtl/ctl/hps_srch_enum.sv
rtl/ctl/hps_srch_table.sv
rtl/ctl/hps_srch_disp.sv
rtl/ctl/hps_srch_walk.sv
rtl/ctl/hps_srch_hits.sv
rtl/ctl/hps_srch_rpt.sv
rtl/ctl/hps_srch_store.sv
rtl/ctl/hps_srch.sv
dv/checkers/hps_srch_port_chk.sv
dv/checkers/hps_srch_inner_chk.sv
dv/formal/hps_srch_formal_model.sv
dv/formal/hps_srch_formal_lists.sv
dv/checkers/hps_srch_formal_chk.sv
dv/checkers/hps_srch_port_binds.sv
dv/checkers/hps_srch_inner_binds.sv
dv/unit/srch/srch_stub_cons.sv
dv/unit/srch/srch_stub_dec.sv
dv/unit/srch/tb_srch.sv
