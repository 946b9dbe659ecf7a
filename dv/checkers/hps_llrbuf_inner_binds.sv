bind hps_llrbuf hps_llrbuf_inner_chk u_inner_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .checking   (u_port_chk.checking),
    .tvalid     (s_axis_llr_tvalid),
    .tready     (s_axis_llr_tready),
    .beat_future(beat_future),
    .beat_write (beat_write),
    .beat_drop  (beat_drop),
    .llr_drop   (csr.llr_drop),
    .packet_word(packet_word),
    .loop_valid (loop_wr.valid),
    .write_valid(write_valid_q),
    .write_bank (write_bank_q),
    .read_en    (read_en),
    .read_bank  (read_bank)
);
