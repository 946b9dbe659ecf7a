// Sequential miter of the UE record banks against a mutant copy
// (hps_regs_bank_gate), for m40. Both copies take the same inputs and start
// from the same state, with the reset asserted in the first cycle. The
// register file writes the shadow only with a word below UeWords, which
// hps_regs_decode_check.sv proves, and that is assumed here.
module hps_regs_bank_miter
  import hps_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                wr_en,
    input logic [     UeW-1:0] wr_ue,
    input logic [         2:0] wr_word,
    input logic [ApbDataW-1:0] wr_data,
    input logic [ApbDataW-1:0] wr_mask,
    input logic                rd_active,
    input logic                rd_parity,
    input logic [     UeW-1:0] rd_ue,
    input logic [         2:0] rd_word,

    input logic copy,
    input logic copy_parity,

    input logic [UeW-1:0] gen_ue,
    input logic           gen_parity,
    input logic [UeW-1:0] srch_ue,
    input logic           srch_parity
);

  hps_cfg_if gen_gold ();
  hps_cfg_if srch_gold ();
  hps_cfg_if gen_gate ();
  hps_cfg_if srch_gate ();

  assign gen_gold.ue = gen_ue;
  assign gen_gold.parity = gen_parity;
  assign gen_gate.ue = gen_ue;
  assign gen_gate.parity = gen_parity;
  assign srch_gold.ue = srch_ue;
  assign srch_gold.parity = srch_parity;
  assign srch_gate.ue = srch_ue;
  assign srch_gate.parity = srch_parity;

  logic [ApbDataW-1:0] rd_gold;
  logic [ApbDataW-1:0] rd_gate;

  hps_regs_bank gold (
      .clk, .rst_n, .wr_en, .wr_ue, .wr_word, .wr_data, .wr_mask,
      .rd_active, .rd_parity, .rd_ue, .rd_word,
      .rd_data (rd_gold),
      .copy, .copy_parity,
      .cfg_gen (gen_gold.bank),
      .cfg_srch(srch_gold.bank)
  );

  hps_regs_bank_gate gate (
      .clk, .rst_n, .wr_en, .wr_ue, .wr_word, .wr_data, .wr_mask,
      .rd_active, .rd_parity, .rd_ue, .rd_word,
      .rd_data (rd_gate),
      .copy, .copy_parity,
      .cfg_gen (gen_gate.bank),
      .cfg_srch(srch_gate.bank)
  );

  // RESET AT THE START
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  always_comb if (first) assume (!rst_n);

  // ENVIRONMENT: shadow writes in the UE words only
  always_comb assume (!wr_en || 32'(wr_word) < UeWords);

  // STATE RELATION
  logic same_state;

  always_comb begin
    same_state = 1'b1;
    for (int ue = 0; ue < UeNum; ue++) begin
      same_state = same_state && gold.shadow[ue] == gate.shadow[ue];
      for (int bank = 0; bank < BankNum; bank++) begin
        same_state = same_state && gold.active[bank][ue] == gate.active[bank][ue];
      end
    end
  end

  always_comb begin
    if (first) begin
      assume (same_state);
    end else begin
      a_state : assert (same_state);
      a_outputs : assert (rd_gold == rd_gate && gen_gold.cfg == gen_gate.cfg
                          && srch_gold.cfg == srch_gate.cfg);
    end
  end

endmodule
