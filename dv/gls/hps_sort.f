rtl/pkg/hps_pkg.sv
rtl/rx/hps_scl_pkg.sv
dv/checkers/hps_sort_chk.sv
dv/scl/hps_sort_binds.sv
dv/scl/hps_sort_tb.sv
