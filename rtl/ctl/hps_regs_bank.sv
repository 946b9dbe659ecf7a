// Shadow bank and the two active banks of UE records, with the one-cycle commit copy.
module hps_regs_bank
  import hps_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // HOST ACCESS
    input  logic                wr_en,
    input  logic [     UeW-1:0] wr_ue,
    input  logic [         2:0] wr_word,
    input  logic [ApbDataW-1:0] wr_data,
    input  logic [ApbDataW-1:0] wr_mask,
    input  logic                rd_active,  // read the active bank of rd_parity
    input  logic                rd_parity,
    input  logic [     UeW-1:0] rd_ue,
    input  logic [         2:0] rd_word,
    output logic [ApbDataW-1:0] rd_data,

    // COMMIT
    input logic copy,
    input logic copy_parity,

    // SNAPSHOT READS
    hps_cfg_if.bank cfg_gen,
    hps_cfg_if.bank cfg_srch
);

  // WORD LAYOUT
  function automatic logic [ApbDataW-1:0] word_of(input ue_cfg_t rec, input logic [2:0] word);
    logic [ApbDataW-1:0] data;
    data = '0;
    unique case (word)
      UeCtrl[4:2]: begin
        data[0] = rec.valid;
        data[7:4] = rec.rnti_valid;
        data[25:16] = rec.n_id;
      end
      UeNrnti[4:2]: data[15:0] = rec.n_rnti;
      UeRnti01[4:2]: data = {rec.rnti[1], rec.rnti[0]};
      UeRnti23[4:2]: data = {rec.rnti[3], rec.rnti[2]};
      UeSizes[4:2]: data[15:0] = {rec.size[1], rec.size[0]};
      UeUci[4:2]: begin
        data[15:0]  = rec.uci_rnti;
        data[25:16] = rec.uci_nid;
      end
      default: data = '0;
    endcase
    return data;
  endfunction

  function automatic ue_cfg_t with_word(input ue_cfg_t rec, input logic [2:0] word,
                                        input logic [ApbDataW-1:0] data);
    ue_cfg_t next;
    next = rec;
    unique case (word)
      UeCtrl[4:2]: begin
        next.valid = data[0];
        next.rnti_valid = data[7:4];
        next.n_id = data[25:16];
      end
      UeNrnti[4:2]: next.n_rnti = data[15:0];
      UeRnti01[4:2]: {next.rnti[1], next.rnti[0]} = data;
      UeRnti23[4:2]: {next.rnti[3], next.rnti[2]} = data;
      UeSizes[4:2]: {next.size[1], next.size[0]} = data[15:0];
      UeUci[4:2]: begin
        next.uci_rnti = data[15:0];
        next.uci_nid  = data[25:16];
      end
      default: next = rec;
    endcase
    return next;
  endfunction

  // STORAGE
  ue_cfg_t shadow[UeNum];
  ue_cfg_t active[BankNum][UeNum];

  logic [ApbDataW-1:0] shadow_word;
  logic [ApbDataW-1:0] merged_word;

  assign shadow_word = word_of(shadow[wr_ue], wr_word);
  assign merged_word = (shadow_word & ~wr_mask) | (wr_data & wr_mask);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int ue = 0; ue < UeNum; ue++) begin
        shadow[ue] <= '0;
      end
    end else if (wr_en) begin
      shadow[wr_ue] <= with_word(shadow[wr_ue], wr_word, merged_word);
    end
  end

  // Copy into the bank that the next epoch will use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BankNum; bank++) begin
        for (int ue = 0; ue < UeNum; ue++) begin
          active[bank][ue] <= '0;
        end
      end
    end else if (copy) begin
      for (int ue = 0; ue < UeNum; ue++) begin
        active[copy_parity][ue] <= shadow[ue];
      end
    end
  end

  // HOST READ
  assign rd_data = rd_active ? word_of(
      active[rd_parity][rd_ue], rd_word
  ) : word_of(
      shadow[rd_ue], rd_word
  );

  // SNAPSHOT READS
  assign cfg_gen.cfg = active[cfg_gen.parity][cfg_gen.ue];
  assign cfg_srch.cfg = active[cfg_srch.parity][cfg_srch.ue];

endmodule
