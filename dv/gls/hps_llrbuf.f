rtl/pkg/hps_pkg.sv
rtl/if/hps_slot_if.sv
rtl/if/hps_csr_if.sv
rtl/if/hps_llr_wr_if.sv
rtl/if/hps_llr_rd_if.sv
dv/gls/hps_gls_ram_sp.sv
dv/gls/fakeram7_2048x39.sv
dv/gls/hps_llrbuf.sv
dv/checkers/hps_llrbuf_port_chk.sv
dv/checkers/hps_llrbuf_port_binds.sv
dv/unit/llrbuf/tb_hps_llrbuf.sv
