// Checker bind of the search controller, shared by unit and top-level tests.

bind hps_srch hps_srch_chk #(
    .Jobs   (Jobs),
    .Entries(Entries)
) u_srch_chk (
    .*,
    .ent_key(u_table.key)
);
