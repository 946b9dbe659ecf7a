// Checker binds of the top-level testbench, besides those shared with unit tests.

bind hps_dci hps_dci_chk u_dci_chk (.*);

bind hps_cons hps_cons_chk u_cons_chk (.*);

bind hps_enc hps_enc_chk u_enc_chk (.*);

bind hps_rm hps_rm_chk u_rm_chk (.*);

bind hps_chan hps_chan_chk u_chan_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .sym_valid  (sym.valid),
    .sym_ready  (sym.ready),
    .sym_beat   (sym.beat),
    .sym_tvalid (m_axis_sym_tvalid),
    .sym_tready (m_axis_sym_tready),
    .sym_tdata  (m_axis_sym_tdata),
    .sym_tuser  (m_axis_sym_tuser),
    .sym_tlast  (m_axis_sym_tlast),
    .rpt_valid  (rpt.valid),
    .rpt_ready  (rpt.ready),
    .rpt_data   (rpt.data),
    .rpt_last   (rpt.last),
    .loop_valid (loop_wr.valid),
    .loop_ready (loop_wr.ready),
    .clear_valid(loop_wr.clear_valid),
    .clear_first(loop_wr.clear_first),
    .clear_last (loop_wr.clear_last),
    .job_count  (job_count),
    .out_count  (out_count),
    .alloc      (alloc),
    .alloc_tag  (alloc_ptr),
    .amp_done   (amp_done),
    .amp_tag    (amp_tag),
    .gauss_valid(pipe_valid[14]),
    .gauss_tag  (pipe_tag[14]),
    .advance    (advance)
);

bind hps_llrbuf hps_llrbuf_chk u_llrbuf_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .tvalid     (s_axis_llr_tvalid),
    .tready     (s_axis_llr_tready),
    .tdata      (s_axis_llr_tdata),
    .tuser      (s_axis_llr_tuser),
    .tlast      (s_axis_llr_tlast),
    .beat_future(beat_future),
    .beat_write (beat_write),
    .beat_drop  (beat_drop),
    .llr_drop   (csr.llr_drop),
    .packet_word(packet_word),
    .loop_valid (loop_wr.valid),
    .loop_ready (loop_wr.ready),
    .clear_valid(loop_wr.clear_valid),
    .clear_first(loop_wr.clear_first),
    .clear_last (loop_wr.clear_last),
    .write_valid(write_valid_q),
    .write_bank (write_bank_q),
    .read_en    (read_en),
    .read_bank  (read_bank),
    .data_valid ({rd3.data_valid, rd2.data_valid, rd1.data_valid, rd0.data_valid})
);

bind hps_rr hps_rr_chk u_rr_chk (.*);

bind hps_scl hps_scl_chk u_hps_scl_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .kill         (slot_bus.kill),
    .cmd_valid    (cmd.valid),
    .cmd_ready    (cmd.ready),
    .cmd_word     (cmd.cmd),
    .spare_free   (chbuf.spare_free),
    .wr_en        (chbuf.wr_en),
    .result_valid (result.valid),
    .result_ready (result.ready),
    .result_word  (result.result),
    .start        (start),
    .flush        (flush),
    .latch        (latch),
    .complete     (u_ctrl.complete),
    .busy         (u_ctrl.busy),
    .pending_valid(u_ctrl.pending_valid),
    .pending_half (u_ctrl.pending_half),
    .active_valid (u_ctrl.active_valid),
    .active_held  (u_ctrl.active_held),
    .active_half  (active_half),
    .seq_done     (seq_done),
    .n_log2       (u_seq.n_log2),
    .step_read    (step_read),
    .step_compute (step_compute),
    .step_penalty (step_penalty),
    .combine      (combine),
    .sel_valid    (sel_valid),
    .sel_live     (sel_live),
    .sel_index    (sel_index),
    .sel_metric   (sel_metric),
    .failed       (failed),
    .metric       (metric),
    .base         (base),
    .normalize    (u_path.normalize)
);

bind hps_sort hps_sort_chk u_hps_sort_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (flush),
    .in_valid  (in_valid),
    .in_live   (in_live),
    .in_metric (in_metric),
    .out_valid (out_valid),
    .out_live  (out_live),
    .out_index (out_index),
    .out_metric(out_metric)
);

bind hps_top hps_tb_core_mon u_core_mon (
    .clk          (clk),
    .rst_n        (rst_n),
    .kill         (slot_bus.kill),
    .cmd0_valid   (core_cmd0.valid),
    .cmd0_ready   (core_cmd0.ready),
    .cmd0         (core_cmd0.cmd),
    .result0_valid(result0.valid),
    .result0_ready(result0.ready),
    .result0      (result0.result),
    .cmd1_valid   (core_cmd1.valid),
    .cmd1_ready   (core_cmd1.ready),
    .cmd1         (core_cmd1.cmd),
    .result1_valid(result1.valid),
    .result1_ready(result1.ready),
    .result1      (result1.result)
);
