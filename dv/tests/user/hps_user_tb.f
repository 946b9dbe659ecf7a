-f rtl/hps.f
dv/tests/user/hps_user_tb.sv
