rtl/pkg/hps_pkg.sv
rtl/gen/hps_chan_rom_pkg.sv
rtl/if/hps_slot_if.sv
rtl/if/hps_csr_if.sv
rtl/if/hps_sym_if.sv
rtl/if/hps_llr_wr_if.sv
rtl/if/hps_rpt_if.sv
rtl/gen/hps_chan_xoshiro.sv
rtl/gen/hps_chan_noise.sv
rtl/gen/hps_chan_amp.sv
rtl/gen/hps_chan.sv
dv/checkers/hps_chan_chk.sv
dv/unit/chan/chan_bind.sv
dv/unit/chan/tb_hps_chan.sv
