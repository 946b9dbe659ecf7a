rtl/pkg/hps_pkg.sv
rtl/pkg/hps_rom_pkg.sv
rtl/gen/hps_chan_rom_pkg.sv
rtl/rx/hps_scl_pkg.sv
rtl/ctl/hps_srch_pkg.sv
rtl/if/hps_slot_if.sv
rtl/if/hps_host_if.sv
rtl/if/hps_cfg_if.sv
rtl/if/hps_stop_if.sv
rtl/if/hps_csr_if.sv
rtl/if/hps_gen_job_if.sv
rtl/if/hps_srch_job_if.sv
rtl/if/hps_cons_if.sv
rtl/if/hps_gen_cons_if.sv
rtl/if/hps_pay_if.sv
rtl/if/hps_cbits_if.sv
rtl/if/hps_cw_if.sv
rtl/if/hps_sym_if.sv
rtl/if/hps_llr_wr_if.sv
rtl/if/hps_llr_rd_if.sv
rtl/if/hps_dec_cmd_if.sv
rtl/if/hps_missing_if.sv
rtl/if/hps_chbuf_if.sv
rtl/if/hps_core_result_if.sv
rtl/if/hps_rpt_if.sv
rtl/common/hps_reset_stage.sv
rtl/hps_top.sv
dv/gls/hps_gls_ram_sp.sv
dv/gls/hps_gls_ram_tp.sv
dv/gls/fakeram7_2048x39.sv
dv/gls/fakeram7_256x256.sv
dv/gls/fakeregfile_64x64.sv
dv/gls/fakeregfile_128x64.sv
dv/gls/hps_regs.sv
dv/gls/hps_slot.sv
dv/gls/hps_dci.sv
dv/gls/hps_cons.sv
dv/gls/hps_enc.sv
dv/gls/hps_rm.sv
dv/gls/hps_chan.sv
dv/gls/hps_llrbuf.sv
dv/gls/hps_rr.sv
dv/gls/hps_scl.sv
dv/gls/hps_srch.sv
dv/checkers/hps_regs_port_chk.sv
dv/checkers/hps_regs_port_binds.sv
dv/checkers/hps_slot_port_chk.sv
dv/checkers/hps_slot_port_binds.sv
dv/checkers/hps_llrbuf_port_chk.sv
dv/checkers/hps_llrbuf_port_binds.sv
dv/checkers/hps_srch_port_chk.sv
dv/checkers/hps_srch_port_binds.sv
dv/gls/hps_top_binds.sv
-f dv/tb/hps_tb.f
