rtl/pkg/hps_pkg.sv
rtl/if/hps_bch_if.sv
rtl/gen/hps_bch.sv
dv/checkers/hps_bch_chk.sv
dv/unit/bch/tb_bch.sv
