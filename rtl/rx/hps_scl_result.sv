// Result register of a decoder core, held until the search controller releases it.
module hps_scl_result
  import hps_pkg::*;
  import hps_scl_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    // DECODE
    input  logic                                  start,
    input  logic         [      AW-1:0]           start_a,
    input  logic                                  latch,
    input  logic         [ DecIdxW-1:0]           latch_entry,
    input  logic                                  latch_generation,
    input  logic         [  CycleW-1:0]           latch_cycles,
    input  logic         [ListSize-1:0]           failed,
    input  logic         [ListSize-1:0][ PmW-1:0] metric,
    input  logic         [ PmBaseW-1:0]           base,
    input  logic         [ListSize-1:0][CrcW-1:0] syndrome,
    input  store_t       [ListSize-1:0]           store,
    // SEARCH CONTROLLER
    output logic                                  full,
    input  logic                                  ready,
    output logic                                  valid,
    output core_result_t                          result
);

  logic [AW-1:0] a;

  always_ff @(posedge clk) begin
    if (start) a <= start_a;
  end

  // FORMAT
  // Payload bit a_p is kept at A - 1 - p and CRC bit p_i at CrcBase + i, so the
  // result takes the payload reversed and shifted down and the CRC bits
  // shifted up to A.
  core_result_t data;

  always_comb begin
    data.entry = latch_entry;
    data.generation = latch_generation;
    data.failed = failed;
    data.cycles = latch_cycles;
    for (int path = 0; path < ListSize; path++) begin
      logic [PmBaseW:0] full_metric;
      logic [ KMax-1:0] reversed;
      logic [ KMax-1:0] payload;
      logic [ KMax-1:0] crc_bits;
      full_metric = {1'b0, base} + (PmBaseW + 1)'(metric[path]);
      data.metric[path] = full_metric[PmBaseW] ? '1 : full_metric[PmBaseW-1:0];
      data.syndrome[path] = syndrome[path];
      reversed = '0;
      for (int z = 0; z < CrcBase; z++) reversed[CrcBase-1-z] = store[path][z];
      payload = reversed >> (KW'(CrcBase) - KW'(a));
      for (int position = 0; position < KMax; position++) begin
        if (position >= int'(a)) payload[position] = 1'b0;
      end
      crc_bits = KMax'(store[path][StoreW-1:CrcBase]) << a;
      data.bits[path] = payload | crc_bits;
    end
  end

  // REGISTER
  // Valid comes straight from the flop that the reset clears. The search
  // controller is in reset in the same cycles, so it takes no result in the
  // first reset cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full <= 1'b0;
    end else if (latch) begin
      full <= 1'b1;
    end else if (ready) begin
      full <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (latch) result <= data;
  end

  assign valid = full;

endmodule
