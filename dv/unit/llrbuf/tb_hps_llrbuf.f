rtl/pkg/hps_pkg.sv
rtl/if/hps_slot_if.sv
rtl/if/hps_csr_if.sv
rtl/if/hps_llr_wr_if.sv
rtl/if/hps_llr_rd_if.sv
rtl/common/hps_ram_sp.sv
rtl/rx/hps_llrbuf_valid.sv
rtl/rx/hps_llrbuf.sv
dv/checkers/hps_llrbuf_port_chk.sv
dv/checkers/hps_llrbuf_inner_chk.sv
dv/checkers/hps_llrbuf_port_binds.sv
dv/checkers/hps_llrbuf_inner_binds.sv
dv/unit/llrbuf/tb_hps_llrbuf.sv
