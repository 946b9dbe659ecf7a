bind hps_regs hps_regs_inner_chk u_inner_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .checking    (u_port_chk.checking),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .pready      (pready),
    .pslverr     (pslverr),
    .irq         (irq),
    .begin_valid (host.begin_valid),
    .srch_push   (host.srch_push_valid),
    .srch_desc   (host.srch_push_desc),
    .irq_status  (irq_status),
    .irq_enable  (irq_enable),
    .epoch       (epoch),
    .commit_apply(commit_apply),
    .commit_armed(commit_armed)
);
