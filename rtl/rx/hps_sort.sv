// Pipelined selection of the eight smallest live candidates of sixteen.
module hps_sort
  import hps_pkg::*;
  import hps_scl_pkg::PenaltyW;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              flush,
    input  logic                              in_valid,
    input  logic [ CandNum-1:0]               in_live,
    input  logic [ CandNum-1:0][     PmW-1:0] in_metric,   // saturated sum of the two below
    input  logic [ListSize-1:0][     PmW-1:0] in_base,     // metric of the parent path
    input  logic [ CandNum-1:0][PenaltyW-1:0] in_penalty,
    output logic                              out_valid,
    output logic [ListSize-1:0]               out_live,
    output logic [ListSize-1:0][   CandW-1:0] out_index,
    output logic [ListSize-1:0][     PmW-1:0] out_metric
);

  localparam int unsigned RankW = CandW;

  // COMPARE MATRIX
  // ahead[i][j] is set when live candidate i ranks before candidate j, by
  // metric and then by index.
  //
  // The compare works on the parent metric and the penalty rather than on
  // in_metric, so the candidate add and its saturation stay off this path.
  // Unsaturated sums rank a pair as the saturated ones do unless the later
  // candidate reaches the ceiling, and its saturation flag covers that case.
  localparam int unsigned SumW = ((PmW > PenaltyW) ? PmW : PenaltyW) + 1;
  localparam int unsigned DifferenceW = SumW + 1;
  localparam logic [SumW-1:0] SumCeiling = SumW'({PmW{1'b1}});

  function automatic logic sum_not_after(
      input logic [PmW-1:0] first_base, input logic [PenaltyW-1:0] first_penalty,
      input logic [PmW-1:0] second_base, input logic [PenaltyW-1:0] second_penalty);
    logic [DifferenceW-1:0] difference;
    difference = DifferenceW'(second_base) + DifferenceW'(second_penalty)
                 - DifferenceW'(first_base) - DifferenceW'(first_penalty);
    return !difference[DifferenceW-1];
  endfunction

  logic compare_valid;
  logic [CandNum-1:0][CandNum-1:0] ahead;
  logic [CandNum-1:0] compare_live;
  logic [CandNum-1:0][PmW-1:0] compare_metric;
  logic [CandNum-1:0] saturated;  // sum at or above the metric ceiling
  logic [CandNum-1:0][CandNum-1:0] ahead_next;

  always_comb begin
    for (int cand = 0; cand < CandNum; cand++) begin
      saturated[cand] = SumW'(in_base[cand>>1]) + SumW'(in_penalty[cand]) >= SumCeiling;
    end

    for (int i = 0; i < CandNum; i++) begin
      ahead_next[i][i] = 1'b0;
      for (int j = i + 1; j < CandNum; j++) begin
        logic no_later;  // saturated sum i at most saturated sum j
        if ((i >> 1) == (j >> 1)) no_later = in_penalty[i] <= in_penalty[j];
        else no_later = sum_not_after(in_base[i>>1], in_penalty[i], in_base[j>>1], in_penalty[j]);
        no_later = no_later || saturated[j];
        ahead_next[i][j] = in_live[i] && no_later;
        ahead_next[j][i] = in_live[j] && !no_later;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      compare_valid <= 1'b0;
    end else begin
      compare_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      compare_live   <= in_live;
      compare_metric <= in_metric;
      ahead          <= ahead_next;
    end
  end

  // RANK COUNT
  logic rank_valid;
  logic [CandNum-1:0][RankW-1:0] rank;
  logic [CandNum-1:0] rank_live;
  logic [CandNum-1:0][PmW-1:0] rank_metric;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rank_valid <= 1'b0;
    end else begin
      rank_valid <= compare_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (compare_valid) begin
      rank_live   <= compare_live;
      rank_metric <= compare_metric;
      for (int j = 0; j < CandNum; j++) begin
        logic [RankW-1:0] count;
        count = '0;
        for (int i = 0; i < CandNum; i++) count = count + RankW'(ahead[i][j]);
        rank[j] <= count;
      end
    end
  end

  // SELECT
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= rank_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rank_valid) begin
      for (int position = 0; position < ListSize; position++) begin
        logic live;
        logic [CandW-1:0] index;
        logic [PmW-1:0] value;
        live  = 1'b0;
        index = '0;
        value = '0;
        for (int j = 0; j < CandNum; j++) begin
          if (rank_live[j] && rank[j] == RankW'(position)) begin
            live  = 1'b1;
            index = index | CandW'(j);
            value = value | rank_metric[j];
          end
        end
        out_live[position]   <= live;
        out_index[position]  <= index;
        out_metric[position] <= value;
      end
    end
  end

endmodule
