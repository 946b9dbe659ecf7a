// Least reliable positions of one path's node inputs, by magnitude and then lane.
module hps_scl_order
  import hps_pkg::*;
  import hps_scl_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 in_valid,
    input  llr_row_t                             alpha,
    input  logic     [ StageW-1:0]               stage,
    output logic     [LaneNum-1:0]               hard,
    output logic                                 parity,
    output logic     [ForkNum-1:0][LaneLog2-1:0] position,
    output logic     [ForkNum-1:0][    MagW-1:0] magnitude
);

  localparam int unsigned KeyW = MagW + 1;
  localparam int unsigned PairNum = LaneNum * (LaneNum - 1) / 2;

  function automatic int pair_index(input int first, input int second);
    return first * (2 * LaneNum - first - 1) / 2 + (second - first - 1);
  endfunction

  // COMPARE
  // Lanes outside the node get the top key bit, so they rank last. ahead holds
  // lane i before lane j for i < j, and the other order is its complement.
  logic [LaneNum-1:0][KeyW-1:0] key;
  logic [LaneNum-1:0] hard_in;

  always_comb begin
    for (int lane = 0; lane < LaneNum; lane++) begin
      logic [LlrW-1:0] value;
      logic in_node;
      value = alpha[lane];
      in_node = stage >= StageW'(LaneLog2) || lane < (1 << stage);
      key[lane] = {!in_node, value[LlrW-1] ? MagW'(-value) : value[MagW-1:0]};
      hard_in[lane] = in_node && value[LlrW-1];
    end
  end

  logic [PairNum-1:0] ahead;
  logic [LaneNum-1:0][MagW-1:0] compare_magnitude;
  logic [LaneNum-1:0] compare_hard;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int first = 0; first < LaneNum; first++) begin
        for (int second = first + 1; second < LaneNum; second++) begin
          ahead[pair_index(first, second)] <= key[first] <= key[second];
        end
        compare_magnitude[first] <= key[first][MagW-1:0];
      end
      compare_hard <= hard_in;
    end
  end

  // RANK COUNT
  logic [LaneNum-1:0][LaneLog2-1:0] rank;
  logic [LaneNum-1:0] rank_small;  // rank below ForkNum
  logic [LaneNum-1:0][MagW-1:0] rank_magnitude;
  logic [LaneNum-1:0] rank_hard;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LaneNum; lane++) begin
      logic [LaneLog2:0] count;
      count = '0;
      for (int other = 0; other < LaneNum; other++) begin
        if (other < lane) count = count + (LaneLog2 + 1)'(ahead[pair_index(other, lane)]);
        else if (other > lane) count = count + (LaneLog2 + 1)'(!ahead[pair_index(lane, other)]);
      end
      rank[lane] <= count[LaneLog2-1:0];
      rank_small[lane] <= count < (LaneLog2 + 1)'(ForkNum);
    end
    rank_magnitude <= compare_magnitude;
    rank_hard <= compare_hard;
  end

  // SELECT
  always_ff @(posedge clk) begin
    for (int order = 0; order < ForkNum; order++) begin
      logic [LaneLog2-1:0] lane_sel;
      logic [MagW-1:0] magnitude_sel;
      lane_sel = '0;
      magnitude_sel = '0;
      for (int lane = 0; lane < LaneNum; lane++) begin
        if (rank_small[lane] && rank[lane][ForkW-1:0] == ForkW'(order)) begin
          lane_sel = lane_sel | LaneLog2'(lane);
          magnitude_sel = magnitude_sel | rank_magnitude[lane];
        end
      end
      position[order]  <= lane_sel;
      magnitude[order] <= magnitude_sel;
    end
    hard   <= rank_hard;
    parity <= ^rank_hard;
  end

endmodule
