dv/checkers/hps_chan_chk.sv
dv/checkers/hps_cons_chk.sv
dv/checkers/hps_bch_chk.sv
dv/checkers/hps_dci_chk.sv
dv/checkers/hps_enc_chk.sv
dv/checkers/hps_llrbuf_port_chk.sv
dv/checkers/hps_llrbuf_inner_chk.sv
dv/checkers/hps_regs_port_chk.sv
dv/checkers/hps_regs_inner_chk.sv
dv/checkers/hps_rm_chk.sv
dv/checkers/hps_rr_chk.sv
dv/checkers/hps_scl_port_chk.sv
dv/checkers/hps_scl_inner_chk.sv
dv/checkers/hps_slot_port_chk.sv
dv/checkers/hps_slot_inner_chk.sv
dv/checkers/hps_sort_chk.sv
dv/checkers/hps_srch_port_chk.sv
dv/checkers/hps_srch_inner_chk.sv
dv/checkers/hps_regs_port_binds.sv
dv/checkers/hps_regs_inner_binds.sv
dv/checkers/hps_slot_port_binds.sv
dv/checkers/hps_slot_inner_binds.sv
dv/checkers/hps_srch_port_binds.sv
dv/checkers/hps_srch_inner_binds.sv
dv/checkers/hps_llrbuf_port_binds.sv
dv/checkers/hps_llrbuf_inner_binds.sv
dv/checkers/hps_scl_port_binds.sv
dv/checkers/hps_scl_inner_binds.sv
dv/checkers/hps_binds.sv
