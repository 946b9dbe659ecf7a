rtl/pkg/hps_pkg.sv
rtl/if/hps_slot_if.sv
rtl/if/hps_host_if.sv
rtl/if/hps_cfg_if.sv
rtl/if/hps_stop_if.sv
rtl/if/hps_csr_if.sv
dv/gls/hps_regs.sv
dv/checkers/hps_regs_port_chk.sv
dv/checkers/hps_regs_port_binds.sv
dv/unit/regs/regs_tb_pkg.sv
dv/unit/regs/tb_regs.sv
