// Node sequencer: walks the node list and issues datapath steps, splits and combines.
module hps_scl_seq
  import hps_pkg::*;
  import hps_scl_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  start,
    input  logic                  flush,
    input  logic     [NLog2W-1:0] start_n_log2,
    input  node_t                 node_head,
    input  logic                  node_valid,
    output logic                  node_pop,
    input  logic                  table_ready,
    input  logic                  split_done,
    input  logic                  dead,
    // STEP PIPELINE
    output step_t                 step_read,
    output step_t                 step_cross,
    output step_t                 step_compute,
    output step_t                 step_output,
    output step_t                 step_sum,
    output step_t                 step_penalty,
    output node_t                 node_out,
    output combine_t              combine,
    output logic                  busy,
    output logic                  done,
    output logic                  running
);

  typedef enum logic [2:0] {
    SeqIdle,
    SeqWait,
    SeqRun,
    SeqGap,
    SeqTail,
    SeqSplit,
    SeqDrain,
    SeqDone
  } seq_state_e;

  // Bubbles before an array read of a stage that was written over several
  // rows, and after the last row of a Rate-0 node so that its penalty reaches
  // the metrics before the next node forms candidates. A single bit or a REP
  // node leaves so that the next node issues one cycle before the selection
  // comes out of the sorter. A Rate-1 or SPC node leaves in the cycle of its
  // last selection.
  localparam logic [WaitW-1:0] GapCycles = WaitW'(2);
  localparam logic [WaitW-1:0] Rate0Cycles = WaitW'(2);
  localparam logic [WaitW-1:0] BitCycles = WaitW'(5);
  localparam logic [WaitW-1:0] RepCycles = WaitW'(7);

  seq_state_e state;
  logic [NLog2W-1:0] n_log2;
  node_t current;
  logic [StageW-1:0] stage;
  logic [RowW-1:0] row;
  logic g;
  step_src_e src;
  logic [WaitW-1:0] wait_count;
  combine_t held;  // combine of a single bit, issued after its selection

  // FIRST STEP OF THE HEAD NODE
  // A node at leaf i > 0 starts with g at stage ctz(i), right below the common
  // ancestor with the previous leaf. The first node starts with f from the
  // root. A node with information bits waits for the information order.
  logic head_ok;
  logic [StageW-1:0] first_stage;
  logic first_g;
  step_src_e first_src;

  always_comb begin
    head_ok = node_valid && (node_head.info_count == '0 || table_ready);
    if (node_head.leaf == '0) begin
      first_stage = n_log2 - StageW'(1);
      first_g = 1'b0;
    end else begin
      first_stage = trailing_zeros(LeafW'(node_head.leaf));
      first_g = 1'b1;
    end
    first_src = (first_stage + StageW'(1) == n_log2) ? SrcChannel : SrcArray;

    // A node of the whole tree (N = 32) takes its LLRs straight from the
    // channel in one pass-through step at stage n.
    if (node_head.stage == n_log2) begin
      first_stage = n_log2;
      first_src   = SrcRoot;
    end
  end

  // ISSUE ENGINE
  // Issues one row and finds the next row, step or phase. A step that follows a
  // one-row step takes its parent from the result register of its own path.
  typedef struct packed {
    node_t node;
    logic [StageW-1:0] stage;
    logic [RowW-1:0] row;
    logic g;
    step_src_e src;
  } cursor_t;

  logic issue_now;
  cursor_t issue_in;
  cursor_t issue_next;
  step_t issue_step;
  seq_state_e issue_state;
  logic [WaitW-1:0] issue_wait;
  logic [WaitW-1:0] fork_wait;

  // Forks of a Rate-1 or SPC node, four cycles each, after the ordering
  always_comb begin
    logic [WaitW-1:0] forks;
    if (issue_in.node.kind == NodeSpc) begin
      forks = (issue_in.node.stage >= StageW'(3)) ? WaitW'(7) : WaitW'((1 << issue_in.node.stage) - 1);
    end else begin
      forks = (issue_in.node.stage >= StageW'(3)) ? WaitW'(7) : WaitW'(1 << issue_in.node.stage);
    end
    fork_wait = (forks << 2) + WaitW'(6);
  end

  always_comb begin
    issue_step.valid = issue_now;
    issue_step.g = issue_in.g;
    issue_step.src = issue_in.src;
    issue_step.stage = issue_in.stage;
    issue_step.row = issue_in.row;
    if (issue_in.stage != issue_in.node.stage) begin
      issue_step.sink = SinkStore;
    end else begin
      case (issue_in.node.kind)
        NodeRate0, NodePc: issue_step.sink = SinkRate0;
        NodeRep: issue_step.sink = SinkRep;
        NodeRate1, NodeSpc: issue_step.sink = SinkFork;
        default: issue_step.sink = SinkLeaf;
      endcase
    end

    issue_next = issue_in;
    issue_wait = '0;
    if (issue_in.row + RowW'(1) < stage_rows(issue_in.stage)) begin
      issue_next.row = issue_in.row + RowW'(1);
      issue_state = SeqRun;
    end else if (issue_in.stage == issue_in.node.stage) begin
      case (issue_in.node.kind)
        NodeRate0, NodePc: begin
          issue_state = SeqTail;
          issue_wait  = Rate0Cycles;
        end
        NodeRate1, NodeSpc: begin
          issue_state = SeqTail;
          issue_wait  = fork_wait;
        end
        NodeRep: begin
          issue_state = SeqSplit;
          issue_wait  = RepCycles;
        end
        default: begin
          issue_state = SeqSplit;
          issue_wait  = BitCycles;
        end
      endcase
    end else begin
      issue_next.stage = issue_in.stage - StageW'(1);
      issue_next.row = '0;
      issue_next.g = 1'b0;
      if (stage_rows(issue_in.stage) == RowW'(1)) begin
        issue_next.src = SrcBypass;
        issue_state = SeqRun;
      end else begin
        issue_next.src = SrcArray;
        issue_state = SeqGap;
        issue_wait = GapCycles;
      end
    end
  end

  // END OF THE CURRENT NODE
  // The combine reaches from the node up to the next left child, at stage
  // ctz of the leaf after the node.
  combine_t finish;
  logic [LeafW-1:0] next_leaf;

  always_comb begin
    next_leaf = LeafW'(current.leaf) + (LeafW'(1) << current.stage);
    finish.valid = !current.last;
    finish.decided = current.kind != NodeRate0;
    finish.low = current.stage;
    finish.high = current.last ? n_log2 : trailing_zeros(next_leaf);
  end

  // STATE
  // A decode with every path failed stops here. The cursor may still move in
  // that cycle, which is harmless because the state, the step and the
  // combines are cleared and the next start reloads it.
  logic leave;
  logic start_head;

  always_comb begin
    leave = (state == SeqTail || state == SeqSplit) && wait_count == '0;
    start_head = head_ok && (state == SeqWait || (leave && !current.last));
    node_pop = start_head;
    issue_now = start_head || state == SeqRun;

    if (start_head) begin
      issue_in.node = node_head;
      issue_in.stage = first_stage;
      issue_in.row = '0;
      issue_in.g = first_g;
      issue_in.src = first_src;
    end else begin
      issue_in.node = current;
      issue_in.stage = stage;
      issue_in.row = row;
      issue_in.g = g;
      issue_in.src = src;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= SeqIdle;
    end else if (start) begin
      state <= SeqWait;
    end else if (dead) begin
      state <= SeqDone;
    end else if (issue_now) begin
      state <= issue_state;
    end else if (leave) begin
      if (!current.last) state <= SeqWait;
      else if (state == SeqTail) state <= SeqDone;
      else state <= SeqDrain;
    end else if (state == SeqGap && wait_count == WaitW'(1)) begin
      state <= SeqRun;
    end else if (state == SeqDrain && split_done) begin
      state <= SeqDone;
    end
  end

  always_ff @(posedge clk) begin
    if (start) n_log2 <= start_n_log2;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      step_read <= '0;
      combine <= '0;
      held <= '0;
    end else if (dead) begin
      step_read <= '0;
      combine <= '0;
      held <= '0;
    end else begin
      step_read <= issue_step;
      if (leave && state == SeqTail) begin
        combine <= finish;
      end else if (split_done) begin
        combine <= held;
      end else begin
        combine.valid <= 1'b0;
      end
      if (leave && state == SeqSplit) begin
        held <= finish;
      end else if (split_done) begin
        held.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue_now) begin
      current <= issue_next.node;
      stage <= issue_next.stage;
      row <= issue_next.row;
      g <= issue_next.g;
      src <= issue_next.src;
      wait_count <= issue_wait;
    end else if (state == SeqGap || state == SeqTail || state == SeqSplit) begin
      wait_count <= wait_count - WaitW'(1);
    end
  end

  // NODE OF THE LAST FINAL STEP, FOR THE NODE SINKS
  always_ff @(posedge clk) begin
    if (issue_now && issue_step.sink != SinkStore) node_out <= issue_in.node;
  end

  // STEP PIPELINE
  // A step is read in stage 1, crossed to the paths in stage 2, and computed
  // and stored in stage 3. Stage 4 holds the result register and the first
  // half of the row sums, stage 5 the row sums, and stage 6 adds the Rate-0
  // penalty or offers the REP candidates.
  always_ff @(posedge clk) begin
    step_cross   <= step_read;
    step_compute <= step_cross;
    step_output  <= step_compute;
    step_sum     <= step_output;
    step_penalty <= step_sum;
    if (!rst_n || flush || dead) begin
      step_cross.valid   <= 1'b0;
      step_compute.valid <= 1'b0;
      step_output.valid  <= 1'b0;
      step_sum.valid     <= 1'b0;
      step_penalty.valid <= 1'b0;
    end
  end

  assign busy = step_read.valid || step_cross.valid || step_compute.valid || step_output.valid
                || step_sum.valid || step_penalty.valid || combine.valid;
  assign done = state == SeqDone;
  assign running = state != SeqIdle && state != SeqDone;

endmodule
