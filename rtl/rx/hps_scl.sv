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
  node_t node_out;
  logic table_ready;
  window_t window;
  logic split_done;
  logic dead;
  logic drop;
  logic seq_running;
  logic [ListSize-1:0] failed;
  store_t [ListSize-1:0] store;
  logic store_change;
  logic [ListSize-1:0][CrcW-1:0] syndrome;
  logic crc_settling;

  // Every path failed: the decode ends at once and the pipelines are dropped.
  assign dead = seq_running && &failed;
  assign drop = flush || dead;

  hps_scl_nodes u_nodes (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .flush     (drop),
      .info      (start_cmd.cons.info),
      .n_log2    (start_cmd.cons.n_log2),
      .pop       (node_pop),
      .head      (node_head),
      .head_valid(node_valid)
  );

  // SEQUENCER AND STEP PIPELINE
  // A step is read in stage 1, crossed to the paths in stage 2, and computed
  // and stored in stage 3. Stage 4 holds the result register and the first
  // half of the row sums, stage 5 the row sums, and stage 6 adds the Rate-0
  // penalty or offers the REP candidates.
  logic [NLog2W-1:0] n_log2;
  step_t step_read;
  step_t step_cross;
  step_t step_compute;
  step_t step_output;
  step_t step_sum;
  step_t step_penalty;
  combine_t combine;
  logic seq_done;

  always_ff @(posedge clk) begin
    if (start) n_log2 <= start_cmd.cons.n_log2;
  end

  hps_scl_seq u_seq (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .flush      (flush),
      .n_log2     (n_log2),
      .node_head  (node_head),
      .node_valid (node_valid),
      .node_pop   (node_pop),
      .table_ready(table_ready),
      .split_done (split_done),
      .dead       (dead),
      .step       (step_read),
      .node_out   (node_out),
      .combine    (combine),
      .done       (seq_done),
      .running    (seq_running)
  );

  hps_scl_crc u_crc (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .flush       (drop),
      .a           (start_cmd.a),
      .k           (start_cmd.a + KW'(CrcW)),
      .table_ready (table_ready),
      .window_load (step_read.valid && step_read.sink != SinkStore),
      .node        (node_out),
      .window      (window),
      .store       (store),
      .store_change(store_change),
      .syndrome    (syndrome),
      .settling    (crc_settling)
  );

  always_ff @(posedge clk) begin
    step_cross   <= step_read;
    step_compute <= step_cross;
    step_output  <= step_compute;
    step_sum     <= step_output;
    step_penalty <= step_sum;
    if (!rst_n || drop) begin
      step_cross.valid   <= 1'b0;
      step_compute.valid <= 1'b0;
      step_output.valid  <= 1'b0;
      step_sum.valid     <= 1'b0;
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
  logic [ListSize-1:0][MagW-1:0] leaf_penalty;
  ps_row_t [ListSize-1:0] beta_q;
  logic [ListSize-1:0][PenaltyW-1:0] zero_sum;
  logic [ListSize-1:0][PenaltyW-1:0] one_sum;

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
        .clk           (clk),
        .step_compute  (step_compute),
        .step_output   (step_output),
        .operand_a     (operand_a[path]),
        .operand_b     (operand_b[path]),
        .beta          (beta_q[path]),
        .result        (pe_result[path]),
        .result_q      (pe_result_q[path]),
        .leaf_penalty_q(leaf_penalty[path]),
        .zero_sum_q    (zero_sum[path]),
        .one_sum_q     (one_sum[path])
    );
  end

  // PARTIAL SUMS
  logic [ListSize-1:0][LaneNum-1:0] node_bits;
  logic [ListSize-1:0][  BetaW-1:0] combine_beta;

  always_comb begin
    for (int path = 0; path < ListSize; path++) begin
      combine_beta[path] = combine.decided ? BetaW'(node_bits[path]) : '0;
    end
  end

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
  logic [CandNum-1:0][PenaltyW-1:0] cand_penalty;
  logic sel_valid;
  logic [ListSize-1:0] sel_live;
  logic [ListSize-1:0][CandW-1:0] sel_index;
  logic [ListSize-1:0][PmW-1:0] sel_metric;
  logic [ListSize-1:0][PmW-1:0] metric;
  logic [PmBaseW-1:0] base;
  logic fork_busy;
  stop_cfg_t stop_cfg;

  always_ff @(posedge clk) begin
    if (start) stop_cfg <= start_cmd.stop;
  end

  hps_scl_path u_path (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .drop         (drop),
      .stop_cfg     (stop_cfg),
      .llr_own_valid(step_compute.valid),
      .llr_own_stage(step_compute.stage),
      .ps_own_valid (combine.valid),
      .ps_own_stage (combine.high),
      .step_output  (step_output),
      .step_sum     (step_sum),
      .step_penalty (step_penalty),
      .node         (node_out),
      .alpha        (pe_result_q),
      .leaf_penalty (leaf_penalty),
      .zero_sum     (zero_sum),
      .one_sum      (one_sum),
      .window       (window),
      .syndrome     (syndrome),
      .cand_valid   (cand_valid),
      .cand_live    (cand_live),
      .cand_metric  (cand_metric),
      .cand_penalty (cand_penalty),
      .sel_valid    (sel_valid),
      .sel_live     (sel_live),
      .sel_index    (sel_index),
      .sel_metric   (sel_metric),
      .split_done   (split_done),
      .fork_busy    (fork_busy),
      .llr_ptr      (llr_ptr),
      .ps_ptr       (ps_ptr),
      .failed       (failed),
      .metric       (metric),
      .base         (base),
      .store        (store),
      .store_change (store_change),
      .node_bits    (node_bits)
  );

  hps_sort u_sort (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (drop || start),
      .in_valid  (cand_valid),
      .in_live   (cand_live),
      .in_metric (cand_metric),
      .in_base   (metric),
      .in_penalty(cand_penalty),
      .out_valid (sel_valid),
      .out_live  (sel_live),
      .out_index (sel_index),
      .out_metric(sel_metric)
  );

  // COMPLETION
  // A normal end waits for the last penalty, selection, fork check and
  // syndrome. An early end is complete in the cycle it is seen.
  logic pipe_busy;

  assign pipe_busy = step_read.valid || step_cross.valid || step_compute.valid
                     || step_output.valid || step_sum.valid || step_penalty.valid
                     || combine.valid || fork_busy || crc_settling;
  assign complete = (seq_done && !pipe_busy) || dead;

  // RESULT
  // Payload bit a_p is kept at A - 1 - p and CRC bit p_i at CrcBase + i, so the
  // result takes the payload reversed and shifted down and the CRC bits
  // shifted up to A.
  core_result_t latch_data;
  logic [AW-1:0] a_q;

  always_ff @(posedge clk) begin
    if (start) a_q <= start_cmd.a;
  end

  always_comb begin
    latch_data.entry = latch_entry;
    latch_data.generation = latch_generation;
    latch_data.failed = failed;
    latch_data.cycles = latch_cycles;
    for (int path = 0; path < ListSize; path++) begin
      logic [PmBaseW:0] full_metric;
      logic [ KMax-1:0] reversed;
      logic [ KMax-1:0] payload;
      logic [ KMax-1:0] crc_bits;
      full_metric = {1'b0, base} + (PmBaseW + 1)'(metric[path]);
      latch_data.metric[path] = full_metric[PmBaseW] ? '1 : full_metric[PmBaseW-1:0];
      latch_data.syndrome[path] = syndrome[path];
      reversed = '0;
      for (int z = 0; z < CrcBase; z++) reversed[CrcBase-1-z] = store[path][z];
      payload = reversed >> (KW'(CrcBase) - KW'(a_q));
      for (int position = 0; position < KMax; position++) begin
        if (position >= int'(a_q)) payload[position] = 1'b0;
      end
      crc_bits = KMax'(store[path][StoreW-1:CrcBase]) << a_q;
      latch_data.bits[path] = payload | crc_bits;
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
