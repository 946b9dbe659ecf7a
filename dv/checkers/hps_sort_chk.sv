// Bound checker of the path sorter.
module hps_sort_chk
  import hps_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           flush,
    input logic                           in_valid,
    input logic [ CandNum-1:0]            in_live,
    input logic [ CandNum-1:0][  PmW-1:0] in_metric,
    input logic                           out_valid,
    input logic [ListSize-1:0]            out_live,
    input logic [ListSize-1:0][CandW-1:0] out_index,
    input logic [ListSize-1:0][  PmW-1:0] out_metric
);

  // START OF CHECKING
  // In hps_top the unit reset is a registered copy of the port reset and
  // holds no known value until the port reset has reached it. Its first two
  // values can make a one-cycle pulse, so checking starts after two reset
  // cycles in a row.
  logic reset_prev = 1'b0;
  logic reset_seen = 1'b0;
  logic checking;

  always_ff @(posedge clk) begin
    reset_prev <= !rst_n;
    if (!rst_n && reset_prev) begin
      reset_seen <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen;

  localparam int unsigned Latency = 3;

  // INPUTS AS THEY WERE WHEN THE OUTPUT WAS OFFERED
  logic [Latency-1:0][CandNum-1:0] live_delay;
  logic [Latency-1:0][CandNum-1:0][PmW-1:0] metric_delay;

  always_ff @(posedge clk) begin
    live_delay   <= {live_delay[Latency-2:0], in_live};
    metric_delay <= {metric_delay[Latency-2:0], in_metric};
  end

  logic [CandNum-1:0] live_then;
  logic [CandNum-1:0][PmW-1:0] metric_then;
  logic [CandNum-1:0] selected;
  int live_count;

  always_comb begin
    live_then   = live_delay[Latency-1];
    metric_then = metric_delay[Latency-1];
    live_count  = $countones(live_then);
    if (live_count > ListSize) live_count = ListSize;
    selected = '0;
    for (int rank = 0; rank < ListSize; rank++) begin
      if (out_live[rank]) selected[out_index[rank]] = 1'b1;
    end
  end

  // HANDSHAKE AND LATENCY
  // The flush is part of the sequence, not a disable condition, because a
  // flush in the offer cycle drops the set and simulators read a disable
  // condition at different points of the clock edge.
  a_latency :
  assert property (@(posedge clk) disable iff (!checking)
      in_valid && !flush ##1 !flush [* Latency - 1] |=> out_valid);

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!checking) out_valid |-> $past(in_valid, Latency));

  // SELECTION
  a_count :
  assert property (@(posedge clk) disable iff (!checking) out_valid |-> $countones(
      out_live
  ) == live_count);

  // A live candidate left out ranks behind the last survivor
  for (genvar cand = 0; cand < CandNum; cand++) begin : g_cand
    a_dropped_behind :
    assert property (@(posedge clk) disable iff (!checking)
        out_valid && live_then[cand] && !selected[cand] |->
        out_live[ListSize-1] && (metric_then[cand] > out_metric[ListSize-1]
        || (metric_then[cand] == out_metric[ListSize-1]
            && int'(out_index[ListSize-1]) < cand)));
  end

  for (genvar rank = 0; rank < ListSize; rank++) begin : g_rank
    a_from_input :
    assert property (@(posedge clk) disable iff (!checking)
        out_valid && out_live[rank] |->
        live_then[out_index[rank]] && metric_then[out_index[rank]] == out_metric[rank]);

    if (rank > 0) begin : g_order
      a_live_first :
      assert property (@(posedge clk) disable iff (!checking)
          out_valid && out_live[rank] |-> out_live[rank-1]);

      a_ascending :
      assert property (@(posedge clk) disable iff (!checking)
          out_valid && out_live[rank] |->
          out_metric[rank-1] < out_metric[rank]
          || (out_metric[rank-1] == out_metric[rank] && out_index[rank-1] < out_index[rank]));
    end
  end

endmodule
