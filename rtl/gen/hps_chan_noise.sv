// Fixed-point Box-Muller noise source, one complex sample per draw.
module hps_chan_noise
  import hps_chan_rom_pkg::*;
#(
    localparam int unsigned GaussW = 16  // magnitude, 13 fraction bits
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              draw,
    input  logic              advance,
    output logic [GaussW-1:0] gauss_i,
    output logic              neg_i,
    output logic [GaussW-1:0] gauss_q,
    output logic              neg_q
);

  localparam int unsigned WordW = 32;
  localparam int unsigned PartW = WordW / 2;  // halves of the output sums
  localparam int unsigned UniW = WordW + 1;
  localparam int unsigned ZW = 6;
  localparam int unsigned IndexW = 8;
  localparam int unsigned FracW = 16;
  localparam int unsigned ExpW = 30;  // -2 ln u, 24 fraction bits
  localparam int unsigned HalfW = 4;
  localparam int unsigned MagW = 16;  // 0..32768, 15 fraction bits
  localparam int unsigned PhaseW = 30;
  localparam int unsigned AngleDelay = 8;
  localparam int unsigned ByteW = 8;  // partial products of a split multiply
  localparam int unsigned LnProductW = LN_SLOPE_W + FracW;
  localparam int unsigned PartialW = GaussW + ByteW;
  localparam int unsigned ProductW = GaussW + MagW;

  // UNIFORM GENERATORS
  logic [WordW-1:0] radius_word0;
  logic [  PartW:0] radius_low;
  logic [PartW-1:0] radius_high;
  logic [PartW-1:0] radius_high_up;
  logic [WordW-1:0] angle_word0;
  logic [  PartW:0] angle_low;
  logic [PartW-1:0] angle_high;
  logic [PartW-1:0] angle_high_up;

  hps_chan_xoshiro #(
      .Seed0(32'h6A09_E667),
      .Seed1(32'hBB67_AE85),
      .Seed2(32'h3C6E_F372),
      .Seed3(32'hA54F_F53A)
  ) u_radius_gen (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (draw),
      .word0      (radius_word0),
      .sum_low    (radius_low),
      .sum_high   (radius_high),
      .sum_high_up(radius_high_up)
  );

  hps_chan_xoshiro #(
      .Seed0(32'h510E_527F),
      .Seed1(32'h9B05_688C),
      .Seed2(32'h1F83_D9AB),
      .Seed3(32'h5BE0_CD19)
  ) u_angle_gen (
      .clk        (clk),
      .rst_n      (rst_n),
      .step       (draw),
      .word0      (angle_word0),
      .sum_low    (angle_low),
      .sum_high   (angle_high),
      .sum_high_up(angle_high_up)
  );

  function automatic logic [ZW-1:0] lzc33(input logic [UniW-1:0] value);
    lzc33 = ZW'(UniW);
    for (int bit_index = 0; bit_index < UniW; bit_index++) begin
      if (value[bit_index]) lzc33 = ZW'(UniW - 1 - bit_index);
    end
  endfunction

  function automatic logic [ZW-2:0] lzc30(input logic [ExpW-1:0] value);
    lzc30 = (ZW - 1)'(ExpW);
    for (int bit_index = 0; bit_index < ExpW; bit_index++) begin
      if (value[bit_index]) lzc30 = (ZW - 1)'(ExpW - 1 - bit_index);
    end
  endfunction

  // OUTPUT FUNCTION
  // rotl(s[0] + s[3], 7) + s[0] is formed in halves of 16 bits, each high half
  // with and without the carry of its low half, so that no stage holds more
  // than a select and one 16-bit add. The generators register the halves of
  // the first sum, stage 0 those of the second and stage 1 selects.
  function automatic logic [WordW-1:0] joined(
      input logic [PartW:0] low, input logic [PartW-1:0] high, input logic [PartW-1:0] high_up);
    return {low[PartW] ? high_up : high, low[PartW-1:0]};
  endfunction

  function automatic logic [WordW-1:0] turned(input logic [WordW-1:0] value);
    return {value[WordW-8:0], value[WordW-1:WordW-7]};
  endfunction

  logic [WordW-1:0] radius_turned;
  logic [WordW-1:0] angle_turned;
  logic [  PartW:0] radius_low_s0;
  logic [PartW-1:0] radius_high_s0;
  logic [PartW-1:0] radius_high_up_s0;
  logic [  PartW:0] angle_low_s0;
  logic [PartW-1:0] angle_high_s0;
  logic [PartW-1:0] angle_high_up_s0;
  logic [WordW-1:0] radius_uni_s1;
  logic [WordW-1:0] angle_uni_s1;

  assign radius_turned = turned(joined(radius_low, radius_high, radius_high_up));
  assign angle_turned  = turned(joined(angle_low, angle_high, angle_high_up));

  always_ff @(posedge clk) begin
    if (advance) begin
      radius_low_s0 <= {1'b0, radius_turned[PartW-1:0]} + {1'b0, radius_word0[PartW-1:0]};
      radius_high_s0 <= radius_turned[WordW-1:PartW] + radius_word0[WordW-1:PartW];
      radius_high_up_s0 <= radius_turned[WordW-1:PartW] + radius_word0[WordW-1:PartW] + PartW'(1);
      angle_low_s0 <= {1'b0, angle_turned[PartW-1:0]} + {1'b0, angle_word0[PartW-1:0]};
      angle_high_s0 <= angle_turned[WordW-1:PartW] + angle_word0[WordW-1:PartW];
      angle_high_up_s0 <= angle_turned[WordW-1:PartW] + angle_word0[WordW-1:PartW] + PartW'(1);
      radius_uni_s1 <= joined(radius_low_s0, radius_high_s0, radius_high_up_s0);
      angle_uni_s1 <= joined(angle_low_s0, angle_high_s0, angle_high_up_s0);
    end
  end

  // LOGARITHM
  // A product of two operands wider than a byte is formed over two stages,
  // partial products by byte of one operand and then their sum, because a
  // 16 x 16 multiply between flops misses the clock in the whole design.
  logic [            UniW-1:0] uni_s2;
  logic [              ZW-1:0] lead_s2;
  logic [              ZW-1:0] lead_s3;
  logic [          IndexW-1:0] ln_index_s3;
  logic [           FracW-1:0] ln_frac_s3;
  // Bits below the interpolation fraction are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [            UniW-1:0] normalized;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [        LN_EXP_W-1:0] ln_exp_s4;
  logic [       LN_BASE_W-1:0] ln_base_s4;
  logic [      LN_SLOPE_W-1:0] ln_slope_s4;
  logic [           FracW-1:0] ln_frac_s4;
  logic [LN_SLOPE_W+ByteW-1:0] ln_upper_s5;
  logic [LN_SLOPE_W+ByteW-1:0] ln_lower_s5;
  logic [            ExpW-1:0] ln_diff_s5;
  logic [      LnProductW-1:0] ln_product_s6;
  logic [            ExpW-1:0] ln_diff_s6;
  logic [            ExpW-1:0] exp_s7;

  assign normalized = uni_s2 << lead_s2;

  always_ff @(posedge clk) begin
    if (advance) begin
      uni_s2 <= {radius_uni_s1, 1'b1};
      lead_s2 <= lzc33({radius_uni_s1, 1'b1});
      lead_s3 <= lead_s2;
      ln_index_s3 <= normalized[WordW-1-:IndexW];
      ln_frac_s3 <= normalized[WordW-IndexW-1-:FracW];
      ln_exp_s4 <= LN_EXP[lead_s3];
      ln_base_s4 <= LN_BASE[ln_index_s3];
      ln_slope_s4 <= LN_SLOPE[ln_index_s3];
      ln_frac_s4 <= ln_frac_s3;
      ln_upper_s5 <= ln_slope_s4 * ln_frac_s4[FracW-1:ByteW];
      ln_lower_s5 <= ln_slope_s4 * ln_frac_s4[ByteW-1:0];
      ln_diff_s5 <= ln_exp_s4 - ExpW'(ln_base_s4);
      ln_product_s6 <= (LnProductW'(ln_upper_s5) << ByteW) + LnProductW'(ln_lower_s5);
      ln_diff_s6 <= ln_diff_s5;
      exp_s7 <= ln_diff_s6 - ExpW'(ln_product_s6 >> FracW);
    end
  end

  // SQUARE ROOT
  logic [ExpW-1:0] exp_s8;
  logic [HalfW-1:0] half_lead_s8;
  logic [HalfW-1:0] half_lead_s9;
  // Bits below the interpolation fraction are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ExpW-1:0] exp_norm;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IndexW-1:0] sqrt_index_s9;
  logic [FracW-1:0] sqrt_frac_s9;
  logic [IndexW-1:0] sqrt_row;
  logic [HalfW-1:0] half_lead_s10;
  logic [SQRT_BASE_W-1:0] sqrt_base_s10;
  logic [SQRT_SLOPE_W-1:0] sqrt_slope_s10;
  logic [FracW-1:0] sqrt_frac_s10;
  logic [HalfW-1:0] half_lead_s11;
  logic [SQRT_BASE_W-1:0] sqrt_base_s11;
  logic [SQRT_SLOPE_W+FracW-1:0] sqrt_product_s11;
  logic [HalfW-1:0] half_lead_s12;
  logic [GaussW-1:0] root_s12;

  assign exp_norm = exp_s8 << {half_lead_s8, 1'b0};
  assign sqrt_row = sqrt_index_s9 - IndexW'(64);

  always_ff @(posedge clk) begin
    if (advance) begin
      exp_s8 <= exp_s7;
      half_lead_s8 <= HalfW'(lzc30(exp_s7) >> 1);
      half_lead_s9 <= half_lead_s8;
      sqrt_index_s9 <= exp_norm[ExpW-1-:IndexW];
      sqrt_frac_s9 <= exp_norm[ExpW-IndexW-1-:FracW];
      half_lead_s10 <= half_lead_s9;
      sqrt_base_s10 <= SQRT_BASE[sqrt_row];
      sqrt_slope_s10 <= SQRT_SLOPE[sqrt_row];
      sqrt_frac_s10 <= sqrt_frac_s9;
      half_lead_s11 <= half_lead_s10;
      sqrt_base_s11 <= sqrt_base_s10;
      sqrt_product_s11 <= sqrt_slope_s10 * sqrt_frac_s10;
      half_lead_s12 <= half_lead_s11;
      root_s12 <= sqrt_base_s11 + GaussW'(sqrt_product_s11 >> FracW);
    end
  end

  // ANGLE
  // Bits below the interpolation fraction are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PhaseW-1:0] phase_sin;
  logic [PhaseW-1:0] phase_cos;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [1:0] quadrant_s2;
  logic [SIN_BASE_W-1:0] sin_base_s2;
  logic [SIN_SLOPE_W-1:0] sin_slope_s2;
  logic [FracW-1:0] sin_frac_s2;
  logic [SIN_BASE_W-1:0] cos_base_s2;
  logic [SIN_SLOPE_W-1:0] cos_slope_s2;
  logic [FracW-1:0] cos_frac_s2;
  logic [1:0] quadrant_s3;
  logic [SIN_BASE_W-1:0] sin_base_s3;
  logic [SIN_SLOPE_W+FracW-1:0] sin_product_s3;
  logic [SIN_BASE_W-1:0] cos_base_s3;
  logic [SIN_SLOPE_W+FracW-1:0] cos_product_s3;
  logic [1:0] quadrant_s4;
  logic [MagW-1:0] sin_mag_s4;
  logic [MagW-1:0] cos_mag_s4;

  assign phase_sin = angle_uni_s1[PhaseW-1:0];
  assign phase_cos = ~angle_uni_s1[PhaseW-1:0];

  // The interpolation point is the middle of each step, so the complement
  // phase reads the exact mirror of the sine.
  always_ff @(posedge clk) begin
    if (advance) begin
      quadrant_s2 <= angle_uni_s1[WordW-1-:2];
      sin_base_s2 <= SIN_BASE[phase_sin[PhaseW-1-:IndexW]];
      sin_slope_s2 <= SIN_SLOPE[phase_sin[PhaseW-1-:IndexW]];
      sin_frac_s2 <= {phase_sin[PhaseW-IndexW-1-:FracW-1], 1'b1};
      cos_base_s2 <= SIN_BASE[phase_cos[PhaseW-1-:IndexW]];
      cos_slope_s2 <= SIN_SLOPE[phase_cos[PhaseW-1-:IndexW]];
      cos_frac_s2 <= {phase_cos[PhaseW-IndexW-1-:FracW-1], 1'b1};
      quadrant_s3 <= quadrant_s2;
      sin_base_s3 <= sin_base_s2;
      sin_product_s3 <= sin_slope_s2 * sin_frac_s2;
      cos_base_s3 <= cos_base_s2;
      cos_product_s3 <= cos_slope_s2 * cos_frac_s2;
      quadrant_s4 <= quadrant_s3;
      sin_mag_s4 <= sin_base_s3 + MagW'(sin_product_s3 >> FracW);
      cos_mag_s4 <= cos_base_s3 + MagW'(cos_product_s3 >> FracW);
    end
  end

  // Angle waits for the radius
  logic [1:0] quadrant_delay[AngleDelay];
  logic [MagW-1:0] sin_delay[AngleDelay];
  logic [MagW-1:0] cos_delay[AngleDelay];

  always_ff @(posedge clk) begin
    if (advance) begin
      quadrant_delay[0] <= quadrant_s4;
      sin_delay[0] <= sin_mag_s4;
      cos_delay[0] <= cos_mag_s4;
      for (int stage = 1; stage < AngleDelay; stage++) begin
        quadrant_delay[stage] <= quadrant_delay[stage-1];
        sin_delay[stage] <= sin_delay[stage-1];
        cos_delay[stage] <= cos_delay[stage-1];
      end
    end
  end

  // COMPONENTS
  logic [1:0] quadrant_s12;
  logic [MagW-1:0] sin_s12;
  logic [MagW-1:0] cos_s12;
  logic [GaussW-1:0] radius_s13;
  logic [MagW-1:0] mag_i_s13;
  logic [MagW-1:0] mag_q_s13;
  logic neg_i_s13;
  logic neg_q_s13;
  logic [PartialW-1:0] upper_i_s14;
  logic [PartialW-1:0] lower_i_s14;
  logic [PartialW-1:0] upper_q_s14;
  logic [PartialW-1:0] lower_q_s14;
  logic neg_i_s14;
  logic neg_q_s14;
  logic [ProductW-1:0] product_i_s15;
  logic [ProductW-1:0] product_q_s15;
  logic neg_i_s15;
  logic neg_q_s15;
  logic [GaussW-1:0] gauss_i_s16;
  logic [GaussW-1:0] gauss_q_s16;
  logic neg_i_s16;
  logic neg_q_s16;

  assign quadrant_s12 = quadrant_delay[AngleDelay-1];
  assign sin_s12 = sin_delay[AngleDelay-1];
  assign cos_s12 = cos_delay[AngleDelay-1];

  always_ff @(posedge clk) begin
    if (advance) begin
      radius_s13 <= root_s12 >> half_lead_s12;
      mag_i_s13 <= quadrant_s12[0] ? sin_s12 : cos_s12;
      mag_q_s13 <= quadrant_s12[0] ? cos_s12 : sin_s12;
      neg_i_s13 <= quadrant_s12[1] ^ quadrant_s12[0];
      neg_q_s13 <= quadrant_s12[1];
      upper_i_s14 <= radius_s13 * mag_i_s13[MagW-1:ByteW];
      lower_i_s14 <= radius_s13 * mag_i_s13[ByteW-1:0];
      upper_q_s14 <= radius_s13 * mag_q_s13[MagW-1:ByteW];
      lower_q_s14 <= radius_s13 * mag_q_s13[ByteW-1:0];
      neg_i_s14 <= neg_i_s13;
      neg_q_s14 <= neg_q_s13;
      product_i_s15 <= (ProductW'(upper_i_s14) << ByteW) + ProductW'(lower_i_s14);
      product_q_s15 <= (ProductW'(upper_q_s14) << ByteW) + ProductW'(lower_q_s14);
      neg_i_s15 <= neg_i_s14;
      neg_q_s15 <= neg_q_s14;
      gauss_i_s16 <= GaussW'((product_i_s15 + ProductW'(1 << 14)) >> 15);
      gauss_q_s16 <= GaussW'((product_q_s15 + ProductW'(1 << 14)) >> 15);
      neg_i_s16 <= neg_i_s15;
      neg_q_s16 <= neg_q_s15;
    end
  end

  assign gauss_i = gauss_i_s16;
  assign gauss_q = gauss_q_s16;
  assign neg_i   = neg_i_s16;
  assign neg_q   = neg_q_s16;

endmodule
