// CRC support of a decode: information order table, node windows and syndromes.
module hps_scl_crc
  import hps_pkg::*;
  import hps_rom_pkg::*;
  import hps_scl_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             start,
    input  logic                             flush,
    input  logic    [      AW-1:0]           start_a,
    input  kind_e                            start_kind,
    output logic                             table_ready,
    // NODE WINDOW
    // Only the valid flag and the sink of a step are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  step_t                            step_read,
    /* verilator lint_on UNUSEDSIGNAL */
    // The window needs only the node's information range.
    /* verilator lint_off UNUSEDSIGNAL */
    input  node_t                            node,
    /* verilator lint_on UNUSEDSIGNAL */
    output window_t                          window,
    // SYNDROMES
    input  store_t  [ListSize-1:0]           store,
    input  logic                             store_change,
    output logic    [ListSize-1:0][CrcW-1:0] syndrome,
    output logic                             settling
);

  localparam int unsigned WalkLanes = 8;
  localparam int unsigned WalkCycles = (KMaxIl + WalkLanes - 1) / WalkLanes;
  localparam int unsigned WalkCountW = $clog2(WalkCycles + 1);
  localparam int unsigned LaneCountW = $clog2(WalkLanes + 1);
  localparam int unsigned TreeGroups = 5;
  localparam int unsigned TreeGroupW = (AMax + TreeGroups - 1) / TreeGroups;

  logic [  AW-1:0] a_q;
  logic [  KW-1:0] offset_q;  // 164 - K
  logic [CrcW-1:0] crc_const;
  logic uci;

  always_ff @(posedge clk) begin
    if (start) begin
      uci <= start_kind == KindUci;
      a_q <= start_a;
      offset_q <= KW'(KMaxIl) - KW'(start_a) - KW'(CrcW);
      crc_const <= (start_kind == KindPbch) ? '0 : StartConstants[start_a];
    end
  end

  // ORDER WALK
  // Pattern entries are walked eight a cycle. Kept entry number j is
  // information bit j, and its CRC position p maps to a store bit z, so the
  // table holds j at z. A UCI decode has no CRC interleaving and needs no
  // table, so it is ready from the start.
  logic walking;
  logic [WalkCountW-1:0] walk_count;
  logic [KW-1:0] kept_count;
  logic [WalkLanes-1:0] lane_keep;
  logic [WalkLanes-1:0][KW-1:0] lane_store;
  logic [WalkLanes-1:0][KW-1:0] lane_index;
  logic [LaneCountW-1:0] lane_total;

  always_comb begin
    logic [LaneCountW-1:0] prefix;
    prefix = '0;
    for (int lane = 0; lane < WalkLanes; lane++) begin
      int entry;
      logic [KW-1:0] pattern;
      logic [KW-1:0] position;
      entry = int'(walk_count) * WalkLanes + lane;
      pattern = (entry < KMaxIl) ? KW'(CRC_IL_PATTERN[entry]) : '0;
      position = pattern - offset_q;
      lane_keep[lane] = entry < KMaxIl && pattern >= offset_q;
      lane_store[lane] = (position < KW'(a_q)) ? KW'(a_q) - KW'(1) - position
                                                : position - KW'(a_q) + KW'(CrcBase);
      lane_index[lane] = kept_count + KW'(prefix);
      prefix = prefix + LaneCountW'(lane_keep[lane]);
    end
    lane_total = prefix;
  end

  logic write_valid;
  logic write_last;
  logic [WalkLanes-1:0] write_keep;
  logic [WalkLanes-1:0][KW-1:0] write_store;
  logic [WalkLanes-1:0][KW-1:0] write_index;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      walking <= start;
      walk_count <= '0;
      kept_count <= '0;
      write_valid <= 1'b0;
      write_last <= 1'b0;
      table_ready <= start && start_kind == KindUci;
    end else begin
      write_valid <= walking;
      write_last  <= walking && int'(walk_count) == WalkCycles - 1;
      if (walking) begin
        walk_count <= walk_count + 1'b1;
        kept_count <= kept_count + KW'(lane_total);
        if (int'(walk_count) == WalkCycles - 1) walking <= 1'b0;
      end
      if (write_last) table_ready <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    write_keep  <= lane_keep;
    write_store <= lane_store;
    write_index <= lane_index;
  end

  logic [KW-1:0] order_table[StoreW];

  always_ff @(posedge clk) begin
    if (write_valid) begin
      for (int z = 0; z < StoreW; z++) begin
        for (int lane = 0; lane < WalkLanes; lane++) begin
          if (write_keep[lane] && write_store[lane] == KW'(z)) order_table[z] <= write_index[lane];
        end
      end
    end
  end

  // NODE WINDOW
  // Loaded one cycle after the node's final step issues. Store bits above A
  // in the payload part are never written, so they are kept out. A UCI
  // decode writes no store bits and checks no CRC bits on the way.
  logic window_load;

  assign window_load = step_read.valid && step_read.sink != SinkStore;

  always_ff @(posedge clk) begin
    if (window_load) begin
      for (int z = 0; z < StoreW; z++) begin
        logic [KW-1:0] distance;
        logic used;
        distance = order_table[z] - node.first_info;
        used = z >= CrcBase || KW'(z) < KW'(a_q);
        window.hit[z] <= !uci && used && distance < KW'(node.info_count);
        window.offset[z] <= distance[LaneLog2-1:0];
      end
      for (int index = 0; index < CrcUnmasked; index++) begin
        logic [KW-1:0] distance;
        distance = order_table[CrcBase+index] - node.first_info;
        window.unmasked[index] <= !uci && distance < KW'(node.info_count);
      end
    end
  end

  // SYNDROME TREES
  // The payload columns are constants, so each syndrome bit is a fixed XOR
  // tree, split in two cycles.
  logic [ListSize-1:0][TreeGroups-1:0][CrcW-1:0] partial;
  logic [ListSize-1:0][CrcW-1:0] crc_part;

  always_ff @(posedge clk) begin
    for (int path = 0; path < ListSize; path++) begin
      for (int group = 0; group < TreeGroups; group++) begin
        logic [CrcW-1:0] sum;
        sum = '0;
        for (int member = 0; member < TreeGroupW; member++) begin
          int z;
          z = group * TreeGroupW + member;
          if (z < AMax && store[path][z]) sum = sum ^ PayloadColumns[z];
        end
        partial[path][group] <= sum;
      end
      for (int index = 0; index < CrcW; index++) begin
        crc_part[path][CrcW-1-index] <= store[path][CrcBase+index];
      end
    end
  end

  always_comb begin
    for (int path = 0; path < ListSize; path++) begin
      logic [CrcW-1:0] sum;
      sum = crc_part[path] ^ crc_const;
      for (int group = 0; group < TreeGroups; group++) sum = sum ^ partial[path][group];
      syndrome[path] = sum;
    end
  end

  // The syndrome of a store change is valid two cycles later, so the
  // decode is not complete in the cycle after the change either.
  always_ff @(posedge clk) begin
    if (!rst_n) settling <= 1'b0;
    else settling <= store_change;
  end

endmodule
