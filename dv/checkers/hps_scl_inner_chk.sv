module hps_scl_inner_chk
  import hps_pkg::*;
  import hps_scl_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    // Checking starts with the port checker bound beside this one
    input logic                                    checking,
    input logic                                    result_valid,
    input logic                                    result_ready,
    // LIFECYCLE
    input logic                                    start,
    input logic                                    flush,
    input logic                                    latch,
    input logic                                    complete,
    input logic     [             1:0]             busy,
    input logic                                    pending_valid,
    input logic                                    pending_half,
    input logic                                    active_valid,
    input logic                                    active_held,
    input logic                                    active_half,
    input logic                                    seq_done,
    // CHANNEL MEMORY
    input logic                                    spare_half,
    input logic                                    wr_clear,
    input logic                                    wr_en,
    input logic                                    wr_accumulate,
    input logic     [LlrReadPorts-1:0]             wr_mask,
    input logic     [LlrReadPorts-1:0][NAddrW-1:0] wr_addr,
    input logic     [LlrReadPorts-1:0][  LlrW-1:0] wr_data,
    input logic                                    in_write,  // input stage of the memory
    input llr_row_t                                chan_a,
    input llr_row_t                                chan_b,
    // DATAPATH
    input step_t                                   step_read,
    input combine_t                                combine,
    input logic                                    sel_valid,
    input logic     [    ListSize-1:0]             failed,
    input logic     [     PmBaseW-1:0]             base,
    input logic                                    normalize,
    // Some live path has metric 0, from the port checker
    input logic                                    least_zero,
    // UCI MODE
    input node_t                                   node_head,
    input logic                                    node_valid,
    input logic                                    uci,
    input logic     [      NLog2W-1:0]             n_log2,
    input logic                                    settled,
    input logic                                    pick_begin,
    input logic                                    pick_done,
    input logic                                    window_load,  // final step read by the CRC unit
    input window_t                                 window,
    // PBCH MODE
    input kind_e                                   start_kind,
    input logic     [          AW-1:0]             start_a,
    input logic     [      NLog2W-1:0]             start_n_log2,
    input store_t   [    ListSize-1:0]             store,
    input logic     [    ListSize-1:0][CrcW-1:0]   syndrome
);

  // BUFFER HALVES AND LIFECYCLE
  a_halves_apart :
  assert property (@(posedge clk) disable iff (!checking)
      pending_valid && active_valid |-> pending_half != active_half);

  a_pending_busy :
  assert property (@(posedge clk) disable iff (!checking) pending_valid |-> busy[pending_half]);

  a_active_busy :
  assert property (@(posedge clk) disable iff (!checking)
      active_valid && !active_held |-> busy[active_half]);

  a_start_free :
  assert property (@(posedge clk) disable iff (!checking) start |-> !active_valid || latch);

  a_latch_complete :
  assert property (@(posedge clk) disable iff (!checking)
      latch |-> active_valid && (active_held || complete) && (!result_valid || result_ready));

  a_flush_idle :
  assert property (@(posedge clk) disable iff (!checking)
      flush |=> !active_valid && !step_read.valid && !combine.valid && !seq_done);

  a_held_done :
  assert property (@(posedge clk) disable iff (!checking) active_held |-> seq_done);

  // EARLY END
  a_dead_complete :
  assert property (@(posedge clk) disable iff (!checking)
      active_valid && !active_held && !start && !$past(
      start
  ) && &failed && !flush |-> complete);

  // CHANNEL MEMORY
  // Reference halves follow the write contract of the channel buffer with no
  // latency: a clear, plain writes, and accumulates in cycle and then port
  // order, saturating after every addition. Every root read must return the
  // reference rows, which also shows that the write pipeline has drained.
  // Positions not written since reset are not compared.
  localparam int signed LlrLimit = 2 ** (LlrW - 1) - 1;

  logic signed [LlrW-1:0] channel_ref[2][NMax];
  logic [1:0][NMax-1:0] channel_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      channel_known <= '0;
    end else if (wr_clear) begin
      channel_known[spare_half] <= '1;
      for (int position = 0; position < NMax; position++) channel_ref[spare_half][position] <= '0;
    end else if (wr_en) begin
      logic signed [LlrW-1:0] value[LlrReadPorts];
      for (int port = 0; port < LlrReadPorts; port++) begin
        int sum;
        if (!wr_mask[port]) continue;
        value[port] = channel_ref[spare_half][wr_addr[port]];
        for (int earlier = 0; earlier < port; earlier++) begin
          if (wr_mask[earlier] && wr_addr[earlier] == wr_addr[port]) value[port] = value[earlier];
        end
        sum = int'(value[port]) + int'($signed(wr_data[port]));
        if (!wr_accumulate) value[port] = wr_data[port];
        else if (sum > LlrLimit) value[port] = LlrW'(LlrLimit);
        else if (sum < -LlrLimit) value[port] = LlrW'(-LlrLimit);
        else value[port] = LlrW'(sum);
        channel_ref[spare_half][wr_addr[port]] <= value[port];
        if (!wr_accumulate) channel_known[spare_half][wr_addr[port]] <= 1'b1;
      end
    end
  end

  logic root_read;
  llr_row_t expected_a;
  llr_row_t expected_b;
  logic [LaneNum-1:0] known_a;
  logic [LaneNum-1:0] known_b;
  logic [LaneNum-1:0] lane_match;

  always_ff @(posedge clk) begin
    root_read <= step_read.valid && (step_read.src == SrcChannel || step_read.src == SrcRoot);
    if (step_read.valid && (step_read.src == SrcChannel || step_read.src == SrcRoot)) begin
      for (int lane = 0; lane < LaneNum; lane++) begin
        int position_a;
        int position_b;
        position_a = int'(read_row_a(step_read.stage, step_read.row)) * LaneNum + lane;
        position_b = int'(read_row_b(step_read.stage, step_read.row)) * LaneNum + lane;
        expected_a[lane] <= channel_ref[active_half][position_a];
        expected_b[lane] <= channel_ref[active_half][position_b];
        known_a[lane] <= channel_known[active_half][position_a];
        known_b[lane] <= channel_known[active_half][position_b];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LaneNum; lane++) begin
      lane_match[lane] = (!known_a[lane] || chan_a[lane] == expected_a[lane])
                         && (!known_b[lane] || chan_b[lane] == expected_b[lane]);
    end
  end

  a_channel_rows :
  assert property (@(posedge clk) disable iff (!checking) root_read |-> &lane_match);

  a_write_stage :
  assert property (@(posedge clk) disable iff (!checking) in_write == $past(rst_n && wr_en));

  // NODE WINDOW
  // The CRC unit loads a node's window in the cycle after the node's final
  // step is read and holds it until the next one.
  a_window_hold :
  assert property (@(posedge clk) disable iff (!checking) !$past(window_load) |-> $stable(window));

  a_clear_alone :
  assert property (@(posedge clk) disable iff (!checking) wr_clear |-> !wr_en);

  a_root_row_low :
  assert property (@(posedge clk) disable iff (!checking)
      step_read.valid && (step_read.src == SrcChannel || step_read.src == SrcRoot)
      |-> read_row_a(
      step_read.stage, step_read.row
  ) < RowW'(RowNum / 2));

  // METRIC NORMALISATION
  logic normalized;

  always_ff @(posedge clk) begin
    normalized <= rst_n && normalize && !sel_valid && !start;
  end

  a_base_between :
  assert property (@(posedge clk) disable iff (!checking)
      !sel_valid && !start && !normalize |=> $stable(
      base
  ));

  a_normalize_alone :
  assert property (@(posedge clk) disable iff (!checking) normalize |-> !sel_valid);

  a_normalized_least :
  assert property (@(posedge clk) disable iff (!checking) normalized && !(&failed) |-> least_zero);

  // UCI MODE
  // Without CRC checks or a metric stop a UCI decode never loses a path, and
  // the payload walk reads a path state that no longer moves.
  a_pc_leaf :
  assert property (@(posedge clk) disable iff (!checking)
      node_valid && node_head.kind == NodePc |-> node_head.stage == '0
      && node_head.info_count == '0);

  a_uci_paths_kept :
  assert property (@(posedge clk) disable iff (!checking) uci && active_valid && !start && !$past(
      start
  ) && !flush |-> $countones(
      ~failed
  ) >= $past(
      $countones(~failed)
  ));

  logic walking;
  int   walk_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      walking <= 1'b0;
    end else if (pick_begin) begin
      walking <= 1'b1;
      walk_cycles <= 0;
    end else if (walking) begin
      walk_cycles <= walk_cycles + 1;
      if (pick_done) walking <= 1'b0;
    end
  end

  a_walk_settled :
  assert property (@(posedge clk) disable iff (!checking)
      walking |-> settled && !sel_valid && !combine.valid);

  a_walk_length :
  assert property (@(posedge clk) disable iff (!checking)
      walking && pick_done |-> walk_cycles + 1 == 4 + (1 << (int'(n_log2) - LaneLog2)));

  // PBCH MODE
  // A PBCH command is the PDCCH code of A 32 at N = 512. Its CRC starts from
  // zero, so a path whose decided bits are all zero has a zero syndrome,
  // while the 24 leading ones of PDCCH keep that word from ever checking.
  // The syndrome trees register the store once.
  localparam int unsigned PbchA = 32;
  localparam int unsigned PbchNLog2 = 9;

  kind_e decode_kind;
  logic  kind_known;

  always_ff @(posedge clk) begin
    if (!rst_n) kind_known <= 1'b0;
    else if (start) kind_known <= 1'b1;
    if (start) decode_kind <= start_kind;
  end

  a_pbch_code :
  assert property (@(posedge clk) disable iff (!checking)
      start && start_kind == KindPbch |-> start_a == AW'(PbchA)
      && start_n_log2 == NLog2W'(PbchNLog2));

  for (genvar path = 0; path < ListSize; path++) begin : g_zero_word
    a_pbch_zero_word :
    assert property (@(posedge clk) disable iff (!checking)
        kind_known && decode_kind == KindPbch && $past(store[path]) == '0
        |-> syndrome[path] == '0);

    a_pdcch_zero_word :
    assert property (@(posedge clk) disable iff (!checking)
        kind_known && decode_kind == KindPdcch && $past(store[path]) == '0
        |-> syndrome[path] != '0);
  end

endmodule
