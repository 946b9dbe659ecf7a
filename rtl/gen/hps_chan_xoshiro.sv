// xoshiro128++ state register with a one-step update.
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

  logic [WordW-1:0] state[4];
  logic [WordW-1:0] next_state[4];
  logic [WordW-1:0] shifted;

  // STATE UPDATE
  always_comb begin
    shifted = state[1] << 9;
    next_state[2] = state[2] ^ state[0];
    next_state[3] = state[3] ^ state[1];
    next_state[1] = state[1] ^ next_state[2];
    next_state[0] = state[0] ^ next_state[3];
    next_state[2] = next_state[2] ^ shifted;
    next_state[3] = {next_state[3][WordW-12:0], next_state[3][WordW-1:WordW-11]};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state[0] <= Seed0;
      state[1] <= Seed1;
      state[2] <= Seed2;
      state[3] <= Seed3;
    end else if (step) begin
      state <= next_state;
    end
  end

  assign word0 = state[0];
  assign word3 = state[3];

endmodule
