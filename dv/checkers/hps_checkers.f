dv/checkers/hps_chan_chk.sv
dv/checkers/hps_cons_chk.sv
dv/checkers/hps_dci_chk.sv
dv/checkers/hps_enc_chk.sv
dv/checkers/hps_llrbuf_chk.sv
dv/checkers/hps_regs_chk.sv
dv/checkers/hps_rm_chk.sv
dv/checkers/hps_rr_chk.sv
dv/checkers/hps_scl_chk.sv
dv/checkers/hps_slot_chk.sv
dv/checkers/hps_sort_chk.sv
dv/checkers/hps_srch_chk.sv
dv/checkers/hps_regs_binds.sv
dv/checkers/hps_slot_binds.sv
dv/checkers/hps_srch_binds.sv
dv/checkers/hps_binds.sv
