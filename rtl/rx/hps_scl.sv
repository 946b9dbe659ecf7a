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
  // The units take their own fields of the command at the start.
  /* verilator lint_off UNUSEDSIGNAL */
  dec_cmd_t start_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic flush;
  logic dead;
  logic drop;
  logic sort_flush;
  logic seq_running;
  logic seq_done;
  logic seq_busy;
  logic fork_busy;
  logic store_change;
  logic crc_settling;
  logic [ListSize-1:0] failed;
  logic result_full;
  logic settled;
  logic pick_done;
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
      .dead            (dead),
      .drop            (drop),
      .sort_flush      (sort_flush),
      .seq_running     (seq_running),
      .seq_done        (seq_done),
      .seq_busy        (seq_busy),
      .fork_busy       (fork_busy),
      .store_change    (store_change),
      .crc_settling    (crc_settling),
      .failed          (failed),
      .settled         (settled),
      .pick_done       (pick_done),
      .result_full     (result_full),
      .result_release  (result.ready),
      .latch           (latch),
      .latch_entry     (latch_entry),
      .latch_generation(latch_generation),
      .latch_cycles    (latch_cycles)
  );


  // NODE LIST AND CRC ORDER
  node_t node_head;
  logic node_valid;
  logic node_pop;
  node_t node_out;
  logic table_ready;
  window_t window;
  logic split_done;
  store_t [ListSize-1:0] store;
  logic [ListSize-1:0][CrcW-1:0] syndrome;
  logic [NMax-1:0] info_mask;

  hps_scl_nodes u_nodes (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .flush     (drop),
      .info      (start_cmd.cons.info),
      .pc        (start_cmd.cons.pc),
      .n_log2    (start_cmd.cons.n_log2),
      .pop       (node_pop),
      .head      (node_head),
      .head_valid(node_valid),
      .info_mask (info_mask)
  );

  // SEQUENCER AND STEP PIPELINE
  step_t step_read;
  step_t step_cross;
  step_t step_compute;
  step_t step_output;
  step_t step_sum;
  step_t step_penalty;
  combine_t combine;

  hps_scl_seq u_seq (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .flush       (flush),
      .start_n_log2(start_cmd.cons.n_log2),
      .node_head   (node_head),
      .node_valid  (node_valid),
      .node_pop    (node_pop),
      .table_ready (table_ready),
      .split_done  (split_done),
      .dead        (dead),
      .step_read   (step_read),
      .step_cross  (step_cross),
      .step_compute(step_compute),
      .step_output (step_output),
      .step_sum    (step_sum),
      .step_penalty(step_penalty),
      .node_out    (node_out),
      .combine     (combine),
      .busy        (seq_busy),
      .done        (seq_done),
      .running     (seq_running)
  );

  hps_scl_crc u_crc (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .flush       (drop),
      .start_a     (start_cmd.a),
      .start_kind  (start_cmd.kind),
      .table_ready (table_ready),
      .step_read   (step_read),
      .node        (node_out),
      .window      (window),
      .store       (store),
      .store_change(store_change),
      .syndrome    (syndrome),
      .settling    (crc_settling)
  );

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

  // CHANNEL MEMORY
  llr_row_t chan_a;
  llr_row_t chan_b;

  hps_scl_chmem u_chmem (
      .clk          (clk),
      .rst_n        (rst_n),
      .wr_half      (spare_half),
      .clear        (chbuf.clear),
      .wr_en        (chbuf.wr_en),
      .wr_accumulate(chbuf.wr_accumulate),
      .wr_mask      (chbuf.wr_mask),
      .wr_addr      (chbuf.wr_addr),
      .wr_data      (chbuf.wr_data),
      .rd_half      (active_half),
      .step_read    (step_read),
      .rd_data_a    (chan_a),
      .rd_data_b    (chan_b)
  );

  hps_scl_llr u_llr (
      .clk       (clk),
      .step_read (step_read),
      .step_cross(step_cross),
      .step_write(step_compute),
      .llr_ptr   (llr_ptr),
      .chan_a    (chan_a),
      .chan_b    (chan_b),
      .wr_data   (pe_result),
      .operand_a (operand_a),
      .operand_b (operand_b)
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
  logic [PathW-1:0] pick_path;
  logic [NMax-2:0] pick_left;

  hps_scl_ps u_ps (
      .clk       (clk),
      .step_cross(step_cross),
      .combine   (combine),
      .node_bits (node_bits),
      .ps_ptr    (ps_ptr),
      .beta_q    (beta_q),
      .pick_path (pick_path),
      .pick_left (pick_left)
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
  logic [ListSize-1:0] crc_zero;

  hps_scl_path u_path (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .drop         (drop),
      .stop_cfg     (start_cmd.stop),
      .start_kind   (start_cmd.kind),
      .start_long_crc(start_cmd.uci.long_crc),
      .llr_own_valid(step_compute.valid),
      .llr_own_stage(step_compute.stage),
      .ps_own_valid (combine.valid),
      .ps_own_stage (combine.high),
      .step_read    (step_read),
      .step_compute (step_compute),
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
      .node_bits    (node_bits),
      .crc_zero     (crc_zero)
  );

  hps_sort u_sort (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (sort_flush),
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

  // RESULT
  hps_scl_result u_result (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start),
      .start_a         (start_cmd.a),
      .start_kind      (start_cmd.kind),
      .start_n_log2    (start_cmd.cons.n_log2),
      .drop            (drop),
      .latch           (latch),
      .latch_entry     (latch_entry),
      .latch_generation(latch_generation),
      .latch_cycles    (latch_cycles),
      .failed          (failed),
      .metric          (metric),
      .base            (base),
      .syndrome        (syndrome),
      .store           (store),
      .settled         (settled),
      .crc_zero        (crc_zero),
      .node_bits       (node_bits),
      .last_stage      (node_out.stage),
      .info            (info_mask),
      .pick_path       (pick_path),
      .pick_left       (pick_left),
      .pick_done       (pick_done),
      .full            (result_full),
      .ready           (result.ready),
      .valid           (result.valid),
      .result          (result.result)
  );

endmodule
