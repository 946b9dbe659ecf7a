rtl/pkg/hps_pkg.sv
rtl/pkg/hps_rom_pkg.sv
rtl/if/hps_slot_if.sv
rtl/if/hps_chbuf_if.sv
rtl/if/hps_dec_cmd_if.sv
rtl/if/hps_core_result_if.sv
rtl/common/hps_ram_tp.sv
rtl/rx/hps_scl_pkg.sv
rtl/rx/hps_sort.sv
rtl/rx/hps_scl_chmem.sv
rtl/rx/hps_scl_llr.sv
rtl/rx/hps_scl_pe.sv
rtl/rx/hps_scl_ps.sv
rtl/rx/hps_scl_crc.sv
rtl/rx/hps_scl_nodes.sv
rtl/rx/hps_scl_seq.sv
rtl/rx/hps_scl_result.sv
rtl/rx/hps_scl.sv
dv/checkers/hps_sort_chk.sv
dv/scl/hps_sort_binds.sv
dv/scl/hps_scl_trace_pkg.sv
dv/scl/hps_scl_trace.sv
dv/gls/hps_scl_trace_bind.sv
dv/checkers/hps_scl_port_chk.sv
dv/checkers/hps_scl_port_binds.sv
dv/scl/hps_scl_tb.sv
