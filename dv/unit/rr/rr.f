rtl/pkg/hps_pkg.sv
rtl/pkg/hps_rom_pkg.sv
rtl/if/hps_slot_if.sv
rtl/if/hps_dec_cmd_if.sv
rtl/if/hps_missing_if.sv
rtl/if/hps_llr_rd_if.sv
rtl/if/hps_chbuf_if.sv
rtl/rx/hps_rr_gold.sv
rtl/rx/hps_rr.sv
dv/checkers/hps_rr_chk.sv
dv/unit/rr/tb_rr.sv
