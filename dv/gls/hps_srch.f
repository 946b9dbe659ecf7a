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
rtl/ctl/hps_srch_pkg.sv
dv/gls/hps_gls_ram_sp.sv
dv/gls/hps_gls_ram_tp.sv
dv/gls/fakeram7_2048x39.sv
dv/gls/fakeram7_256x256.sv
dv/gls/fakeregfile_128x64.sv
dv/gls/hps_srch.sv
dv/checkers/hps_srch_port_chk.sv
dv/checkers/hps_srch_port_binds.sv
dv/unit/srch/srch_stub_cons.sv
dv/unit/srch/srch_stub_dec.sv
dv/unit/srch/tb_srch.sv
