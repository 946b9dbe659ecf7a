// Path state of the list: metrics, pointer rows, decided bits and CRC accumulators.
module hps_scl_path
  import hps_pkg::*;
  import hps_scl_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   start,
    // OWN ARRAY WRITES
    input  logic                                   llr_own_valid,
    input  logic      [  StageW-1:0]               llr_own_stage,
    input  logic                                   ps_own_valid,
    input  logic      [  StageW-1:0]               ps_own_stage,
    // RATE-0 PENALTY
    input  logic                                   penalty_valid,
    input  logic      [ListSize-1:0][PenaltyW-1:0] penalty,
    // SPLIT
    input  logic                                   leaf_valid,
    input  logic      [ListSize-1:0][    LlrW-1:0] alpha,
    input  info_bit_t                              info,
    input  logic      [    CrcW-1:0]               crc_const,
    output logic                                   cand_valid,
    output logic      [ CandNum-1:0]               cand_live,
    output logic      [ CandNum-1:0][     PmW-1:0] cand_metric,
    input  logic                                   sel_valid,
    input  logic      [ListSize-1:0]               sel_live,
    input  logic      [ListSize-1:0][   CandW-1:0] sel_index,
    input  logic      [ListSize-1:0][     PmW-1:0] sel_metric,
    output logic                                   split_done,
    output logic                                   all_failed,
    // STATE
    output ptr_row_t  [ListSize-1:0]               llr_ptr,
    output ptr_row_t  [ListSize-1:0]               ps_ptr,
    output logic      [ListSize-1:0]               failed,
    output logic      [ListSize-1:0][     PmW-1:0] metric,
    output logic      [ PmBaseW-1:0]               base,
    output logic      [ListSize-1:0][    KMax-1:0] bits,
    output logic      [ListSize-1:0][    CrcW-1:0] acc,
    output logic      [ListSize-1:0][   BetaW-1:0] node_beta
);

  localparam logic [PmW-1:0] PmMax = '1;
  localparam logic [PmBaseW-1:0] BaseMax = '1;

  function automatic ptr_row_t own_row(input logic [PathW-1:0] path);
    ptr_row_t row;
    for (int stage = 0; stage < StageNum; stage++) row[stage] = path;
    return row;
  endfunction

  // CANDIDATES
  // A path offers 2l for bit 0 and 2l + 1 for bit 1. At an unmasked CRC bit
  // only the candidate that matches the path's own check value is live.
  logic [ListSize-1:0] check_value;

  always_comb begin
    for (int path = 0; path < ListSize; path++) begin
      logic [LlrW-1:0] magnitude;
      logic [PmW:0] penalized;
      logic [PmW-1:0] penalized_sat;
      logic hard;

      check_value[path] = acc[path][CrcW-1-int'(info.index)] ^ crc_const[CrcW-1-int'(info.index)];
      hard = alpha[path][LlrW-1];
      magnitude = hard ? -alpha[path] : alpha[path];
      penalized = {1'b0, metric[path]} + (PmW + 1)'(magnitude);
      penalized_sat = penalized[PmW] ? PmMax : penalized[PmW-1:0];

      cand_metric[2*path] = hard ? penalized_sat : metric[path];
      cand_metric[2*path+1] = hard ? metric[path] : penalized_sat;
      cand_live[2*path] = !failed[path] && !(info.unmasked && check_value[path]);
      cand_live[2*path+1] = !failed[path] && !(info.unmasked && !check_value[path]);
    end
  end

  assign cand_valid = leaf_valid;

  // SELECTION
  logic [ListSize-1:0][PathW-1:0] parent;
  logic [ListSize-1:0] choice;
  logic [PmW-1:0] metric_min;
  logic [PmBaseW:0] base_sum;

  always_comb begin
    for (int rank = 0; rank < ListSize; rank++) begin
      parent[rank] = sel_index[rank][CandW-1:1];
      choice[rank] = sel_index[rank][0];
    end
    metric_min = sel_live[0] ? sel_metric[0] : '0;
    base_sum   = {1'b0, base} + (PmBaseW + 1)'(metric_min);
  end

  assign split_done = sel_valid;
  assign all_failed = sel_valid && !sel_live[0];

  // CONTROL STATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failed <= '1;
      metric <= '0;
      base   <= '0;
      for (int path = 0; path < ListSize; path++) begin
        llr_ptr[path] <= own_row(PathW'(path));
        ps_ptr[path]  <= own_row(PathW'(path));
      end
    end else if (start) begin
      failed <= {{(ListSize - 1) {1'b1}}, 1'b0};
      metric <= '0;
      base   <= '0;
      for (int path = 0; path < ListSize; path++) begin
        llr_ptr[path] <= own_row(PathW'(path));
        ps_ptr[path]  <= own_row(PathW'(path));
      end
    end else if (sel_valid) begin
      for (int rank = 0; rank < ListSize; rank++) begin
        failed[rank]  <= !sel_live[rank];
        metric[rank]  <= sel_metric[rank] - metric_min;
        llr_ptr[rank] <= llr_ptr[parent[rank]];
        ps_ptr[rank]  <= ps_ptr[parent[rank]];
      end
      base <= base_sum[PmBaseW] ? BaseMax : base_sum[PmBaseW-1:0];
    end else begin
      for (int path = 0; path < ListSize; path++) begin
        if (llr_own_valid) llr_ptr[path][llr_own_stage] <= PathW'(path);
        if (ps_own_valid) ps_ptr[path][ps_own_stage] <= PathW'(path);
        if (penalty_valid && !failed[path]) begin
          logic [PmW+PenaltyW-1:0] sum;
          sum = (PmW + PenaltyW)'(metric[path]) + (PmW + PenaltyW)'(penalty[path]);
          metric[path] <= (sum > (PmW + PenaltyW)'(PmMax)) ? PmMax : sum[PmW-1:0];
        end
      end
    end
  end

  // DECIDED BITS AND CRC ACCUMULATORS
  always_ff @(posedge clk) begin
    if (start) begin
      bits <= '0;
      acc <= '0;
      node_beta <= '0;
    end else if (sel_valid) begin
      for (int rank = 0; rank < ListSize; rank++) begin
        logic [KMax-1:0] updated;
        updated = bits[parent[rank]];
        updated[info.pos] = choice[rank];
        bits[rank] <= updated;
        acc[rank] <= acc[parent[rank]] ^ (choice[rank] ? info.column : '0);
        node_beta[rank] <= BetaW'(choice[rank]);
      end
    end
  end

endmodule
