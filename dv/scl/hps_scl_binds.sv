// Checker binds of the decoder core testbench.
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

bind hps_scl_path hps_scl_trace u_trace (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start),
    .cand_valid(cand_valid),
    .cand_live (cand_live),
    .sel_valid (sel_valid),
    .sel_live  (sel_live),
    .sel_index (sel_index),
    .metric    (metric),
    .base      (base)
);
