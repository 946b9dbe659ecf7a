// PBCH payload scrambling mask, one Gold sequence jump per request.
module hps_bch
  import hps_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          hps_bch_if.server port
);

  localparam int unsigned GoldW = 31;
  localparam int unsigned GoldOffset = 1600;
  localparam int unsigned PowerBits = 11;  // jumps below 2,048 steps
  localparam int unsigned VNum = 4;
  localparam int unsigned Classes = 2;  // L_max 4 or 8, then L_max 64
  localparam int unsigned SkipW = $clog2(PbchA + 1);

  // Payload positions that are never scrambled, as indices of G
  localparam int unsigned JSfnThird = 7;
  localparam int unsigned JSfnSecond = 8;
  localparam int unsigned JHrf = 10;
  localparam int unsigned JSsbFirst = 11;
  localparam int unsigned SsbBits = 3;

  typedef logic [GoldW-1:0] gold_t;
  typedef logic [GoldW-1:0][GoldW-1:0] gold_matrix_t;  // row i feeds state bit i
  typedef logic [PbchA-1:0][SkipW-1:0] source_t;  // Gold bit per position, PbchA if none

  // JUMP MATRICES
  // State bit i holds x(n + i), so after a jump to n = 1,600 + vM the low M
  // bits of x1 xor x2 are the M Gold bits of the payload.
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

  // SCRAMBLED POSITIONS
  // Position k of the interleaved payload takes Gold bit j, where j counts
  // the scrambled positions below k
  function automatic source_t sources(input logic long_ssb);
    source_t source;
    int unsigned next_bit;
    logic skip;
    next_bit = 0;
    for (int unsigned position = 0; position < PbchA; position++) begin
      skip = position == int'(PbchG[JHrf]) || position == int'(PbchG[JSfnThird]) ||
          position == int'(PbchG[JSfnSecond]);
      for (int unsigned index = 0; index < SsbBits; index++) begin
        if (long_ssb && position == int'(PbchG[JSsbFirst+index])) begin
          skip = 1'b1;
        end
      end
      if (skip) begin
        source[position] = SkipW'(PbchA);
      end else begin
        source[position] = SkipW'(next_bit);
        next_bit++;
      end
    end
    return source;
  endfunction

  // GOLD BITS OF EVERY OFFSET
  logic [Classes-1:0][VNum-1:0][PbchA-1:0] masks;
  logic [1:0] v;
  logic long_ssb;

  // v = 2 x (SFN 3rd LSB) + (SFN 2nd LSB), read from their unscrambled positions
  assign v = {
    port.req_bits[PbchA-1-int'(PbchG[JSfnThird])], port.req_bits[PbchA-1-int'(PbchG[JSfnSecond])]
  };
  assign long_ssb = port.req_lmax == Lmax64;

  for (genvar class_index = 0; class_index < Classes; class_index++) begin : g_class
    localparam int unsigned M = class_index == 0 ? PbchM4 : PbchM64;
    localparam source_t Source = sources(class_index != 0);

    for (genvar v_index = 0; v_index < VNum; v_index++) begin : g_v
      localparam int unsigned Offset = GoldOffset + v_index * M;
      localparam gold_t StartX1 = apply(power(step_matrix(TapsX1), Offset), GoldW'(1));
      localparam gold_matrix_t JumpX2 = power(step_matrix(TapsX2), Offset);

      gold_t gold;

      assign gold = StartX1 ^ apply(JumpX2, GoldW'(port.req_cell));

      for (genvar position = 0; position < PbchA; position++) begin : g_position
        if (Source[position] == SkipW'(PbchA)) begin : g_skip
          assign masks[class_index][v_index][PbchA-1-position] = 1'b0;
        end else begin : g_bit
          assign masks[class_index][v_index][PbchA-1-position] = gold[PbchIdxW'(Source[position])];
        end
      end
    end
  end

  // RESPONSE REGISTER
  // The port opens one cycle after reset, so no request is taken while in reset
  logic open_q;
  logic rsp_valid_q;
  logic [PbchA-1:0] mask_q;
  logic take;

  assign port.req_ready = open_q && (!rsp_valid_q || port.rsp_ready);
  assign take = port.req_valid && port.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      rsp_valid_q <= 1'b0;
    end else begin
      open_q <= 1'b1;
      if (take) begin
        rsp_valid_q <= 1'b1;
      end else if (port.rsp_ready) begin
        rsp_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      mask_q <= masks[long_ssb][v];
    end
  end

  assign port.rsp_valid = rsp_valid_q;
  assign port.rsp_mask  = mask_q;

endmodule
