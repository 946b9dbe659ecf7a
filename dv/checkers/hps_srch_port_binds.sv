bind hps_srch hps_srch_port_chk #(
    .Jobs(Jobs)
) u_port_chk (
    .*,
    .kill(slot_bus.kill)
);
