# m20: hps_chan captures the loopback LLR pair on every retire and in a
# stalled cycle with an even symbol at the end of the pipeline, not only when
# an even symbol retires. hps_chan_miter.sv proves the unit and the mutant
# copy equal from any common state, with the noise source and the amplitude
# unit replaced by free stand-ins tied between the copies (induction with
# smtbmc and bitwuzla, depth 1). The proof assumes of the symbol stream only
# that a beat without a symbol is last. Run it with dv/mutants/prove.sh m20,
# or with make mutant-proofs.
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --no-implicit-memories --top hps_chan_miter hps_pkg.sv hps_slot_if.sv hps_csr_if.sv hps_sym_if.sv hps_llr_wr_if.sv hps_rpt_if.sv hps_chan_free.sv hps_chan.sv gate.sv hps_chan_miter.sv
prep -top hps_chan_miter
memory_map
opt -fast

[files]
../../rtl/pkg/hps_pkg.sv
../../rtl/if/hps_slot_if.sv
../../rtl/if/hps_csr_if.sv
../../rtl/if/hps_sym_if.sv
../../rtl/if/hps_llr_wr_if.sv
../../rtl/if/hps_rpt_if.sv
../../rtl/gen/hps_chan.sv
../../build/mutants/m20/gate.sv
hps_chan_free.sv
hps_chan_miter.sv
