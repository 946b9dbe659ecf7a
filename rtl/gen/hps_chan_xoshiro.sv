// xoshiro128++ state register with a one-step update and registered output words.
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
    output logic [31:0] word3
);

  localparam int unsigned WordW = 32;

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

  localparam words_t SeedWords = {Seed3, Seed2, Seed1, Seed0};
  localparam words_t AheadWords = next_words(SeedWords);

  // The state runs one step ahead of the outputs, so the words that the
  // output adders read come from flops that drive nothing else.
  words_t state;
  logic [WordW-1:0] out0;
  logic [WordW-1:0] out3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= AheadWords;
      out0  <= Seed0;
      out3  <= Seed3;
    end else if (step) begin
      state <= next_words(state);
      out0  <= state[0];
      out3  <= state[3];
    end
  end

  assign word0 = out0;
  assign word3 = out3;

endmodule
