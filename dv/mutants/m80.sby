# m80: entry_epoch of hps_slot_queue resets to ones. Sequential equivalence
# from reset by a miter of the queue against the mutant copy, for both queues
# of hps_slot. Proved by one-step induction (smtbmc with bitwuzla, depth 2).
# Run it with dv/mutants/prove.sh m80, or with make mutant-proofs.
[tasks]
gen
srch

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
gen: read_slang -D M80 --top hps_slot_queue_miter hps_pkg.sv hps_ram_tp_shared.sv hps_slot_queue.sv gate.sv hps_slot_queue_miter.sv
srch: read_slang -D M80 --top hps_slot_queue_miter -G Srch=1 hps_pkg.sv hps_ram_tp_shared.sv hps_slot_queue.sv gate.sv hps_slot_queue_miter.sv
prep -top hps_slot_queue_miter
memory_map
opt -fast

[files]
../../rtl/pkg/hps_pkg.sv
hps_ram_tp_shared.sv
../../rtl/ctl/hps_slot_queue.sv
../../build/mutants/m80/gate.sv
hps_slot_queue_miter.sv
