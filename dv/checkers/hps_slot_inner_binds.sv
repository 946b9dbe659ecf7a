bind hps_slot hps_slot_inner_chk u_inner_chk (
    .clk        (clk),
    .checking   (u_port_chk.checking),
    .slot_loaded(slot_bus.slot_loaded),
    .slot       (slot_bus.slot),
    .kill       (slot_bus.kill),
    .gen_valid  (gen_job.valid),
    .gen_job    (gen_job.job),
    .srch_valid (srch_job.valid),
    .srch_job   (srch_job.job),
    .epoch_cur  (epoch_cur),
    .epoch_prev (epoch_prev),
    .strobe_busy(strobe_busy),
    .gen_issue  (u_gen_queue.issue),
    .srch_issue (u_srch_queue.issue)
);
