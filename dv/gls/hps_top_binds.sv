// Load monitor bind of the top-level testbench, without the unit checker binds of the RTL.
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
