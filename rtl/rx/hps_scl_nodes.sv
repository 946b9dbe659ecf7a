// Node classifier and node list of a decode, built from the information bitmap.
module hps_scl_nodes
  import hps_pkg::*;
  import hps_scl_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  logic               flush,
    input  logic  [  NMax-1:0] info,
    input  logic  [NLog2W-1:0] n_log2,
    input  logic               pop,
    output node_t              head,
    output logic               head_valid
);

  localparam int unsigned LevelNum = NLog2Max + 1;
  localparam int unsigned Depth = 4;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned IndexW = $clog2(Depth);

  typedef enum logic [1:0] {
    ListIdle,
    ListClassify,
    ListRun
  } list_state_e;

  list_state_e state;
  logic [NMax-1:0] info_q;
  logic [NLog2W-1:0] n_q;
  logic [LeafW-1:0] leaf;
  logic [LeafW-1:0] size;  // N

  // CLASSIFIER
  // rate0[s][j] is set when every leaf of node j at stage s is frozen. Later
  // node types add their own flag trees here.
  logic [LevelNum-1:0][NMax-1:0] rate0_tree;
  logic [LevelNum-1:0][NMax-1:0] rate0;

  always_comb begin
    rate0_tree = '0;
    rate0_tree[0] = ~info_q;
    for (int level = 1; level < LevelNum; level++) begin
      for (int index = 0; index < (NMax >> level); index++) begin
        rate0_tree[level][index] = rate0_tree[level-1][2*index] & rate0_tree[level-1][2*index+1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == ListClassify) rate0 <= rate0_tree;
  end

  // NEXT NODE
  // The node at the current leaf is the largest all-frozen subtree that starts
  // there, otherwise a single bit.
  node_t node;
  logic [LeafW-1:0] node_size;

  always_comb begin
    node.kind  = NodeBit;
    node.stage = '0;
    for (int level = 0; level < LevelNum; level++) begin
      if (level <= int'(n_q) && (int'(leaf) % (1 << level)) == 0
          && rate0[level][leaf[NAddrW-1:0]>>level]) begin
        node.kind  = NodeRate0;
        node.stage = StageW'(level);
      end
    end
    node_size = LeafW'(1) << node.stage;
    node.leaf = leaf[NAddrW-1:0];
    node.last = leaf + node_size == size;
  end

  // LIST
  node_t queue[Depth];
  logic [CountW-1:0] count;
  logic [IndexW-1:0] write_index;
  logic push;

  assign push = state == ListRun && leaf < size && (count < CountW'(Depth) || pop);
  assign write_index = count[IndexW-1:0] - IndexW'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= ListIdle;
    end else if (start) begin
      state <= ListClassify;
    end else if (state == ListClassify) begin
      state <= ListRun;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      info_q <= info;
      n_q <= n_log2;
      size <= LeafW'(1) << n_log2;
      leaf <= '0;
    end else if (push) begin
      leaf <= leaf + node_size;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      count <= '0;
    end else begin
      count <= count + CountW'(push) - CountW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      for (int slot = 0; slot < Depth - 1; slot++) queue[slot] <= queue[slot+1];
    end
    if (push) begin
      queue[write_index] <= node;
    end
  end

  assign head = queue[0];
  assign head_valid = count != '0;

endmodule
