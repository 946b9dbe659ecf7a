// Four Gold sequence generators for descrambling, each four bits a cycle.
module hps_rr_gold
  import hps_pkg::*;
#(
    parameter int unsigned Copies = LlrReadPorts,
    parameter int unsigned Stride = PdcchNMax,  // E-domain distance between copies
    parameter int unsigned JumpBits = 13
) (
    input logic clk,

    input logic               load,
    input logic [ CinitW-1:0] c_init,
    input logic               pbch,
    input logic [PbchNuW-1:0] nu,

    // generator 0 moves on by 2^jump_bit steps
    input logic                        jump,
    input logic [$clog2(JumpBits)-1:0] jump_bit,

    input  logic [Copies-1:0]                  advance,
    output logic [Copies-1:0][LlrsPerWord-1:0] bits      // c(k) to c(k+3)
);

  localparam int unsigned GoldW = 31;
  localparam int unsigned GoldOffset = 1600;
  localparam int unsigned PowerBits = 13;

  typedef logic [GoldW-1:0] gold_t;
  typedef logic [GoldW-1:0][GoldW-1:0] gold_matrix_t;  // row i feeds state bit i

  // JUMP MATRICES
  // The matrices are built at elaboration by repeated squaring of the one-step
  // matrix, so the 1,600-step advance is a fixed XOR network.
  function automatic gold_matrix_t step_matrix(input gold_t taps);
    gold_matrix_t matrix;
    matrix = '0;
    for (int unsigned row = 0; row < GoldW - 1; row++) begin
      matrix[row][row+1] = 1'b1;
    end
    matrix[GoldW-1] = taps;
    return matrix;
  endfunction

  function automatic gold_matrix_t multiply(input gold_matrix_t left, input gold_matrix_t right);
    gold_matrix_t product;
    product = '0;
    for (int unsigned row = 0; row < GoldW; row++) begin
      for (int unsigned inner = 0; inner < GoldW; inner++) begin
        if (left[row][inner]) begin
          product[row] ^= right[inner];
        end
      end
    end
    return product;
  endfunction

  function automatic gold_matrix_t power(input gold_matrix_t base, input int unsigned exponent);
    gold_matrix_t result;
    gold_matrix_t square;
    result = '0;
    for (int unsigned row = 0; row < GoldW; row++) begin
      result[row][row] = 1'b1;
    end
    square = base;
    for (int unsigned bit_index = 0; bit_index < PowerBits; bit_index++) begin
      if (exponent[bit_index]) begin
        result = multiply(result, square);
      end
      square = multiply(square, square);
    end
    return result;
  endfunction

  function automatic gold_t apply(input gold_matrix_t matrix, input gold_t state);
    gold_t next;
    for (int unsigned row = 0; row < GoldW; row++) begin
      next[row] = ^(matrix[row] & state);
    end
    return next;
  endfunction

  localparam gold_t TapsX1 = GoldW'(32'h0000_0009);  // x1(n+31) = x1(n+3) + x1(n)
  localparam gold_t TapsX2 = GoldW'(32'h0000_000F);  // x2(n+31) = x2(n+3) + ... + x2(n)

  function automatic gold_matrix_t jump_x2(input int unsigned copy);
    return power(step_matrix(TapsX2), GoldOffset + copy * Stride);
  endfunction

  function automatic gold_t start_x1(input int unsigned copy);
    return apply(power(step_matrix(TapsX1), GoldOffset + copy * Stride), GoldW'(1));
  endfunction

  // PBCH START
  // Hypothesis nu starts at index 1,600 + 864 nu, and copy j 512 j further.
  // The cell fits in ten bits, so the PBCH x2 matrices shrink to ten columns.
  localparam int unsigned PbchCopies = (PbchE + Stride - 1) / Stride;

  function automatic int unsigned pbch_offset(input int unsigned nu_index, input int unsigned copy);
    return GoldOffset + nu_index * PbchE + copy * Stride;
  endfunction

  // FOUR STEPS A CYCLE
  function automatic gold_t step4_x1(input gold_t x);
    return {x[3] ^ x[6], x[2] ^ x[5], x[1] ^ x[4], x[0] ^ x[3], x[GoldW-1:4]};
  endfunction

  function automatic gold_t step4_x2(input gold_t x);
    return {
      x[3] ^ x[4] ^ x[5] ^ x[6],
      x[2] ^ x[3] ^ x[4] ^ x[5],
      x[1] ^ x[2] ^ x[3] ^ x[4],
      x[0] ^ x[1] ^ x[2] ^ x[3],
      x[GoldW-1:4]
    };
  endfunction

  // GENERATORS
  gold_t [Copies-1:0] x1;
  gold_t [Copies-1:0] x2;

  // A UCI block starts at its own index of the job's sequence. Generator 0
  // gets there by power-of-two jumps, one a cycle.
  gold_t [JumpBits-1:0] jumped_x1;
  gold_t [JumpBits-1:0] jumped_x2;

  for (genvar jump_index = 0; jump_index < JumpBits; jump_index++) begin : g_jump
    localparam gold_matrix_t PowerX1 = power(step_matrix(TapsX1), 1 << jump_index);
    localparam gold_matrix_t PowerX2 = power(step_matrix(TapsX2), 1 << jump_index);

    assign jumped_x1[jump_index] = apply(PowerX1, x1[0]);
    assign jumped_x2[jump_index] = apply(PowerX2, x2[0]);
  end

  for (genvar copy = 0; copy < Copies; copy++) begin : g_copy
    localparam gold_matrix_t JumpX2 = jump_x2(copy);
    localparam gold_t StartX1 = start_x1(copy);

    logic  pbch_load;
    gold_t pbch_x1;
    gold_t pbch_x2;

    // Copies past the PBCH repetition are never read for PBCH.
    if (copy < PbchCopies) begin : g_pbch
      gold_t [PbchNuNum-1:0] nu_x1;
      gold_t [PbchNuNum-1:0] nu_x2;

      for (genvar nu_index = 0; nu_index < PbchNuNum; nu_index++) begin : g_nu
        localparam gold_matrix_t PbchX2 = power(step_matrix(TapsX2), pbch_offset(nu_index, copy));
        localparam gold_t PbchX1 = apply(
            power(step_matrix(TapsX1), pbch_offset(nu_index, copy)), GoldW'(1)
        );

        assign nu_x1[nu_index] = PbchX1;
        assign nu_x2[nu_index] = apply(PbchX2, GoldW'(c_init[PbchCellW-1:0]));
      end

      assign pbch_load = pbch;
      assign pbch_x1   = nu_x1[nu];
      assign pbch_x2   = nu_x2[nu];
    end else begin : g_pdcch
      assign pbch_load = 1'b0;
      assign pbch_x1   = '0;
      assign pbch_x2   = '0;
    end

    always_ff @(posedge clk) begin
      if (load && pbch_load) begin
        x1[copy] <= pbch_x1;
        x2[copy] <= pbch_x2;
      end else if (load) begin
        x1[copy] <= StartX1;
        x2[copy] <= apply(JumpX2, c_init);
      end else if (copy == 0 && jump) begin
        x1[copy] <= jumped_x1[jump_bit];
        x2[copy] <= jumped_x2[jump_bit];
      end else if (advance[copy]) begin
        x1[copy] <= step4_x1(x1[copy]);
        x2[copy] <= step4_x2(x2[copy]);
      end
    end

    assign bits[copy] = x1[copy][LlrsPerWord-1:0] ^ x2[copy][LlrsPerWord-1:0];
  end

endmodule
