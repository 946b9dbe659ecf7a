// Two copies of hps_scl_pe whose operand registers may differ where the
// step does not read them (reads_a and reads_b). The second copy takes the
// free other_a and other_b there, which covers every such pair of operands
// and keeps the solver from a conditional equality. Every output that leaves
// the unit must match: the result in a valid compute step, in which it is
// written to the arrays and registered, and the registered outputs always.
module hps_scl_pe_miter
  import hps_pkg::*;
  import hps_scl_pkg::*;
  import hps_scl_step_pkg::*;
(
    input logic     clk,
    input step_t    step_compute,
    input step_t    step_output,
    input llr_row_t operand_a,
    input llr_row_t operand_b,
    input llr_row_t other_a,
    input llr_row_t other_b,
    input ps_row_t  beta
);

  llr_row_t operand_a_gate;
  llr_row_t operand_b_gate;

  assign operand_a_gate = reads_a(step_compute) ? operand_a : other_a;
  assign operand_b_gate = reads_b(step_compute) ? operand_b : other_b;

  typedef struct packed {
    llr_row_t            result_q;
    logic [MagW-1:0]     leaf_penalty_q;
    logic [PenaltyW-1:0] zero_sum_q;
    logic [PenaltyW-1:0] one_sum_q;
  } pe_out_t;

  llr_row_t result_gold;
  llr_row_t result_gate;
  pe_out_t  out_gold;
  pe_out_t  out_gate;

  hps_scl_pe gold (
      .clk, .step_compute, .step_output,
      .operand_a,
      .operand_b,
      .beta,
      .result        (result_gold),
      .result_q      (out_gold.result_q),
      .leaf_penalty_q(out_gold.leaf_penalty_q),
      .zero_sum_q    (out_gold.zero_sum_q),
      .one_sum_q     (out_gold.one_sum_q)
  );

  hps_scl_pe gate (
      .clk, .step_compute, .step_output,
      .operand_a     (operand_a_gate),
      .operand_b     (operand_b_gate),
      .beta,
      .result        (result_gate),
      .result_q      (out_gate.result_q),
      .leaf_penalty_q(out_gate.leaf_penalty_q),
      .zero_sum_q    (out_gate.zero_sum_q),
      .one_sum_q     (out_gate.one_sum_q)
  );

  // CHECKS
  logic same_state;
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  assign same_state = out_gold == out_gate && gold.in_node_q == gate.in_node_q;

  always_comb begin
    assume (step_ok(step_compute));
    if (first) assume (same_state);
    a_state : assert (same_state);
    if (step_compute.valid) a_result : assert (result_gold == result_gate);
  end

endmodule
