# m72: write_valid of hps_scl_crc is set, not cleared, by a reset, flush or
# start, so the mutant writes its order table once from stale lane registers.
# Three tasks make the proof, each by induction with smtbmc and bitwuzla.
# crc: sequential equivalence from reset by a miter of the CRC unit against
# the mutant copy (depth 1), assuming the results of the other two tasks. A
# UCI decode must load only windows with no flag set, so it reads no table.
# walk: once the table of a PDCCH decode is ready, the walk has written every
# store bit that a decode of A uses, for every A of 12 to 140 (depth 2).
# seq: hps_scl_seq and hps_scl_crc, connected as in hps_scl, load the window
# of a node with information bits only while the table is ready (depth 3).
# Run it with dv/mutants/prove.sh m72, or with make mutant-proofs.
[tasks]
crc
walk
seq

[options]
mode prove
crc: depth 1
walk: depth 2
seq: depth 3

[engines]
smtbmc bitwuzla

[script]
crc: read_slang --no-implicit-memories --top hps_scl_crc_miter hps_pkg.sv hps_rom_pkg.sv hps_scl_pkg.sv hps_scl_crc.sv gate.sv hps_scl_crc_written.sv hps_scl_crc_miter.sv
walk: read_slang --no-implicit-memories --top hps_scl_crc_walk_check hps_pkg.sv hps_rom_pkg.sv hps_scl_pkg.sv hps_scl_crc.sv hps_scl_crc_written.sv hps_scl_crc_walk_check.sv
seq: read_slang --top hps_scl_seq_table_check hps_pkg.sv hps_rom_pkg.sv hps_scl_pkg.sv hps_scl_crc.sv hps_scl_seq.sv hps_scl_seq_table_check.sv
crc: prep -top hps_scl_crc_miter
walk: prep -top hps_scl_crc_walk_check
seq: prep -top hps_scl_seq_table_check
memory_map
opt -fast

[files]
../../rtl/pkg/hps_pkg.sv
../../rtl/pkg/hps_rom_pkg.sv
../../rtl/rx/hps_scl_pkg.sv
../../rtl/rx/hps_scl_crc.sv
../../rtl/rx/hps_scl_seq.sv
../../build/mutants/m72/gate.sv
hps_scl_crc_written.sv
hps_scl_crc_miter.sv
hps_scl_crc_walk_check.sv
hps_scl_seq_table_check.sv
