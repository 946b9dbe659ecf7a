// xoshiro128++ state register with a one-step update and the first output sum registered in halves.
module hps_chan_xoshiro #(
    parameter logic [31:0] Seed0 = 32'h0,
    parameter logic [31:0] Seed1 = 32'h0,
    parameter logic [31:0] Seed2 = 32'h0,
    parameter logic [31:0] Seed3 = 32'h0
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        step,
    output logic [31:0] word0,
    output logic [16:0] sum_low,     // s[0] + s[3], low half with its carry
    output logic [15:0] sum_high,    // high half without the carry
    output logic [15:0] sum_high_up  // high half with it
);

  localparam int unsigned WordW = 32;
  localparam int unsigned HalfW = WordW / 2;

  typedef logic [3:0][WordW-1:0] words_t;

  function automatic words_t next_words(input words_t current);
    words_t result;
    logic [WordW-1:0] shifted;
    shifted   = current[1] << 9;
    result[2] = current[2] ^ current[0];
    result[3] = current[3] ^ current[1];
    result[1] = current[1] ^ result[2];
    result[0] = current[0] ^ result[3];
    result[2] = result[2] ^ shifted;
    result[3] = {result[3][WordW-12:0], result[3][WordW-1:WordW-11]};
    return result;
  endfunction

  function automatic logic [HalfW:0] low_sum(input logic [HalfW-1:0] first,
                                             input logic [HalfW-1:0] last);
    return {1'b0, first} + {1'b0, last};
  endfunction

  function automatic logic [HalfW-1:0] high_sum(input logic [HalfW-1:0] first,
                                                input logic [HalfW-1:0] last, input logic carry);
    return first + last + HalfW'(carry);
  endfunction

  localparam words_t SeedWords = {Seed3, Seed2, Seed1, Seed0};
  localparam words_t AheadWords = next_words(SeedWords);

  // The state runs one step ahead of the outputs, so that the halves of the
  // first output sum of a step are registered from it when the step is taken.
  words_t state;
  logic [WordW-1:0] out0;
  logic [HalfW:0] low_q;
  logic [HalfW-1:0] high_q;
  logic [HalfW-1:0] high_up_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= AheadWords;
      out0 <= Seed0;

      low_q <= low_sum(Seed0[HalfW-1:0], Seed3[HalfW-1:0]);
      high_q <= high_sum(Seed0[WordW-1:HalfW], Seed3[WordW-1:HalfW], 1'b0);
      high_up_q <= high_sum(Seed0[WordW-1:HalfW], Seed3[WordW-1:HalfW], 1'b1);
    end else if (step) begin
      state <= next_words(state);
      out0 <= state[0];

      low_q <= low_sum(state[0][HalfW-1:0], state[3][HalfW-1:0]);
      high_q <= high_sum(state[0][WordW-1:HalfW], state[3][WordW-1:HalfW], 1'b0);
      high_up_q <= high_sum(state[0][WordW-1:HalfW], state[3][WordW-1:HalfW], 1'b1);
    end
  end

  assign word0 = out0;
  assign sum_low = low_q;
  assign sum_high = high_q;
  assign sum_high_up = high_up_q;

endmodule
