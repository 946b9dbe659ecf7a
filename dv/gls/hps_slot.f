rtl/pkg/hps_pkg.sv
rtl/if/hps_slot_if.sv
rtl/if/hps_host_if.sv
rtl/if/hps_cfg_if.sv
rtl/if/hps_stop_if.sv
rtl/if/hps_csr_if.sv
rtl/if/hps_gen_job_if.sv
rtl/if/hps_srch_job_if.sv
rtl/if/hps_rpt_if.sv
rtl/if/hps_pay_if.sv
rtl/ctl/hps_regs_bank.sv
rtl/ctl/hps_regs_stage.sv
rtl/ctl/hps_regs_stop.sv
rtl/ctl/hps_regs.sv
dv/checkers/hps_regs_port_chk.sv
dv/checkers/hps_regs_inner_chk.sv
dv/checkers/hps_regs_port_binds.sv
dv/checkers/hps_regs_inner_binds.sv
dv/gls/hps_gls_ram_tp.sv
dv/gls/fakeregfile_64x64.sv
dv/gls/fakeregfile_128x64.sv
dv/gls/hps_slot.sv
dv/checkers/hps_slot_port_chk.sv
dv/checkers/hps_slot_port_binds.sv
dv/unit/regs/regs_tb_pkg.sv
dv/unit/slot/slot_tb_pkg.sv
dv/unit/slot/tb_slot.sv
