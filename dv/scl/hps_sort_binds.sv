// Checker bind of the sorter testbench.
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
