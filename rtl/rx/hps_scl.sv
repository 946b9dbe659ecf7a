// SC list decoder core: eight paths by 32 min-sum elements with lazy copy of LLRs and partial sums.
module hps_scl
  import hps_pkg::*;
  import hps_scl_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
          hps_slot_if.sink          slot_bus,
          hps_chbuf_if.core         chbuf,
          hps_dec_cmd_if.sink       cmd,
          hps_core_result_if.source result
);

  // CONTROL
  logic spare_half;
  logic active_half;
  logic start;
  // The datapath takes A and the construction, the control keeps the rest.
  /* verilator lint_off UNUSEDSIGNAL */
  dec_cmd_t start_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic flush;
  logic complete;
  logic result_full;
  logic latch;
  logic [DecIdxW-1:0] latch_entry;
  logic latch_generation;
  logic [CycleW-1:0] latch_cycles;

  hps_scl_ctrl u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .kill            (slot_bus.kill),
      .cmd_valid       (cmd.valid),
      .cmd             (cmd.cmd),
      .cmd_ready       (cmd.ready),
      .spare_free      (chbuf.spare_free),
      .spare_half      (spare_half),
      .active_half     (active_half),
      .start           (start),
      .start_cmd       (start_cmd),
      .flush           (flush),
      .complete        (complete),
      .result_full     (result_full),
      .result_release  (result.ready),
      .latch           (latch),
      .latch_entry     (latch_entry),
      .latch_generation(latch_generation),
      .latch_cycles    (latch_cycles)
  );

  // CHANNEL MEMORY
  logic [RowW-1:0] chan_row_a;
  logic [RowW-1:0] chan_row_b;
  llr_row_t chan_data_a;
  llr_row_t chan_data_b;

  hps_scl_chmem u_chmem (
      .clk      (clk),
      .wr_half  (spare_half),
      .wr_en    (chbuf.wr_en),
      .wr_mask  (chbuf.wr_mask),
      .wr_addr  (chbuf.wr_addr),
      .wr_data  (chbuf.wr_data),
      .rd_half  (active_half),
      .rd_row_a (chan_row_a),
      .rd_row_b (chan_row_b),
      .rd_data_a(chan_data_a),
      .rd_data_b(chan_data_b)
  );

  // NODE LIST AND CRC ORDER
  node_t node_head;
  logic node_valid;
  logic node_pop;
  info_bit_t info;
  logic [1:0] info_count;
  logic [CrcW-1:0] crc_const;
  logic split_done;
  logic all_failed;

  hps_scl_nodes u_nodes (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .flush     (flush),
      .info      (start_cmd.cons.info),
      .n_log2    (start_cmd.cons.n_log2),
      .pop       (node_pop),
      .head      (node_head),
      .head_valid(node_valid)
  );

  hps_scl_crc u_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .flush    (flush),
      .a        (start_cmd.a),
      .k        (start_cmd.a + KW'(CrcW)),
      .pop      (split_done),
      .head     (info),
      .filled   (info_count),
      .crc_const(crc_const)
  );

  // SEQUENCER AND STEP PIPELINE
  // A step is read in stage 1, crossed to the paths in stage 2, and computed
  // and stored in stage 3. Stage 4 holds the result register and stage 5 adds
  // the Rate-0 penalty.
  logic [NLog2W-1:0] n_log2;
  step_t step_read;
  step_t step_cross;
  step_t step_compute;
  step_t step_output;
  // Each stage reads only the step fields it needs.
  /* verilator lint_off UNUSEDSIGNAL */
  step_t step_penalty;
  /* verilator lint_on UNUSEDSIGNAL */
  combine_t combine;
  logic seq_done;

  always_ff @(posedge clk) begin
    if (start) n_log2 <= start_cmd.cons.n_log2;
  end

  hps_scl_seq u_seq (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .flush     (flush),
      .n_log2    (n_log2),
      .node_head (node_head),
      .node_valid(node_valid),
      .node_pop  (node_pop),
      .info_count(info_count),
      .split_done(split_done),
      .all_failed(all_failed),
      .step      (step_read),
      .combine   (combine),
      .done      (seq_done)
  );

  always_ff @(posedge clk) begin
    step_cross   <= step_read;
    step_compute <= step_cross;
    step_output  <= step_compute;
    step_penalty <= step_output;
    if (!rst_n || flush) begin
      step_cross.valid   <= 1'b0;
      step_compute.valid <= 1'b0;
      step_output.valid  <= 1'b0;
      step_penalty.valid <= 1'b0;
    end
  end

  // LLR ARRAYS AND PROCESSING ELEMENTS
  ptr_row_t [ListSize-1:0] llr_ptr;
  ptr_row_t [ListSize-1:0] ps_ptr;
  llr_row_t [ListSize-1:0] operand_a;
  llr_row_t [ListSize-1:0] operand_b;
  llr_row_t [ListSize-1:0] pe_result;
  llr_row_t [ListSize-1:0] pe_result_q;
  ps_row_t [ListSize-1:0] beta_q;
  logic [ListSize-1:0][PenaltyW-1:0] penalty_q;
  logic [ListSize-1:0][LlrW-1:0] alpha;

  hps_scl_llr u_llr (
      .clk        (clk),
      .step_read  (step_read),
      .step_cross (step_cross),
      .step_write (step_compute),
      .llr_ptr    (llr_ptr),
      .chan_row_a (chan_row_a),
      .chan_row_b (chan_row_b),
      .chan_data_a(chan_data_a),
      .chan_data_b(chan_data_b),
      .wr_data    (pe_result),
      .operand_a  (operand_a),
      .operand_b  (operand_b)
  );

  for (genvar path = 0; path < ListSize; path++) begin : g_pe
    hps_scl_pe u_pe (
        .clk         (clk),
        .step_compute(step_compute),
        .step_output (step_output),
        .operand_a   (operand_a[path]),
        .operand_b   (operand_b[path]),
        .beta        (beta_q[path]),
        .result      (pe_result[path]),
        .result_q    (pe_result_q[path]),
        .penalty_q   (penalty_q[path])
    );
    assign alpha[path] = pe_result_q[path][0];
  end

  // PARTIAL SUMS
  logic [ListSize-1:0][BetaW-1:0] node_beta;
  logic [ListSize-1:0][BetaW-1:0] combine_beta;

  assign combine_beta = combine.leaf_bit ? node_beta : '0;

  hps_scl_ps u_ps (
      .clk       (clk),
      .step_cross(step_cross),
      .combine   (combine),
      .node_beta (combine_beta),
      .ps_ptr    (ps_ptr),
      .beta_q    (beta_q)
  );

  // PATH STATE AND SORTER
  logic cand_valid;
  logic [CandNum-1:0] cand_live;
  logic [CandNum-1:0][PmW-1:0] cand_metric;
  logic sel_valid;
  logic [ListSize-1:0] sel_live;
  logic [ListSize-1:0][CandW-1:0] sel_index;
  logic [ListSize-1:0][PmW-1:0] sel_metric;
  logic [ListSize-1:0] failed;
  logic [ListSize-1:0][PmW-1:0] metric;
  logic [PmBaseW-1:0] base;
  logic [ListSize-1:0][KMax-1:0] bits;
  logic [ListSize-1:0][CrcW-1:0] acc;

  hps_scl_path u_path (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .llr_own_valid(step_compute.valid),
      .llr_own_stage(step_compute.stage),
      .ps_own_valid (combine.valid),
      .ps_own_stage (combine.high),
      .penalty_valid(step_penalty.valid && step_penalty.sink == SinkRate0),
      .penalty      (penalty_q),
      .leaf_valid   (step_output.valid && step_output.sink == SinkLeaf),
      .alpha        (alpha),
      .info         (info),
      .crc_const    (crc_const),
      .cand_valid   (cand_valid),
      .cand_live    (cand_live),
      .cand_metric  (cand_metric),
      .sel_valid    (sel_valid),
      .sel_live     (sel_live),
      .sel_index    (sel_index),
      .sel_metric   (sel_metric),
      .split_done   (split_done),
      .all_failed   (all_failed),
      .llr_ptr      (llr_ptr),
      .ps_ptr       (ps_ptr),
      .failed       (failed),
      .metric       (metric),
      .base         (base),
      .bits         (bits),
      .acc          (acc),
      .node_beta    (node_beta)
  );

  hps_sort u_sort (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush || start),
      .in_valid  (cand_valid),
      .in_live   (cand_live),
      .in_metric (cand_metric),
      .out_valid (sel_valid),
      .out_live  (sel_live),
      .out_index (sel_index),
      .out_metric(sel_metric)
  );

  // COMPLETION
  logic pipe_busy;

  assign pipe_busy = step_read.valid || step_cross.valid || step_compute.valid
                     || step_output.valid || step_penalty.valid || combine.valid;
  assign complete = seq_done && !pipe_busy;

  // RESULT
  core_result_t latch_data;

  always_comb begin
    latch_data.entry = latch_entry;
    latch_data.generation = latch_generation;
    latch_data.failed = failed;
    latch_data.cycles = latch_cycles;
    for (int path = 0; path < ListSize; path++) begin
      logic [PmBaseW:0] full_metric;
      full_metric = {1'b0, base} + (PmBaseW + 1)'(metric[path]);
      latch_data.metric[path] = full_metric[PmBaseW] ? '1 : full_metric[PmBaseW-1:0];
      latch_data.syndrome[path] = acc[path] ^ crc_const;
      latch_data.bits[path] = bits[path];
    end
  end

  hps_scl_result u_result (
      .clk   (clk),
      .rst_n (rst_n),
      .latch (latch),
      .data  (latch_data),
      .full  (result_full),
      .ready (result.ready),
      .valid (result.valid),
      .result(result.result)
  );

endmodule
