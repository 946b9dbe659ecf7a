// Staging words of the descriptors and the UCI payload, and their unpacking for a push.
module hps_regs_stage
  import hps_pkg::*;
#(
    localparam int unsigned PayWordW = $clog2(UciPayloadRegs)
) (
    input logic clk,
    input logic rst_n,

    input  logic                gen_wr_en,
    input  logic                srch_wr_en,
    input  logic [         3:0] wr_word,
    input  logic [ApbDataW-1:0] wr_data,
    input  logic [ApbDataW-1:0] wr_mask,
    input  logic [         3:0] rd_word,
    output logic [ApbDataW-1:0] gen_rd_data,
    output logic [ApbDataW-1:0] srch_rd_data,

    // UCI PAYLOAD
    input  logic                      pay_wr_en,
    input  logic [      PayWordW-1:0] pay_word,
    output logic [      ApbDataW-1:0] pay_rd_data,
    output logic [UciPayloadBits-1:0] uci_payload,

    output gen_desc_t  gen_desc,
    output srch_desc_t srch_desc
);

  localparam int unsigned CceWordsPerAl = CandPerAl / 4;

  // STAGING WORDS
  logic [ApbDataW-1:0] gen_words [ GenDescWords];
  logic [ApbDataW-1:0] srch_words[SrchDescWords];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int word = 0; word < GenDescWords; word++) begin
        gen_words[word] <= '0;
      end
    end else if (gen_wr_en) begin
      gen_words[wr_word[2:0]] <= (gen_words[wr_word[2:0]] & ~wr_mask) | (wr_data & wr_mask);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int word = 0; word < SrchDescWords; word++) begin
        srch_words[word] <= '0;
      end
    end else if (srch_wr_en) begin
      srch_words[wr_word] <= (srch_words[wr_word] & ~wr_mask) | (wr_data & wr_mask);
    end
  end

  assign gen_rd_data  = gen_words[rd_word[2:0]];
  assign srch_rd_data = (32'(rd_word) < SrchDescWords) ? srch_words[rd_word] : '0;

  // UCI PAYLOAD WORDS
  logic [ApbDataW-1:0] pay_words[UciPayloadRegs];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int word = 0; word < UciPayloadRegs; word++) begin
        pay_words[word] <= '0;
      end
    end else if (pay_wr_en) begin
      pay_words[pay_word] <= (pay_words[pay_word] & ~wr_mask) | (wr_data & wr_mask);
    end
  end

  assign pay_rd_data = (32'(pay_word) < UciPayloadRegs) ? pay_words[pay_word] : '0;

  always_comb begin
    for (int word = 0; word < UciPayloadRegs; word++) begin
      uci_payload[ApbDataW*word+:ApbDataW] = pay_words[word];
    end
  end

  // GENERATE DESCRIPTOR
  logic [AMax-1:0] payload;

  // Payload bits above AMax are not kept
  always_comb begin
    for (int bit_index = 0; bit_index < AMax; bit_index++) begin
      payload[bit_index] = gen_words[bit_index/ApbDataW][bit_index%ApbDataW];
    end
  end

  // Each form leaves the fields of the other forms zero
  always_comb begin
    gen_desc = '0;
    gen_desc.kind = kind_e'(gen_words[7][DescKindLsb+:KindW]);
    gen_desc.slot = gen_words[5][15:0];
    unique case (gen_desc.kind)
      KindUci: begin
        gen_desc.ue = gen_words[6][18:16];
        gen_desc.a = gen_words[5][26:16];
        gen_desc.e = gen_words[6][13:0];
        gen_desc.llr_word = gen_words[6][29:19];
      end
      KindPbch: begin
        gen_desc.pbch.mib = gen_words[0][PbchMibW-1:0];
        gen_desc.pbch.sfn4 = gen_words[5][19:16];
        gen_desc.pbch.hrf = gen_words[5][20];
        gen_desc.pbch.ssb = gen_words[5][26:21];
        gen_desc.pbch.kssb = gen_words[5][27];
        gen_desc.pbch.lmax = lmax_e'(gen_words[5][29:28]);
        gen_desc.pbch.cell_id = gen_words[6][PbchCellW-1:0];
        gen_desc.llr_word = gen_words[6][29:19];
      end
      default: begin
        gen_desc.ue = gen_words[6][18:16];
        gen_desc.payload = payload;
        gen_desc.a = UciAW'(gen_words[5][23:16]);
        gen_desc.rnti = gen_words[6][15:0];
        gen_desc.al = gen_words[6][21:19];
        gen_desc.cce = gen_words[6][28:22];
      end
    endcase
    gen_desc.snr = gen_words[7][15:0];
    gen_desc.noise_off = gen_words[7][16];
    gen_desc.loopback = gen_words[7][17];
    gen_desc.sym_out = gen_words[7][18];
  end

  // SEARCH DESCRIPTOR
  always_comb begin
    srch_desc = '0;
    srch_desc.kind = kind_e'(srch_words[0][DescKindLsb+:KindW]);
    srch_desc.slot = srch_words[0][15:0];
    unique case (srch_desc.kind)
      KindUci: begin
        srch_desc.ue = srch_words[0][18:16];
        srch_desc.a = srch_words[1][10:0];
        srch_desc.e = srch_words[1][29:16];
        srch_desc.llr_word = srch_words[2][10:0];
      end
      KindPbch: begin
        srch_desc.pbch.cell_id = srch_words[1][PbchCellW-1:0];
        srch_desc.pbch.lmax = lmax_e'(srch_words[1][13:12]);
        srch_desc.pbch.mask = srch_words[1][23:16];
        srch_desc.llr_word = srch_words[2][10:0];
      end
      default: begin
        srch_desc.ue = srch_words[0][18:16];
        for (int al = 0; al < AlNum; al++) begin
          // Counts above the list size are taken as a full list
          if (srch_words[1][4*al+:4] > CandCountW'(CandPerAl)) begin
            srch_desc.count[al] = CandCountW'(CandPerAl);
          end else begin
            srch_desc.count[al] = srch_words[1][4*al+:4];
          end
          for (int start = 0; start < CandPerAl; start++) begin
            srch_desc.cce[al][start] = srch_words[2+CceWordsPerAl*al+start/4][8*(start%4)+:CceW];
          end
        end
      end
    endcase
  end

endmodule
