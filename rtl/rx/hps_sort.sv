// Pipelined selection of the eight smallest live candidates of sixteen.
module hps_sort
  import hps_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           flush,
    input  logic                           in_valid,
    input  logic [ CandNum-1:0]            in_live,
    input  logic [ CandNum-1:0][  PmW-1:0] in_metric,
    output logic                           out_valid,
    output logic [ListSize-1:0]            out_live,
    output logic [ListSize-1:0][CandW-1:0] out_index,
    output logic [ListSize-1:0][  PmW-1:0] out_metric
);

  localparam int unsigned RankW = CandW;

  // COMPARE MATRIX
  // ahead[i][j] is set when live candidate i ranks before candidate j, by
  // metric and then by index.
  logic compare_valid;
  logic [CandNum-1:0][CandNum-1:0] ahead;
  logic [CandNum-1:0] compare_live;
  logic [CandNum-1:0][PmW-1:0] compare_metric;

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
      for (int i = 0; i < CandNum; i++) begin
        for (int j = 0; j < CandNum; j++) begin
          if (i == j) ahead[i][j] <= 1'b0;
          else if (i < j) ahead[i][j] <= in_live[i] && in_metric[i] <= in_metric[j];
          else ahead[i][j] <= in_live[i] && in_metric[i] < in_metric[j];
        end
      end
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
