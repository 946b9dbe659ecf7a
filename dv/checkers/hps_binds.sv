// Checker binds of the top-level testbench, besides those shared with unit tests.

bind hps_dci hps_dci_chk u_dci_chk (.*);

bind hps_bch hps_bch_chk u_bch_chk (.*);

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
    .loop_addr  (loop_wr.addr),
    .loop_first (word_first[retire_tag]),
    .loop_last  (word_last[retire_tag]),
    .clear_valid(loop_wr.clear_valid),
    .clear_first(loop_wr.clear_first),
    .clear_last (loop_wr.clear_last),
    .job_count  (job_count),
    .out_count  (out_count),
    .alloc      (alloc),
    .alloc_tag  (alloc_ptr),
    .amp_done   (amp_done),
    .amp_tag    (amp_tag),
    .amp_use    (pipe_valid[FactorStage]),
    .amp_use_tag(pipe_tag[FactorStage]),
    .advance    (advance)
);

bind hps_rr hps_rr_chk u_rr_chk (.*);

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
