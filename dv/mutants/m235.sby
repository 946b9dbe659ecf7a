# m235: the commit bypass of hps_srch_table is never taken. Two tasks make the
# proof, both by induction with smtbmc and bitwuzla.
# enum: hps_srch_enum never issues two lookups in consecutive cycles whose
# second is a PDCCH lookup with the key of the first, with every input free
# (depth 4).
# table: sequential equivalence from reset by a miter of the decode table
# against the mutant copy at 2 jobs and 4 entries, assuming that rule in the
# form the table sees (depth 2).
# Run it with dv/mutants/prove.sh m235, or with make mutant-proofs.
[tasks]
enum
table

[options]
mode prove
enum: depth 4
table: depth 2

[engines]
smtbmc bitwuzla

[script]
enum: read_slang --top hps_srch_enum_look_check hps_pkg.sv hps_srch_job_if.sv hps_srch_pkg.sv hps_srch_enum.sv hps_srch_enum_look_check.sv
table: read_slang --top hps_srch_table_miter hps_pkg.sv hps_srch_pkg.sv hps_ram_sp.sv hps_srch_table.sv gate.sv hps_srch_table_miter.sv
enum: prep -top hps_srch_enum_look_check
table: prep -top hps_srch_table_miter
memory_map
opt -fast

[files]
../../rtl/pkg/hps_pkg.sv
../../rtl/if/hps_srch_job_if.sv
../../rtl/ctl/hps_srch_pkg.sv
../../rtl/ctl/hps_srch_enum.sv
../../rtl/common/hps_ram_sp.sv
../../rtl/ctl/hps_srch_table.sv
../../build/mutants/m235/gate.sv
hps_srch_table_miter.sv
hps_srch_enum_look_check.sv
