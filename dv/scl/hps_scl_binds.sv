// Checker binds of the decoder core testbench.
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
