// Metric trace of the decoder core testbench, bound into the path state.
module hps_scl_trace
  import hps_pkg::*;
  import hps_scl_trace_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                start,
    input logic                                cand_valid,
    input logic [ CandNum-1:0]                 cand_live,
    input logic                                sel_valid,
    input logic [ListSize-1:0]                 sel_live,
    input logic [ListSize-1:0][   CandW-1:0]   sel_index,
    input logic [ListSize-1:0][     PmW-1:0]   metric,
    input logic [ PmBaseW-1:0]                 base
);

  logic [CandNum-1:0] offered;
  logic selected;
  split_t pending;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      splits.delete();
      selected <= 1'b0;
    end else begin
      if (selected) begin
        split_t entry;
        entry = pending;
        entry.metric = metric;
        entry.base_after = base;
        splits.push_back(entry);
      end
      selected <= sel_valid;
      if (cand_valid) offered <= cand_live;
      if (sel_valid) begin
        pending.offered <= offered;
        pending.live <= sel_live;
        pending.index <= sel_index;
        pending.metric <= '0;
        pending.base_before <= base;
        pending.base_after <= '0;
      end
    end
  end

endmodule
