bind hps_srch hps_srch_inner_chk #(
    .Entries(Entries)
) u_inner_chk (
    .*,
    .checking     (u_port_chk.checking),
    .ent_key      (u_table.key),
    .disp_state   (u_disp.state),
    .missing_valid(missing_in.valid),
    .missing_entry(missing_in.entry)
);
