// Partial-sum arrays of the eight paths with the combine network.
module hps_scl_ps
  import hps_pkg::*;
  import hps_scl_pkg::*;
(
    input  logic                                 clk,
    // Only the stage and row of a step are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  step_t                                step_cross,
    /* verilator lint_on UNUSEDSIGNAL */
    input  combine_t                             combine,
    input  logic     [ListSize-1:0][LaneNum-1:0] node_bits,
    input  ptr_row_t [ListSize-1:0]              ps_ptr,
    output ps_row_t  [ListSize-1:0]              beta_q,
    // LEFT CHILDREN OF ONE PATH, FOR THE RESULT
    input  logic     [   PathW-1:0]              pick_path,
    output logic     [    NMax-2:0]              pick_left
);

  // NODE BETA
  // The path's node bits for a decided node, zero for Rate-0
  logic [ListSize-1:0][BetaW-1:0] node_beta;

  always_comb begin
    for (int path = 0; path < ListSize; path++) begin
      node_beta[path] = combine.decided ? BetaW'(node_bits[path]) : '0;
    end
  end

  // ARRAYS
  // Stage s holds the 2^s partial sums of the last left child at stage s.
  logic [StageNum-1:0][ListSize-1:0][BetaW-1:0] stage_data;
  logic [ListSize-1:0][BetaW-1:0] combined;

  for (genvar stage = 0; stage < StageNum; stage++) begin : g_stage
    localparam int unsigned Width = 1 << stage;

    logic [Width-1:0] mem[ListSize];

    always_ff @(posedge clk) begin
      if (combine.valid && combine.high == StageW'(stage)) begin
        for (int path = 0; path < ListSize; path++) begin
          mem[path] <= combined[path][Width-1:0];
        end
      end
    end

    for (genvar path = 0; path < ListSize; path++) begin : g_path
      assign stage_data[stage][path] = BetaW'(mem[path]);
    end
  end

  // OWN ROW FOR G
  // The left sibling of a g node has been combined into the path's own array,
  // so g never reads through a pointer. A g that issues right behind a
  // selection meets its combine in this cycle and takes it before the write.
  logic bypass;
  ps_row_t [ListSize-1:0] own_row;

  always_comb begin
    bypass = combine.valid && combine.high == step_cross.stage;
    for (int path = 0; path < ListSize; path++) begin
      logic [BetaW/LaneNum-1:0][LaneNum-1:0] rows;
      rows = '0;
      for (int stage = 0; stage < StageNum; stage++) begin
        if (step_cross.stage == StageW'(stage)) rows = stage_data[stage][path];
      end
      if (bypass) rows = combined[path];
      own_row[path] = rows[step_cross.row[RowW-2:0]];
    end
  end

  always_ff @(posedge clk) begin
    if (step_cross.valid && step_cross.g) beta_q <= own_row;
  end

  // PICKED PATH
  // Stage s is placed at bits 2^s - 1 to 2^(s+1) - 2, one cycle after pick_path.
  ptr_row_t pick_ptr;
  logic [NMax-2:0] pick_data;

  assign pick_ptr = ps_ptr[pick_path];

  for (genvar stage = 0; stage < StageNum; stage++) begin : g_pick
    localparam int unsigned Width = 1 << stage;

    assign pick_data[Width-1+:Width] = stage_data[stage][pick_ptr[stage]][Width-1:0];
  end

  always_ff @(posedge clk) begin
    pick_left <= pick_data;
  end

  // COMBINE
  // beta_high[j] = R[j mod 2^low] ^ XOR over low <= s < high with bit s of j
  // clear of L_s[j mod 2^s], where L_s is read through the path's pointer.
  logic [ListSize-1:0][StageNum-1:0][BetaW-1:0] left;

  always_comb begin
    for (int path = 0; path < ListSize; path++) begin
      for (int stage = 0; stage < StageNum; stage++) begin
        left[path][stage] = stage_data[stage][ps_ptr[path][stage]];
      end
    end
  end

  always_comb begin
    for (int path = 0; path < ListSize; path++) begin
      for (int position = 0; position < BetaW; position++) begin
        combined[path][position] = '0;
        for (int stage = 0; stage < StageNum; stage++) begin
          if (combine.low == StageW'(stage)) begin
            combined[path][position] = node_beta[path][position%(1<<stage)];
          end
        end
        for (int stage = 0; stage < StageNum - 1; stage++) begin
          if (StageW'(stage) >= combine.low && StageW'(stage) < combine.high
              && ((position >> stage) & 1) == 0) begin
            combined[path][position] ^= left[path][stage][position%(1<<stage)];
          end
        end
      end
    end
  end

endmodule
