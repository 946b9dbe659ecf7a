[tasks]
reports prove deep plain
status prove deep plain
framing prove deep plain
entries prove deep plain
uci prove deep ucijobs
reuse prove lists plain
uci_reuse prove lists ucijobs
bch prove deep bchjobs
bch_reuse prove lists bchjobs
cover covers plain
uci_cover covers ucijobs
bch_cover covers bchjobs

[options]
vcd_sim on
prove: mode prove
deep: depth 12
lists: depth 1
covers: mode cover
cover: depth 24
uci_cover: depth 32
bch_cover: depth 40

[engines]
deep: smtbmc yices
lists: smtbmc bitwuzla
covers: smtbmc yices

[script]
# Four decode entries give both blocks of a two-block UCI job room. The UCI
# tasks take PBCH jobs too. The PBCH tasks keep 2 entries, so a job of three
# hypotheses meets a full table
ucijobs: read_slang --top hps_srch_formal -G Uci=1 -G Bch=1 -G Entries=4 -f hps_srch_formal.f
bchjobs: read_slang --top hps_srch_formal -G Bch=1 -f hps_srch_formal.f
plain: read_slang --top hps_srch_formal -f hps_srch_formal.f
prep -top hps_srch_formal
flatten

# The deep tasks prove every lemma except the list lemmas. Each of the first
# four keeps one group of properties with them
deep: chformal -assert -remove hps_srch_formal/l_reuse_*
reports: chformal -assert -remove hps_srch_formal/p_* hps_srch_formal/g_* %u hps_srch_formal/p_rpt_pending hps_srch_formal/p_rpt_fields %u hps_srch_formal/p_rpt_jobs %u %d
status: chformal -assert -remove hps_srch_formal/p_* hps_srch_formal/g_* %u hps_srch_formal/p_rpt_status hps_srch_formal/p_rpt_token %u %d
framing: chformal -assert -remove hps_srch_formal/p_* hps_srch_formal/g_* %u hps_srch_formal/p_rpt_length hps_srch_formal/p_rpt_header_last %u hps_srch_formal/p_rpt_held %u hps_srch_formal/p_rpt_reset %u %d
entries: chformal -assert -remove hps_srch_formal/p_* hps_srch_formal/g_* %u hps_srch_formal/g_entry* %d
# The UCI and PBCH tasks prove every group but the reuse group, with the same
# lemmas
uci: chformal -assert -remove hps_srch_formal/p_reuse_* hps_srch_formal/g_reuse_*
bch: chformal -assert -remove hps_srch_formal/p_reuse_* hps_srch_formal/g_reuse_*

# The two reuse tasks prove their group and the list lemmas, and assume the
# other lemmas, which the deep tasks of the same kind of jobs prove
lists: chformal -assert -remove hps_srch_formal/p_* hps_srch_formal/g_* %u hps_srch_formal/p_reuse_* hps_srch_formal/g_reuse_* %u %d
lists: chformal -assert -assert2assume hps_srch_formal/l_* hps_srch_formal/l_reuse_* %d

~covers: chformal -cover -remove
covers: chformal -assert -remove
cover: chformal -cover -remove hps_srch_formal/c_uci_* hps_srch_formal/c_bch_*
uci_cover: chformal -cover -remove hps_srch_formal/c_* hps_srch_formal/c_uci_* %d
bch_cover: chformal -cover -remove hps_srch_formal/c_* hps_srch_formal/c_bch_* %d

memory_map
opt -full

[files]
hps_srch_formal.f
../../rtl/pkg/hps_pkg.sv
../../rtl/if/hps_slot_if.sv
../../rtl/if/hps_srch_job_if.sv
../../rtl/if/hps_cons_if.sv
../../rtl/if/hps_dec_cmd_if.sv
../../rtl/if/hps_missing_if.sv
../../rtl/if/hps_core_result_if.sv
../../rtl/if/hps_rpt_if.sv
../../rtl/if/hps_stop_if.sv
../../rtl/if/hps_bch_if.sv
../../rtl/common/hps_ram_sp.sv
../../rtl/common/hps_ram_tp.sv
../../rtl/gen/hps_bch.sv
../../rtl/ctl/hps_srch_pkg.sv
../../rtl/ctl/hps_srch_jobs.sv
../../rtl/ctl/hps_srch_enum.sv
../../rtl/ctl/hps_srch_table.sv
../../rtl/ctl/hps_srch_disp.sv
../../rtl/ctl/hps_srch_walk.sv
../../rtl/ctl/hps_srch_hits.sv
../../rtl/ctl/hps_srch_rpt.sv
../../rtl/ctl/hps_srch_store.sv
../../rtl/ctl/hps_srch.sv
hps_srch_formal_model.sv
hps_srch_formal_lists.sv
hps_srch_formal.sv
