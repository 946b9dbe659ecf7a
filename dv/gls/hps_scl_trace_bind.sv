// Metric trace bind of the decoder core testbench, on the ports of the hps_scl_path netlist.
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
