dv/tb/hps_tb_pkg.sv
dv/tb/hps_tb_axis_chk.sv
dv/tb/hps_tb_apb_chk.sv
dv/tb/hps_tb_inv_chk.sv
dv/tb/hps_tb_reset_chk.sv
dv/tb/hps_tb_binds.sv
dv/tb/hps_tb_mon_gen.sv
dv/tb/hps_tb_mon_rx.sv
dv/tb/hps_tb_core_mon.sv
dv/tb/hps_tb.sv
