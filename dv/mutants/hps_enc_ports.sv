// Encoder with its interfaces opened into flat ports, for the equivalence proof of a mutant.
module hps_enc_ports
  import hps_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        slot_start,
    input  logic                        slot_loaded,
    input  logic          [  SlotW-1:0] slot,
    input  logic                        fill_bank,
    input  kill_t                       kill,
    input  logic                        cbits_valid,
    output logic                        cbits_ready,
    input  gen_job_t                    cbits_job,
    input  uci_blk_t                    cbits_blk,
    input  logic                        cbits_block,
    input  logic                        cbits_last,
    input  logic          [UciKMax-1:0] cbits_bits,
    input  gen_cons_rsp_t               cbits_cons,
    output logic                        codeword_valid,
    input  logic                        codeword_ready,
    output gen_job_t                    codeword_job,
    output uci_blk_t                    codeword_blk,
    output logic                        codeword_block,
    output logic                        codeword_last,
    output gen_cons_rsp_t               codeword_cons,
    output logic          [UciNMax-1:0] codeword_bits
);

  hps_slot_if slot_bus ();
  hps_cbits_if cbits ();
  hps_cw_if codeword ();

  assign slot_bus.slot_start = slot_start;
  assign slot_bus.slot_loaded = slot_loaded;
  assign slot_bus.slot = slot;
  assign slot_bus.fill_bank = fill_bank;
  assign slot_bus.kill = kill;

  assign cbits.valid = cbits_valid;
  assign cbits_ready = cbits.ready;
  assign cbits.job = cbits_job;
  assign cbits.blk = cbits_blk;
  assign cbits.block = cbits_block;
  assign cbits.last = cbits_last;
  assign cbits.cbits = cbits_bits;
  assign cbits.cons = cbits_cons;

  assign codeword_valid = codeword.valid;
  assign codeword.ready = codeword_ready;
  assign codeword_job = codeword.job;
  assign codeword_blk = codeword.blk;
  assign codeword_block = codeword.block;
  assign codeword_last = codeword.last;
  assign codeword_cons = codeword.cons;
  assign codeword_bits = codeword.codeword;

  hps_enc u_enc (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot_bus(slot_bus.sink),
      .cbits   (cbits.sink),
      .codeword(codeword.source)
  );

endmodule
