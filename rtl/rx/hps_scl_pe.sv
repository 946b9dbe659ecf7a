// Thirty-two min-sum f and g elements of one path with the lane routing of small stages.
module hps_scl_pe
  import hps_pkg::*;
  import hps_scl_pkg::*;
(
    input  logic                    clk,
    // Each stage reads only the step fields it needs.
    /* verilator lint_off UNUSEDSIGNAL */
    input  step_t                   step_compute,
    input  step_t                   step_output,
    /* verilator lint_on UNUSEDSIGNAL */
    input  llr_row_t                operand_a,
    input  llr_row_t                operand_b,
    input  ps_row_t                 beta,
    output llr_row_t                result,
    output llr_row_t                result_q,
    output logic     [    MagW-1:0] leaf_penalty_q,
    output logic     [PenaltyW-1:0] zero_sum_q,
    output logic     [PenaltyW-1:0] one_sum_q
);

  localparam logic signed [LlrW:0] LlrMax = (LlrW + 1)'(2 ** (LlrW - 1) - 1);

  function automatic logic [LlrW-1:0] f_op(input logic [LlrW-1:0] a, input logic [LlrW-1:0] b);
    logic [LlrW-1:0] mag_a;
    logic [LlrW-1:0] mag_b;
    logic [LlrW-1:0] mag;
    mag_a = a[LlrW-1] ? -a : a;
    mag_b = b[LlrW-1] ? -b : b;
    mag   = (mag_a < mag_b) ? mag_a : mag_b;
    return (a[LlrW-1] ^ b[LlrW-1]) ? -mag : mag;
  endfunction

  function automatic logic [LlrW-1:0] g_op(input logic [LlrW-1:0] a, input logic [LlrW-1:0] b,
                                           input logic u);
    logic signed [LlrW:0] sum;
    sum = u ? ($signed({b[LlrW-1], b}) - $signed({a[LlrW-1], a})) :
        ($signed({b[LlrW-1], b}) + $signed({a[LlrW-1], a}));
    if (sum > LlrMax) sum = LlrMax;
    else if (sum < -LlrMax) sum = -LlrMax;
    return sum[LlrW-1:0];
  endfunction

  // LANE ROUTING
  // Stages of 32 outputs and more take a and b from two source rows. Smaller
  // stages find both halves of their parent in one row, which is the array row
  // or, in a descent, the previous result of this path.
  llr_row_t source;
  llr_row_t lane_a;
  llr_row_t lane_b;

  assign source = (step_compute.src == SrcBypass) ? result_q : operand_a;

  always_comb begin
    lane_a = source;
    lane_b = operand_b;
    if (step_compute.stage < StageW'(LaneLog2)) begin
      lane_b = '0;
      for (int lane = 0; lane < LaneNum; lane++) begin
        for (int stage = 0; stage < LaneLog2; stage++) begin
          if (step_compute.stage == StageW'(stage) && lane + (1 << stage) < LaneNum) begin
            lane_b[lane] = source[lane+(1<<stage)];
          end
        end
      end
    end
  end

  // F AND G
  always_comb begin
    for (int lane = 0; lane < LaneNum; lane++) begin
      if (step_compute.src == SrcRoot) result[lane] = lane_a[lane];
      else if (step_compute.g) result[lane] = g_op(lane_a[lane], lane_b[lane], beta[lane]);
      else result[lane] = f_op(lane_a[lane], lane_b[lane]);
    end
  end

  // The leaf penalty is formed before the register, so the leaf candidates
  // of hps_scl_path start from a register and not from a negation. The lanes
  // of the node are registered beside the result, to keep the stage decode
  // off the one-cycle row sums.
  logic [MagW-1:0] leaf_penalty;
  logic [LaneNum-1:0] in_node;
  logic [LaneNum-1:0] in_node_q;

  assign leaf_penalty = result[0][LlrW-1] ? MagW'(-result[0]) : result[0][MagW-1:0];

  always_comb begin
    for (int lane = 0; lane < LaneNum; lane++) begin
      in_node[lane] = step_compute.stage >= StageW'(LaneLog2) || lane < (1 << step_compute.stage);
    end
  end

  always_ff @(posedge clk) begin
    if (step_compute.valid) begin
      result_q <= result;
      leaf_penalty_q <= leaf_penalty;
      in_node_q <= in_node;
    end
  end

  // ROW SUMS
  // zero_sum is the sum of -alpha over alpha < 0, the Rate-0 penalty and the
  // all-zero REP candidate. one_sum is the sum of alpha over alpha > 0. Both
  // are registered one cycle after the result, so that a Rate-0 node's
  // metrics can be normalised before the next node reads them. A negative
  // lane adds -alpha as its complement and a carry, so that each sum is one
  // adder tree over masked terms, with no negation after it.
  logic [PenaltyW-1:0] zero_total;
  logic [PenaltyW-1:0] one_total;

  always_comb begin
    zero_total = '0;
    one_total = '0;
    for (int lane = 0; lane < LaneNum; lane++) begin
      logic [LlrW-1:0] value;
      logic [MagW-1:0] complement;
      logic negative;
      logic positive;
      value = result_q[lane];
      complement = ~value[MagW-1:0];
      negative = in_node_q[lane] && value[LlrW-1];
      positive = in_node_q[lane] && !value[LlrW-1];
      zero_total = zero_total + PenaltyW'(negative ? complement : '0) + PenaltyW'(negative);
      one_total = one_total + PenaltyW'(positive ? value[MagW-1:0] : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (step_output.valid && (step_output.sink == SinkRate0 || step_output.sink == SinkRep)) begin
      zero_sum_q <= zero_total;
      one_sum_q  <= one_total;
    end
  end

endmodule
