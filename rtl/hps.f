rtl/pkg/hps_pkg.sv
rtl/pkg/hps_rom_pkg.sv
rtl/gen/hps_chan_rom_pkg.sv
rtl/rx/hps_scl_pkg.sv
rtl/ctl/hps_srch_pkg.sv
rtl/if/hps_slot_if.sv
rtl/if/hps_host_if.sv
rtl/if/hps_cfg_if.sv
rtl/if/hps_stop_if.sv
rtl/if/hps_csr_if.sv
rtl/if/hps_gen_job_if.sv
rtl/if/hps_srch_job_if.sv
rtl/if/hps_cons_if.sv
rtl/if/hps_gen_cons_if.sv
rtl/if/hps_pay_if.sv
rtl/if/hps_cbits_if.sv
rtl/if/hps_bch_if.sv
rtl/if/hps_cw_if.sv
rtl/if/hps_sym_if.sv
rtl/if/hps_llr_wr_if.sv
rtl/if/hps_llr_rd_if.sv
rtl/if/hps_dec_cmd_if.sv
rtl/if/hps_missing_if.sv
rtl/if/hps_chbuf_if.sv
rtl/if/hps_core_result_if.sv
rtl/if/hps_rpt_if.sv
rtl/common/hps_reset_stage.sv
rtl/common/hps_ram_sp.sv
rtl/common/hps_ram_tp.sv
rtl/ctl/hps_regs_bank.sv
rtl/ctl/hps_regs_stage.sv
rtl/ctl/hps_regs_stop.sv
rtl/ctl/hps_regs.sv
rtl/ctl/hps_slot_queue.sv
rtl/ctl/hps_slot_merge.sv
rtl/ctl/hps_slot.sv
rtl/gen/hps_bch.sv
rtl/gen/hps_dci.sv
rtl/gen/hps_cons.sv
rtl/gen/hps_enc.sv
rtl/gen/hps_rm.sv
rtl/gen/hps_chan_xoshiro.sv
rtl/gen/hps_chan_amp.sv
rtl/gen/hps_chan_noise.sv
rtl/gen/hps_chan.sv
rtl/rx/hps_llrbuf_valid.sv
rtl/rx/hps_llrbuf.sv
rtl/rx/hps_rr_gold.sv
rtl/rx/hps_rr.sv
rtl/rx/hps_sort.sv
rtl/rx/hps_scl_chmem.sv
rtl/rx/hps_scl_nodes.sv
rtl/rx/hps_scl_seq.sv
rtl/rx/hps_scl_ctrl.sv
rtl/rx/hps_scl_pe.sv
rtl/rx/hps_scl_llr.sv
rtl/rx/hps_scl_ps.sv
rtl/rx/hps_scl_crc.sv
rtl/rx/hps_scl_order.sv
rtl/rx/hps_scl_path.sv
rtl/rx/hps_scl_result.sv
rtl/rx/hps_scl.sv
rtl/ctl/hps_srch_jobs.sv
rtl/ctl/hps_srch_enum.sv
rtl/ctl/hps_srch_table.sv
rtl/ctl/hps_srch_disp.sv
rtl/ctl/hps_srch_walk.sv
rtl/ctl/hps_srch_hits.sv
rtl/ctl/hps_srch_rpt.sv
rtl/ctl/hps_srch_store.sv
rtl/ctl/hps_srch.sv
rtl/hps_top.sv
