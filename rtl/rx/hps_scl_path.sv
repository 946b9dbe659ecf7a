// Path state of the list: metrics, pointer rows, node bits, decided bits and forks.
module hps_scl_path
  import hps_pkg::*;
  import hps_scl_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   start,
    input  logic                                   drop,
    input  stop_cfg_t                              stop_cfg,
    input  kind_e                                  start_kind,
    input  logic                                   start_long_crc,
    // OWN ARRAY WRITES
    input  logic                                   llr_own_valid,
    input  logic      [  StageW-1:0]               llr_own_stage,
    input  logic                                   ps_own_valid,
    input  logic      [  StageW-1:0]               ps_own_stage,
    // NODE INPUTS, of which the sinks read only the fields they need
    /* verilator lint_off UNUSEDSIGNAL */
    input  step_t                                  step_read,
    input  step_t                                  step_compute,
    input  step_t                                  step_output,
    input  step_t                                  step_sum,
    input  step_t                                  step_penalty,
    input  node_t                                  node,
    /* verilator lint_on UNUSEDSIGNAL */
    input  llr_row_t  [ListSize-1:0]               alpha,
    input  logic      [ListSize-1:0][    MagW-1:0] leaf_penalty,
    input  logic      [ListSize-1:0][PenaltyW-1:0] zero_sum,
    input  logic      [ListSize-1:0][PenaltyW-1:0] one_sum,
    // CRC
    input  window_t                                window,
    input  logic      [ListSize-1:0][    CrcW-1:0] syndrome,
    // SORTER
    output logic                                   cand_valid,
    output logic      [ CandNum-1:0]               cand_live,
    output logic      [ CandNum-1:0][     PmW-1:0] cand_metric,
    output logic      [ CandNum-1:0][PenaltyW-1:0] cand_penalty,
    input  logic                                   sel_valid,
    input  logic      [ListSize-1:0]               sel_live,
    input  logic      [ListSize-1:0][   CandW-1:0] sel_index,
    // Survivors take their metrics from the candidate sums, so only rank 0 is read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [ListSize-1:0][     PmW-1:0] sel_metric,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                   split_done,
    output logic                                   fork_busy,
    // STATE
    output ptr_row_t  [ListSize-1:0]               llr_ptr,
    output ptr_row_t  [ListSize-1:0]               ps_ptr,
    output logic      [ListSize-1:0]               failed,
    output logic      [ListSize-1:0][     PmW-1:0] metric,
    output logic      [ PmBaseW-1:0]               base,
    output store_t    [ListSize-1:0]               store,
    output logic                                   store_change,
    output logic      [ListSize-1:0][ LaneNum-1:0] node_bits,
    output logic      [ListSize-1:0]               crc_zero
);

  localparam logic [PmW-1:0] PmMax = '1;
  localparam logic [PmBaseW-1:0] BaseMax = '1;
  localparam int unsigned SortLatency = 3;
  localparam int unsigned SumW = PmBaseW;  // a Rate-0 node's sums, up to 33,535
  localparam int unsigned CandSumW = PenaltyW + 1;  // candidate metric before saturation

  function automatic ptr_row_t own_row(input logic [PathW-1:0] path);
    ptr_row_t row;
    for (int stage = 0; stage < StageNum; stage++) row[stage] = path;
    return row;
  endfunction

  function automatic logic [PmW-1:0] add_saturate(input logic [PmW-1:0] value,
                                                  input logic [PenaltyW-1:0] penalty);
    logic [PmW+PenaltyW-1:0] sum;
    sum = (PmW + PenaltyW)'(value) + (PmW + PenaltyW)'(penalty);
    return (sum > (PmW + PenaltyW)'(PmMax)) ? PmMax : sum[PmW-1:0];
  endfunction

  function automatic logic [PmW-1:0] clip(input logic [SumW-1:0] value);
    return (value > SumW'(PmMax)) ? PmMax : value[PmW-1:0];
  endfunction

  function automatic logic [LaneNum-1:0] polar_transform(input logic [LaneNum-1:0] beta);
    logic [LaneNum-1:0] value;
    value = beta;
    for (int level = 0; level < LaneLog2; level++) begin
      for (int lane = 0; lane < LaneNum; lane++) begin
        if (((lane >> level) & 1) == 0) value[lane] = value[lane] ^ value[lane+(1<<level)];
      end
    end
    return value;
  endfunction

  // MODE
  logic uci;
  logic long_crc;

  always_ff @(posedge clk) begin
    if (start) begin
      uci <= start_kind == KindUci;
      long_crc <= start_long_crc;
    end
  end

  // Node of the last final step read. A selection, the end of a fork node
  // and a parity-check step all come before the next node's final step is
  // read, so they find their own node here.
  /* verilator lint_off UNUSEDSIGNAL */
  node_t final_node;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (step_read.valid && step_read.sink != SinkStore) final_node <= node;
  end

  // FULL METRICS AND CHECKPOINTS
  // A checkpoint is taken when the node's final step output is ready, which is
  // after every earlier node has settled.
  stop_cfg_t stop_q;

  always_ff @(posedge clk) begin
    if (start) stop_q <= stop_cfg;
  end

  logic [ListSize-1:0][PmBaseW-1:0] full;
  logic node_output;
  logic [ListSize-1:0] stop_fail;

  assign node_output = step_output.valid && step_output.sink != SinkStore
                       && step_output.sink != SinkRate0;

  always_comb begin
    logic [StopPoints-1:0] fire;
    for (int point = 0; point < StopPoints; point++) begin
      logic [KW-1:0] distance;
      distance = stop_q.index[point] - node.first_info;
      fire[point] = node_output && distance < KW'(node.info_count);
    end
    for (int path = 0; path < ListSize; path++) begin
      logic [PmBaseW:0] sum;
      sum = {1'b0, base} + (PmBaseW + 1)'(metric[path]);
      full[path] = sum[PmBaseW] ? BaseMax : sum[PmBaseW-1:0];
      stop_fail[path] = 1'b0;
      for (int point = 0; point < StopPoints; point++) begin
        if (fire[point] && full[path] > stop_q.threshold[point]) stop_fail[path] = 1'b1;
      end
      stop_fail[path] = stop_fail[path] && !failed[path] && !uci;
    end
  end

  // CRC CHECK VALUES
  // At an unmasked CRC bit p_i the path's check value is bit 23 - i of its
  // syndrome so far. After a Rate-1 or SPC node the same bits must be zero.
  logic forced;
  logic [ListSize-1:0] check_value;
  logic [ListSize-1:0] check_fail;
  logic [CrcUnmasked-1:0] check_mask;

  always_comb begin
    forced = |window.unmasked;
    for (int path = 0; path < ListSize; path++) begin
      check_value[path] = 1'b0;
      check_fail[path]  = 1'b0;
      for (int index = 0; index < CrcUnmasked; index++) begin
        if (window.unmasked[index] && syndrome[path][CrcW-1-index]) check_value[path] = 1'b1;
        if (check_mask[index] && syndrome[path][CrcW-1-index]) check_fail[path] = 1'b1;
      end
    end
  end

  // FORK ENGINE
  // The order of a Rate-1 or SPC node is ready three cycles after its final
  // step output. Each fork offers candidates and takes its selection three
  // cycles later, so forks are four cycles apart. After the last fork the
  // decided bits are written, and the CRC check fails paths two cycles later.
  typedef enum logic [2:0] {
    ForkIdle,
    ForkSort,
    ForkLoad,
    ForkOffer,
    ForkWait,
    ForkWrite,
    ForkSettle,
    ForkCheck
  } fork_state_e;

  fork_state_e fork_state;
  logic [1:0] fork_timer;
  logic [ForkW-1:0] fork_index;  // fork number
  logic [ForkW-1:0] fork_last;
  logic fork_spc;

  logic fork_start;
  logic [ListSize-1:0][LaneNum-1:0] order_hard;
  logic [ListSize-1:0] order_parity;
  logic [ListSize-1:0][ForkNum-1:0][LaneLog2-1:0] order_position;
  logic [ListSize-1:0][ForkNum-1:0][MagW-1:0] order_magnitude;

  assign fork_start = step_output.valid && step_output.sink == SinkFork;

  for (genvar path = 0; path < ListSize; path++) begin : g_order
    hps_scl_order u_order (
        .clk      (clk),
        .in_valid (fork_start),
        .alpha    (alpha[path]),
        .stage    (step_output.stage),
        .hard     (order_hard[path]),
        .parity   (order_parity[path]),
        .position (order_position[path]),
        .magnitude(order_magnitude[path])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n || drop || start) begin
      fork_state <= ForkIdle;
    end else begin
      case (fork_state)
        ForkIdle: if (fork_start) fork_state <= ForkSort;
        ForkSort: if (fork_timer == 2'd1) fork_state <= ForkLoad;
        ForkLoad: fork_state <= ForkOffer;
        ForkOffer: fork_state <= ForkWait;
        ForkWait: begin
          if (sel_valid) fork_state <= (fork_index == fork_last) ? ForkWrite : ForkOffer;
        end
        ForkWrite: fork_state <= ForkSettle;
        ForkSettle: fork_state <= ForkCheck;
        default: fork_state <= ForkIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (fork_state == ForkIdle) begin
      fork_timer <= '0;
      fork_index <= '0;
      fork_spc   <= node.kind == NodeSpc;
      if (node.kind == NodeSpc) begin
        fork_last <= (node.stage >= StageW'(3)) ? ForkW'(6) : ForkW'((1 << node.stage) - 2);
      end else begin
        fork_last <= (node.stage >= StageW'(3)) ? ForkW'(6) : ForkW'((1 << node.stage) - 1);
      end
    end else begin
      fork_timer <= fork_timer + 2'd1;
      if (fork_state == ForkWait && sel_valid) fork_index <= fork_index + 1'b1;
    end
    if (fork_state == ForkWrite) check_mask <= window.unmasked;
  end

  assign fork_busy = fork_state != ForkIdle;

  // Path state of the current fork node
  logic [ListSize-1:0][ForkNum-1:0][LaneLog2-1:0] position;
  logic [ListSize-1:0][ForkNum-1:0][MagW-1:0] magnitude;
  logic [ListSize-1:0] flipped;  // bit r_0 differs from its hard decision
  logic [ListSize-1:0][ForkPenaltyW-1:0] fork_penalty;

  function automatic logic [ForkPenaltyW-1:0] spc_penalty(
      input logic [MagW-1:0] current, input logic [MagW-1:0] least, input logic flip);
    return flip ? ForkPenaltyW'(current) - ForkPenaltyW'(least)
                : ForkPenaltyW'(current) + ForkPenaltyW'(least);
  endfunction

  // Per path, the flip mask of the current fork and the penalty of the next
  // fork for either choice, formed before the selection arrives
  logic [ForkW-1:0] order_index;
  logic [ListSize-1:0][LaneNum-1:0] flip_mask;
  logic [ListSize-1:0][ForkPenaltyW-1:0] penalty_keep;
  logic [ListSize-1:0][ForkPenaltyW-1:0] penalty_flip;

  always_comb begin
    order_index = fork_index + ForkW'(fork_spc);
    for (int path = 0; path < ListSize; path++) begin
      logic [MagW-1:0] next_magnitude;
      flip_mask[path] = LaneNum'(1) << position[path][order_index];
      if (fork_spc) flip_mask[path] = flip_mask[path] | (LaneNum'(1) << position[path][0]);
      next_magnitude = magnitude[path][order_index+ForkW'(1)];
      if (fork_spc) begin
        penalty_keep[path] = spc_penalty(next_magnitude, magnitude[path][0], flipped[path]);
        penalty_flip[path] = spc_penalty(next_magnitude, magnitude[path][0], !flipped[path]);
      end else begin
        penalty_keep[path] = ForkPenaltyW'(next_magnitude);
        penalty_flip[path] = ForkPenaltyW'(next_magnitude);
      end
    end
  end

  // POST-NODE WRITE
  logic [ListSize-1:0][LaneNum-1:0] info_bits;
  logic [ListSize-1:0] pc_bit;

  always_comb begin
    for (int path = 0; path < ListSize; path++) begin
      info_bits[path] = polar_transform(node_bits[path]);
      if (fork_spc) info_bits[path] = info_bits[path] >> 1;
    end
  end

  // CANDIDATES
  // A single bit offers at its final step output, a REP node two cycles later
  // from the row sums, and a fork from the path state.
  logic leaf_offer;
  logic rep_offer;
  logic fork_offer;

  assign leaf_offer = step_output.valid && step_output.sink == SinkLeaf;
  assign rep_offer  = step_penalty.valid && step_penalty.sink == SinkRep;
  assign fork_offer = fork_state == ForkOffer;
  assign cand_valid = leaf_offer || rep_offer || fork_offer;

  always_comb begin
    for (int path = 0; path < ListSize; path++) begin
      logic leaf_negative;
      logic [PenaltyW-1:0] zero_penalty;
      logic [PenaltyW-1:0] one_penalty;
      logic live;
      leaf_negative = alpha[path][0][LlrW-1];
      zero_penalty = '0;
      one_penalty = '0;
      live = !failed[path];
      if (fork_offer) begin
        one_penalty = PenaltyW'(fork_penalty[path]);
      end else if (rep_offer) begin
        zero_penalty = zero_sum[path];
        one_penalty  = one_sum[path];
      end else begin
        if (leaf_negative) zero_penalty = PenaltyW'(leaf_penalty[path]);
        else one_penalty = PenaltyW'(leaf_penalty[path]);
        live = live && !stop_fail[path];
      end
      cand_penalty[2*path]   = zero_penalty;
      cand_penalty[2*path+1] = one_penalty;
      cand_metric[2*path]    = add_saturate(metric[path], zero_penalty);
      cand_metric[2*path+1]  = add_saturate(metric[path], one_penalty);
      cand_live[2*path]      = live && !(forced && !fork_offer && check_value[path]);
      cand_live[2*path+1]    = live && !(forced && !fork_offer && !check_value[path]);
    end
  end

  // Kind of each selection in the sorter
  logic [SortLatency-1:0] fork_pipe;
  logic sel_fork;

  always_ff @(posedge clk) begin
    fork_pipe <= {fork_pipe[SortLatency-2:0], fork_offer};
  end

  assign sel_fork   = fork_pipe[SortLatency-1];
  assign split_done = sel_valid && !sel_fork;

  // CANDIDATE METRICS BEFORE SATURATION
  // The sorter ranks the saturated metrics. A survivor keeps its metric before
  // saturation, so that only its difference to rank 0 saturates.
  logic [CandNum-1:0][CandSumW-1:0] cand_sum;

  always_ff @(posedge clk) begin
    if (cand_valid) begin
      for (int cand = 0; cand < CandNum; cand++) begin
        cand_sum[cand] <= CandSumW'(metric[cand>>1]) + CandSumW'(cand_penalty[cand]);
      end
    end
  end

  // SELECTION
  logic [ListSize-1:0][PathW-1:0] parent;
  logic [ListSize-1:0] choice;
  logic [ListSize-1:0][PmW-1:0] survivor_metric;
  logic [PmW-1:0] metric_min;
  logic [PmBaseW:0] base_sum;

  always_comb begin
    metric_min = sel_live[0] ? sel_metric[0] : '0;
    base_sum   = {1'b0, base} + (PmBaseW + 1)'(metric_min);
    for (int rank = 0; rank < ListSize; rank++) begin
      logic [CandSumW-1:0] difference;
      parent[rank] = sel_index[rank][CandW-1:1];
      choice[rank] = sel_index[rank][0];
      difference = cand_sum[sel_index[rank]] - CandSumW'(metric_min);
      survivor_metric[rank] = clip(SumW'(difference));
    end
  end

  // PARITY PENALTY OF AN SPC NODE
  // The least magnitude of the node's inputs is found here as well as in the
  // order units, two cycles earlier, so that the penalty can be normalised by
  // the time the forks begin.
  localparam int unsigned ParityGroups = 4;
  localparam int unsigned ParityLanes = LaneNum / ParityGroups;

  logic [ListSize-1:0][ParityGroups-1:0][MagW-1:0] parity_least;
  logic [ListSize-1:0] parity_odd;
  logic [ListSize-1:0][MagW-1:0] parity_penalty;

  // Lanes outside the node count as the largest magnitude. The least of a
  // group is taken by a tree of pairs, because a chain of eight compares from
  // the processing elements' result flops misses the clock in the whole design.
  function automatic logic [MagW-1:0] least_of(input logic [ParityLanes-1:0][MagW-1:0] sizes);
    logic [ParityLanes-1:0][MagW-1:0] level;
    level = sizes;
    for (int width = ParityLanes / 2; width >= 1; width = width / 2) begin
      for (int pair = 0; pair < width; pair++) begin
        level[pair] = (level[2*pair+1] < level[2*pair]) ? level[2*pair+1] : level[2*pair];
      end
    end
    return level[0];
  endfunction

  always_ff @(posedge clk) begin
    if (fork_start) begin
      for (int path = 0; path < ListSize; path++) begin
        logic odd;
        odd = 1'b0;
        for (int group = 0; group < ParityGroups; group++) begin
          logic [ParityLanes-1:0][MagW-1:0] sizes;
          for (int member = 0; member < ParityLanes; member++) begin
            int lane;
            logic [LlrW-1:0] value;
            lane = group * ParityLanes + member;
            value = alpha[path][lane];
            sizes[member] = '1;
            if (step_output.stage >= StageW'(LaneLog2) || lane < (1 << step_output.stage)) begin
              odd = odd ^ value[LlrW-1];
              sizes[member] = value[LlrW-1] ? MagW'(-value) : value[MagW-1:0];
            end
          end
          parity_least[path][group] <= least_of(sizes);
        end
        parity_odd[path] <= odd;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int path = 0; path < ListSize; path++) begin
      logic [MagW-1:0] least;
      least = parity_least[path][0];
      for (int group = 1; group < ParityGroups; group++) begin
        if (parity_least[path][group] < least) least = parity_least[path][group];
      end
      parity_penalty[path] <= parity_odd[path] ? least : '0;
    end
  end

  // NORMALISATION
  // The rows of a Rate-0 node add up in norm_sum from the metrics at its first
  // row, and an SPC node adds its parity penalty two cycles before its first
  // fork, both without saturation. With the last addition every pair of sums
  // is ordered, and in the next cycle the least live sum moves into the base
  // and each live path keeps its difference, saturated at 1023. A min over
  // the eight sums followed by the subtraction does not fit one cycle.
  localparam int unsigned OrderW = SumW + 2;

  logic rate0_row;
  logic rate0_first;
  logic rate0_last;
  logic parity_add;
  logic [ListSize-1:0][SumW-1:0] norm_from;
  logic [ListSize-1:0][PenaltyW-1:0] norm_add;
  logic [ListSize-1:0][SumW-1:0] norm_next;
  logic [ListSize-1:0][ListSize-1:0] norm_before_next;  // [i][j], i < j: sum i <= sum j
  logic [ListSize-1:0][SumW-1:0] norm_sum;
  logic [ListSize-1:0][ListSize-1:0] norm_before;
  logic normalize;
  logic [ListSize-1:0] norm_least;
  logic [SumW-1:0] least_sum;
  logic [ListSize-1:0][PmW-1:0] norm_metric;
  logic [PmBaseW:0] norm_base;

  assign rate0_row = step_sum.valid && step_sum.sink == SinkRate0;
  assign rate0_first = step_sum.row == '0;
  assign rate0_last = step_sum.row == stage_rows(step_sum.stage) - RowW'(1);

  // The parity penalty is added in the second cycle of the sort of an SPC
  // node. Its select is registered, because it steers the sum inputs of every
  // path and a decode of the fork state in front of it misses the clock in
  // the whole design.
  always_ff @(posedge clk) begin
    if (!rst_n || drop || start) parity_add <= 1'b0;
    else parity_add <= fork_spc && fork_state == ForkSort && fork_timer == 2'd0;
  end

  // A parity-check leaf runs as a Rate-0 row whose penalty is the row sum of
  // the path's own parity bit, read when the step is computed.
  logic pc_compute;
  logic [1:0] pc_pipe;
  logic pc_sum;
  logic [ListSize-1:0] pc_value;

  assign pc_compute = step_compute.valid && step_compute.sink == SinkRate0
                      && final_node.kind == NodePc;
  assign pc_sum = pc_pipe[1];

  always_ff @(posedge clk) begin
    if (!rst_n || drop || start) pc_pipe <= '0;
    else pc_pipe <= {pc_pipe[0], pc_compute};
  end

  always_comb begin
    for (int path = 0; path < ListSize; path++) begin
      norm_from[path] = (parity_add || rate0_first) ? SumW'(metric[path]) : norm_sum[path];
      if (parity_add) norm_add[path] = PenaltyW'(parity_penalty[path]);
      else if (pc_sum && pc_value[path]) norm_add[path] = one_sum[path];
      else norm_add[path] = zero_sum[path];
      norm_next[path] = norm_from[path] + SumW'(norm_add[path]);
    end
    norm_before_next = '0;
    for (int first = 0; first < ListSize; first++) begin
      for (int second = first + 1; second < ListSize; second++) begin
        logic [OrderW-1:0] difference;
        difference = OrderW'(norm_from[second]) + OrderW'(norm_add[second])
                     - OrderW'(norm_from[first]) - OrderW'(norm_add[first]);
        norm_before_next[first][second] = !difference[OrderW-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rate0_row || parity_add) begin
      norm_sum    <= norm_next;
      norm_before <= norm_before_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || drop || start) normalize <= 1'b0;
    else normalize <= parity_add || (rate0_row && rate0_last);
  end

  always_comb begin
    least_sum = '0;
    for (int path = 0; path < ListSize; path++) begin
      norm_least[path] = !failed[path];
      for (int other = 0; other < ListSize; other++) begin
        if (other < path && !failed[other] && norm_before[other][path]) norm_least[path] = 1'b0;
        if (other > path && !failed[other] && !norm_before[path][other]) norm_least[path] = 1'b0;
      end
      if (norm_least[path]) least_sum = least_sum | norm_sum[path];
    end
    for (int path = 0; path < ListSize; path++) begin
      norm_metric[path] = clip(norm_sum[path] - least_sum);
    end
    norm_base = {1'b0, base} + (PmBaseW + 1)'(least_sum);
  end

  // CONTROL STATE
  logic fork_check;

  assign fork_check = fork_state == ForkCheck;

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
        metric[rank]  <= survivor_metric[rank];
        llr_ptr[rank] <= llr_ptr[parent[rank]];
        ps_ptr[rank]  <= ps_ptr[parent[rank]];
      end
      base <= base_sum[PmBaseW] ? BaseMax : base_sum[PmBaseW-1:0];
    end else begin
      for (int path = 0; path < ListSize; path++) begin
        if (llr_own_valid) llr_ptr[path][llr_own_stage] <= PathW'(path);
        if (ps_own_valid) ps_ptr[path][ps_own_stage] <= PathW'(path);
        if (normalize && !failed[path]) metric[path] <= norm_metric[path];
        if (stop_fail[path]) failed[path] <= 1'b1;
        if (fork_check && check_fail[path]) failed[path] <= 1'b1;
      end
      if (normalize) base <= norm_base[PmBaseW] ? BaseMax : norm_base[PmBaseW-1:0];
    end
  end

  // NODE BITS, FORK STATE AND DECIDED BITS
  always_ff @(posedge clk) begin
    if (start) begin
      store <= '0;
    end else if (sel_valid) begin
      for (int rank = 0; rank < ListSize; rank++) begin
        logic [PathW-1:0] from;
        logic flip;
        from = parent[rank];
        store[rank] <= sel_fork ? store[from]
                                : (store[from] & ~window.hit) | (window.hit & {StoreW{choice[rank]}});
        if (sel_fork) begin
          flip = flipped[from] ^ (fork_spc && choice[rank]);
          node_bits[rank] <= node_bits[from] ^ (choice[rank] ? flip_mask[from] : '0);
          flipped[rank] <= flip;
          position[rank] <= position[from];
          magnitude[rank] <= magnitude[from];
          fork_penalty[rank] <= choice[rank] ? penalty_flip[from] : penalty_keep[from];
        end else begin
          node_bits[rank] <= {LaneNum{choice[rank]}};
        end
      end
    end else if (fork_state == ForkLoad) begin
      for (int path = 0; path < ListSize; path++) begin
        logic odd;
        odd = fork_spc && order_parity[path];
        node_bits[path] <= order_hard[path] ^ (odd ? LaneNum'(1) << order_position[path][0] : '0);
        flipped[path] <= odd;
        position[path] <= order_position[path];
        magnitude[path] <= order_magnitude[path];
        fork_penalty[path] <= fork_spc ? spc_penalty(
            order_magnitude[path][1], order_magnitude[path][0], odd
        ) : ForkPenaltyW'(order_magnitude[path][0]);
      end
    end else if (fork_state == ForkWrite) begin
      for (int path = 0; path < ListSize; path++) begin
        for (int z = 0; z < StoreW; z++) begin
          if (window.hit[z]) store[path][z] <= info_bits[path][window.offset[z]];
        end
      end
    end else if (pc_compute) begin
      for (int path = 0; path < ListSize; path++) begin
        node_bits[path] <= {LaneNum{pc_bit[path]}};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pc_compute) pc_value <= pc_bit;
  end

  // UCI PARITY AND CRC REGISTERS
  // A single bit or a REP node feeds its bit at the selection. A Rate-1 or
  // SPC node registers its information bits in the cycle after its last
  // selection and feeds them in the next, where the CRC register moves by
  // info_count steps at once and the bits, right-aligned in a 32-bit window,
  // add constant columns. This keeps the transform out of the CRC update.
  localparam logic [LaneNum-1:0][UciCrcW-1:0] FeedShort = uci_crc_feed(1'b0);
  localparam logic [LaneNum-1:0][UciCrcW-1:0] FeedLong = uci_crc_feed(1'b1);

  logic [ListSize-1:0][ParityW-1:0] parity;
  logic [ListSize-1:0][UciCrcW-1:0] crc;
  logic [ListSize-1:0][LaneNum-1:0] feed_bits;
  logic [StageW-1:0] feed_stage;
  logic [InfoCountW-1:0] feed_count;
  logic [2:0] feed_residue;
  logic feed;

  always_comb begin
    for (int path = 0; path < ListSize; path++) begin
      pc_bit[path] = parity[path][final_node.residue];
      crc_zero[path] = crc[path] == '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || drop || start) feed <= 1'b0;
    else feed <= fork_state == ForkWrite;
  end

  always_ff @(posedge clk) begin
    if (fork_state == ForkWrite) begin
      for (int path = 0; path < ListSize; path++) begin
        feed_bits[path] <= polar_transform(node_bits[path]) & ~LaneNum'(fork_spc);
      end
      feed_stage <= final_node.stage;
      feed_count <= final_node.info_count;
      feed_residue <= final_node.residue;
    end
  end

  function automatic logic [UciCrcW-1:0] crc_advance(input logic [UciCrcW-1:0] state,
                                                     input logic [InfoCountW-1:0] count,
                                                     input logic long);
    localparam int Counts[9] = '{2, 3, 4, 7, 8, 15, 16, 31, 32};
    logic [UciCrcW-1:0] next;
    next = '0;
    for (int option = 0; option < 9; option++) begin
      logic [UciCrcW-1:0][UciCrcW-1:0] columns;
      logic [UciCrcW-1:0] image;
      columns = uci_crc_advance(Counts[option], long);
      image = '0;
      for (int i = 0; i < UciCrcW; i++) if (state[i]) image = image ^ columns[i];
      if (count == InfoCountW'(Counts[option])) next = image;
    end
    return next;
  endfunction

  always_ff @(posedge clk) begin
    if (start) begin
      parity <= '0;
      crc <= '0;
    end else if (sel_valid) begin
      for (int rank = 0; rank < ListSize; rank++) begin
        logic [PathW-1:0] from;
        from = parent[rank];
        if (sel_fork) begin
          parity[rank] <= parity[from];
          crc[rank] <= crc[from];
        end else begin
          parity[rank] <= parity[from]
                          ^ (choice[rank] ? ParityW'(1) << final_node.last_residue : '0);
          crc[rank] <= uci_crc_step(crc[from], long_crc, choice[rank]);
        end
      end
    end else if (feed) begin
      for (int path = 0; path < ListSize; path++) begin
        logic [LaneNum-1:0] aligned;
        logic [ParityW-1:0] by_lane;
        logic [ParityW-1:0] by_leaf;
        logic [UciCrcW-1:0] change;
        aligned = feed_bits[path] << (LaneNum - (1 << feed_stage));
        change = '0;
        for (int p = 0; p < LaneNum; p++) begin
          if (aligned[p]) change = change ^ (long_crc ? FeedLong[p] : FeedShort[p]);
        end
        by_lane = '0;
        for (int lane = 0; lane < LaneNum; lane++) begin
          by_lane[lane%ParityW] = by_lane[lane%ParityW] ^ feed_bits[path][lane];
        end
        by_leaf = '0;
        for (int offset = 0; offset < ParityW; offset++) begin
          for (int entry = 0; entry < ParityW; entry++) begin
            if (add_mod5(feed_residue, 3'(offset)) == 3'(entry)) begin
              by_leaf[entry] = by_leaf[entry] ^ by_lane[offset];
            end
          end
        end
        parity[path] <= parity[path] ^ by_leaf;
        crc[path] <= crc_advance(crc[path], feed_count, long_crc) ^ change;
      end
    end
  end

  assign store_change = sel_valid || fork_state == ForkWrite;

endmodule
