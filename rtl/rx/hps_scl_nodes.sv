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
    input  logic  [  NMax-1:0] pc,
    input  logic  [NLog2W-1:0] n_log2,
    input  logic               pop,
    output node_t              head,
    output logic               head_valid,
    output logic  [  NMax-1:0] info_mask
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
  logic [NMax-1:0] pc_q;
  logic [NLog2W-1:0] n_q;
  logic [LeafW-1:0] leaf;
  logic [LeafW-1:0] size;  // N

  // CLASSIFIER
  // Flag trees by stage: rate0 all frozen, rate1 all information, rep all
  // frozen but the last leaf, spc all information but the first. A
  // parity-check leaf counts as neither frozen nor information, so no node
  // of two leaves or more spans one.
  localparam int unsigned FastLevels = LaneLog2 + 1;  // fast nodes are at most 32 leaves

  logic [  LevelNum-1:0][NMax-1:0] rate0_tree;
  logic [FastLevels-1:0][NMax-1:0] rate1_tree;
  logic [FastLevels-1:0][NMax-1:0] rep_tree;
  logic [FastLevels-1:0][NMax-1:0] spc_tree;
  logic [  LevelNum-1:0][NMax-1:0] rate0;
  logic [FastLevels-1:0][NMax-1:0] rate1;
  logic [FastLevels-1:0][NMax-1:0] rep;
  logic [FastLevels-1:0][NMax-1:0] spc;

  always_comb begin
    for (int level = 0; level < LevelNum; level++) rate0_tree[level] = '0;
    rate1_tree = '0;
    rep_tree = '0;
    spc_tree = '0;
    rate0_tree[0] = ~info_q & ~pc_q;
    rate1_tree[0] = info_q;
    rep_tree[0] = info_q;
    spc_tree[0] = ~info_q & ~pc_q;
    for (int level = 1; level < LevelNum; level++) begin
      for (int index = 0; index < (NMax >> level); index++) begin
        rate0_tree[level][index] = rate0_tree[level-1][2*index] & rate0_tree[level-1][2*index+1];
        if (level < FastLevels) begin
          rate1_tree[level][index] = rate1_tree[level-1][2*index] & rate1_tree[level-1][2*index+1];
          rep_tree[level][index]   = rate0_tree[level-1][2*index] & rep_tree[level-1][2*index+1];
          spc_tree[level][index]   = spc_tree[level-1][2*index] & rate1_tree[level-1][2*index+1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == ListClassify) begin
      rate0 <= rate0_tree;
      rate1 <= rate1_tree;
      rep   <= rep_tree;
      spc   <= spc_tree;
    end
  end

  // NEXT NODE
  // The largest subtree at the current leaf of an allowed kind and size wins.
  node_t node;
  logic [LeafW-1:0] node_size;
  logic [KW-1:0] info_index;
  logic [2:0] residue;

  always_comb begin
    node.kind = NodeBit;
    node.stage = '0;
    node.info_count = InfoCountW'(1);
    for (int level = 0; level < LevelNum; level++) begin
      logic aligned;
      logic [NAddrW-1:0] index;
      aligned = level <= int'(n_q) && (int'(leaf) % (1 << level)) == 0;
      index   = leaf[NAddrW-1:0] >> level;
      if (aligned && rate0[level][index]) begin
        node.kind = NodeRate0;
        node.stage = StageW'(level);
        node.info_count = '0;
      end
      if (level >= 1 && level < FastLevels) begin
        if (aligned && rep[level][index]) begin
          node.kind = NodeRep;
          node.stage = StageW'(level);
          node.info_count = InfoCountW'(1);
        end
        if (aligned && rate1[level][index]) begin
          node.kind = NodeRate1;
          node.stage = StageW'(level);
          node.info_count = InfoCountW'(1 << level);
        end
        if (level >= 2 && aligned && spc[level][index]) begin
          node.kind = NodeSpc;
          node.stage = StageW'(level);
          node.info_count = InfoCountW'((1 << level) - 1);
        end
      end
    end
    if (pc_q[leaf[NAddrW-1:0]]) begin
      node.kind = NodePc;
      node.stage = '0;
      node.info_count = '0;
    end
    node_size = LeafW'(1) << node.stage;
    node.leaf = leaf[NAddrW-1:0];
    node.residue = residue;
    node.last_residue = add_mod5(residue, add_mod5(size_mod5(node.stage[1:0]), 3'd4));
    node.last = leaf + node_size == size;
    node.first_info = info_index;
  end

  // LIST
  node_t queue[Depth];
  logic [CountW-1:0] count;
  logic [IndexW-1:0] write_index;
  logic push;

  assign push = state == ListRun && leaf < size && (count < CountW'(Depth) || pop);
  assign write_index = count[IndexW-1:0] - IndexW'(pop);

  always_ff @(posedge clk) begin
    // A decode can start in the cycle the previous one ends with every path
    // failed, which drops the list, so the start comes first.
    if (!rst_n) begin
      state <= ListIdle;
    end else if (start) begin
      state <= ListClassify;
    end else if (flush) begin
      state <= ListIdle;
    end else if (state == ListClassify) begin
      state <= ListRun;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      info_q <= info;
      pc_q <= pc;
      n_q <= n_log2;
      size <= LeafW'(1) << n_log2;
      leaf <= '0;
      info_index <= '0;
      residue <= '0;
    end else if (push) begin
      leaf <= leaf + node_size;
      info_index <= info_index + KW'(node.info_count);
      residue <= add_mod5(residue, size_mod5(node.stage[1:0]));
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
  assign info_mask = info_q;

endmodule
