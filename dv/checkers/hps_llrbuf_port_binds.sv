bind hps_llrbuf hps_llrbuf_port_chk u_port_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .tvalid     (s_axis_llr_tvalid),
    .tready     (s_axis_llr_tready),
    .tdata      (s_axis_llr_tdata),
    .tuser      (s_axis_llr_tuser),
    .tlast      (s_axis_llr_tlast),
    .loop_ready (loop_wr.ready),
    .clear_valid(loop_wr.clear_valid),
    .clear_first(loop_wr.clear_first),
    .clear_last (loop_wr.clear_last),
    .read_en    ({rd3.en, rd2.en, rd1.en, rd0.en}),
    .data_valid ({rd3.data_valid, rd2.data_valid, rd1.data_valid, rd0.data_valid}),
    .word_valid ({rd3.word_valid, rd2.word_valid, rd1.word_valid, rd0.word_valid}),
    .data       ({rd3.data, rd2.data, rd1.data, rd0.data})
);
