-f rtl/hps.f
-f dv/checkers/hps_checkers.f
-f dv/tb/hps_tb.f
