// Noise amplitude and loopback word range of one job, computed once per job.
module hps_chan_amp
  import hps_pkg::*;
  import hps_chan_rom_pkg::*;
#(
    parameter  int unsigned TagW   = 2,
    localparam int unsigned SigmaW = 16,
    localparam int unsigned ShiftW = 5
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        start,
    input  logic        [     TagW-1:0] start_tag,
    input  logic signed [     SnrW-1:0] snr,
    input  logic        [     CceW-1:0] cce,
    input  al_code_t                    al,
    input  kind_e                       kind,
    input  logic        [WordAddrW-1:0] llr_word,
    input  logic        [    UciEW-1:0] e,
    output logic                        done,
    output logic        [     TagW-1:0] done_tag,
    output logic        [   SigmaW-1:0] sigma,
    output logic        [   ShiftW-1:0] shift,
    output logic        [WordAddrW-1:0] word_first,
    output logic        [WordAddrW-1:0] word_last
);

  localparam int unsigned Depth = 8;
  localparam int unsigned OffsetW = SnrW + 1;
  localparam int unsigned LevelW = 14;  // 0..10000
  localparam int unsigned RecipW = 13;
  localparam int unsigned WholeW = 7;
  localparam int unsigned FineW = 7;
  localparam int unsigned ProductW = 32;
  localparam int unsigned WordsPerCce = LlrPerCce / LlrsPerWord;
  localparam logic [WordAddrW-1:0] SpanMinusOne[AlNum] = '{
      WordAddrW'(WordsPerCce * 1 - 1),
      WordAddrW'(WordsPerCce * 2 - 1),
      WordAddrW'(WordsPerCce * 4 - 1),
      WordAddrW'(WordsPerCce * 8 - 1),
      WordAddrW'(WordsPerCce * 16 - 1)
  };

  // STAGE VALIDS AND TAGS
  logic [Depth-1:0] valid;
  logic [TagW-1:0] tag[Depth];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[Depth-2:0], start};
    end
  end

  always_ff @(posedge clk) begin
    tag[0] <= start_tag;
    for (int stage = 1; stage < Depth; stage++) begin
      tag[stage] <= tag[stage-1];
    end
  end

  // SNR CLAMP AND SPLIT
  logic signed [OffsetW-1:0] offset_s0;
  logic [LevelW-1:0] level_s1;
  logic [LevelW+RecipW-1:0] scaled_s2;
  logic [LevelW-1:0] level_s2;
  logic [WholeW-1:0] whole;
  logic [WholeW-1:0] whole_s3;
  logic [LevelW-1:0] hundreds_s3;
  logic [LevelW-1:0] level_s3;
  logic [WholeW-1:0] whole_s4;
  logic [FineW-1:0] fine_s4;

  assign whole = WholeW'(scaled_s2 >> SNR_RECIP_SHIFT);

  always_ff @(posedge clk) begin
    offset_s0 <= OffsetW'(snr) - OffsetW'(SNR_MIN);
    if (offset_s0 < 0) begin
      level_s1 <= '0;
    end else if (offset_s0 > OffsetW'(SNR_MAX - SNR_MIN)) begin
      level_s1 <= LevelW'(SNR_MAX - SNR_MIN);
    end else begin
      level_s1 <= LevelW'(offset_s0);
    end
    scaled_s2 <= level_s1 * RecipW'(SNR_RECIP);
    level_s2 <= level_s1;
    whole_s3 <= whole;
    hundreds_s3 <= LevelW'(whole) * LevelW'(100);
    level_s3 <= level_s2;
    whole_s4 <= whole_s3;
    fine_s4 <= FineW'(level_s3 - hundreds_s3);
  end

  // TABLES AND PRODUCT
  // The product is formed over two stages from the partial products of the
  // two bytes of the fine factor, because a 16 x 16 multiply between flops
  // misses the clock in the whole design. The amplitude is still written
  // long before the job's first symbol reaches the noise scaling.
  localparam int unsigned HalfW = SIGMA_FINE_W / 2;
  localparam int unsigned PartialW = SIGMA_MANT_W + HalfW;

  logic [SIGMA_MANT_W-1:0] mant_s5;
  logic [SIGMA_FINE_W-1:0] fine_factor_s5;
  logic [ShiftW-1:0] shift_s5;
  logic [PartialW-1:0] high_s6;
  logic [PartialW-1:0] low_s6;
  logic [ShiftW-1:0] shift_s6;
  logic [ProductW-1:0] product_s7;
  logic [ShiftW-1:0] shift_s7;

  always_ff @(posedge clk) begin
    mant_s5 <= SIGMA_MANT[whole_s4];
    fine_factor_s5 <= SIGMA_FINE[fine_s4];
    shift_s5 <= SIGMA_SHIFT[whole_s4];
    high_s6 <= mant_s5 * fine_factor_s5[SIGMA_FINE_W-1:HalfW];
    low_s6 <= mant_s5 * fine_factor_s5[HalfW-1:0];
    shift_s6 <= shift_s5;
    product_s7 <= (ProductW'(high_s6) << HalfW) + ProductW'(low_s6);
    shift_s7 <= shift_s6;
  end

  // WORD RANGE
  // UCI and PBCH jobs start at their own word, PDCCH jobs at their CCE
  logic [UciEW-1:0] job_llrs;
  logic [WordAddrW-1:0] first_s0;
  logic [WordAddrW-1:0] span_s0;
  logic [WordAddrW-1:0] first_delay[Depth-1];
  logic [WordAddrW-1:0] last_delay[Depth-1];

  assign job_llrs = (kind == KindPbch) ? UciEW'(PbchE) : e;

  always_ff @(posedge clk) begin
    if (kind != KindPdcch) begin
      first_s0 <= llr_word;
      span_s0  <= WordAddrW'((job_llrs - UciEW'(1)) >> 2);
    end else begin
      first_s0 <= WordAddrW'(cce) * WordAddrW'(WordsPerCce);
      span_s0  <= (al < AlCodeW'(AlNum)) ? SpanMinusOne[al] : SpanMinusOne[AlNum-1];
    end
    first_delay[0] <= first_s0;
    last_delay[0]  <= first_s0 + span_s0;
    for (int stage = 1; stage < Depth - 1; stage++) begin
      first_delay[stage] <= first_delay[stage-1];
      last_delay[stage]  <= last_delay[stage-1];
    end
  end

  assign done = valid[Depth-1];
  assign done_tag = tag[Depth-1];
  assign sigma = SigmaW'(product_s7 >> 15);
  assign shift = shift_s7;
  assign word_first = first_delay[Depth-2];
  assign word_last = last_delay[Depth-2];

endmodule
