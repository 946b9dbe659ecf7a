// The steps of hps_scl_seq as the miter of the LLR arrays takes them: every
// issued step obeys step_ok, and the cross, compute and output stages copy
// the stage before, with the valid bit cleared by a reset, flush or dead
// decode. Inputs are free but for the rules of the node list: N is 32 to
// 1,024, and a node of stage s at leaf i is a subtree of the tree, so i is a
// multiple of 2^s.
module hps_scl_seq_step_check
  import hps_pkg::*;
  import hps_scl_pkg::*;
  import hps_scl_step_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  start,
    input logic                  flush,
    input logic                  dead,
    input logic     [NLog2W-1:0] start_n_log2,
    input node_t                 node_head,
    input logic                  node_valid,
    input logic                  table_ready,
    input logic                  split_done
);

  logic node_pop;
  step_t step_read;
  step_t step_cross;
  step_t step_compute;
  step_t step_output;
  step_t step_sum;
  step_t step_penalty;
  node_t node_out;
  combine_t combine;
  logic busy;
  logic done;
  logic running;

  hps_scl_seq u_seq (
      .clk, .rst_n, .start, .flush, .start_n_log2, .node_head, .node_valid, .node_pop,
      .table_ready, .split_done, .dead, .step_read, .step_cross, .step_compute, .step_output,
      .step_sum, .step_penalty, .node_out, .combine, .busy, .done, .running
  );

  // RESET AT THE START
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  always_comb if (first) assume (!rst_n);

  // NODE LIST
  // A node offered in the cycle of a start is not issued, because the
  // sequencer then goes to SeqWait and takes the head again.
  always_comb begin
    if (start) assume (start_n_log2 >= NLog2W'(5) && start_n_log2 <= NLog2W'(NLog2Max));
    if (node_valid && !start) begin
      assume (node_head.stage <= u_seq.n_log2);
      if (node_head.leaf != '0) assume (node_head.stage <= trailing_zeros(LeafW'(node_head.leaf)));
    end
  end

  // PIPELINE REFERENCE
  step_t read_q;
  step_t cross_q;
  step_t compute_q;
  logic clear_q;

  always_ff @(posedge clk) begin
    read_q <= step_read;
    cross_q <= step_cross;
    compute_q <= step_compute;
    clear_q <= !rst_n || flush || dead;
  end

  function automatic step_t next_stage(input step_t earlier, input logic clear);
    step_t later;
    later = earlier;
    if (clear) later.valid = 1'b0;
    return later;
  endfunction

  // LEMMAS
  // The sequencer's states, by their codes
  localparam logic [2:0] SeqIdle = 3'd0;
  localparam logic [2:0] SeqRun = 3'd2;
  localparam logic [2:0] SeqGap = 3'd3;
  localparam logic [2:0] SeqDone = 3'd7;

  logic decoding;
  logic walking;

  assign decoding = u_seq.state != SeqIdle && u_seq.state != SeqDone;
  assign walking = u_seq.state == SeqRun || u_seq.state == SeqGap;

  always_comb begin
    if (!first) begin
      l_n : assert (!decoding || (u_seq.n_log2 >= NLog2W'(5)
                                  && u_seq.n_log2 <= NLog2W'(NLog2Max)));
      l_stage : assert (!walking || (u_seq.current.stage <= u_seq.stage
                                     && u_seq.stage <= StageW'(NLog2Max)));
      l_bypass : assert (!walking || u_seq.src != SrcBypass || u_seq.stage < StageW'(LaneLog2));
    end
  end

  // PROPERTIES
  always_comb begin
    if (!first) begin
      a_issue : assert (step_ok(step_read));
      a_cross : assert (step_cross == next_stage(read_q, clear_q));
      a_compute : assert (step_compute == next_stage(cross_q, clear_q));
      a_output : assert (step_output == next_stage(compute_q, clear_q));
    end
  end

endmodule
