rtl/pkg/hps_pkg.sv
rtl/pkg/hps_rom_pkg.sv
rtl/if/hps_slot_if.sv
rtl/if/hps_gen_job_if.sv
rtl/if/hps_pay_if.sv
rtl/if/hps_cons_if.sv
rtl/if/hps_gen_cons_if.sv
rtl/if/hps_cbits_if.sv
rtl/if/hps_bch_if.sv
rtl/gen/hps_bch.sv
rtl/gen/hps_dci.sv
rtl/gen/hps_cons.sv
dv/checkers/hps_bch_chk.sv
dv/checkers/hps_dci_chk.sv
dv/checkers/hps_cons_chk.sv
dv/unit/cons/cons_client.sv
dv/unit/dci/tb_dci.sv
