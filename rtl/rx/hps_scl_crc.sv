// CRC support of a decode: interleaver order, syndrome columns and the check constant.
module hps_scl_crc
  import hps_pkg::*;
  import hps_rom_pkg::*;
  import hps_scl_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 start,
    input  logic                 flush,
    input  logic      [  AW-1:0] a,
    input  logic      [  KW-1:0] k,
    input  logic                 pop,
    output info_bit_t            head,
    output logic      [     1:0] filled,
    output logic      [CrcW-1:0] crc_const
);

  localparam int unsigned WalkLanes = 8;
  localparam int unsigned WalkCycles = (AMax + WalkLanes - 1) / WalkLanes;
  localparam int unsigned WalkCountW = $clog2(WalkCycles + 1);
  localparam int unsigned Depth = 2;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned IndexW = $clog2(Depth);

  typedef enum logic [1:0] {
    WalkIdle,
    WalkKeep,
    WalkRun,
    WalkDone
  } walk_state_e;

  walk_state_e walk_state;
  logic [AW-1:0] a_q;
  logic [KW-1:0] offset_q;  // 164 - K
  logic [WalkCountW-1:0] walk_count;
  logic [CrcW-1:0] column_state;
  logic [CrcW-1:0] const_state;
  logic [CrcW-1:0] column_table[AMax];
  logic [KMaxIl-1:0] keep;

  // COLUMN WALK
  // Payload bit a_k changes the remainder by S^(A-1-k)(poly), S being one
  // shift with a zero input, so the table holds S^t(poly) at t. The constant
  // is S^A applied to the register after the 24 ones.
  logic [WalkLanes:0][CrcW-1:0] column_chain;
  logic [WalkLanes:0][CrcW-1:0] const_chain;
  logic walk_last;

  assign column_chain[0] = column_state;
  assign const_chain[0]  = const_state;

  for (genvar lane = 0; lane < WalkLanes; lane++) begin : g_walk
    logic active;
    assign active = int'(walk_count) * WalkLanes + lane < int'(a_q);
    assign column_chain[lane+1] = crc_zero_step(column_chain[lane]);
    assign const_chain[lane+1] = active ? crc_zero_step(const_chain[lane]) : const_chain[lane];
  end

  assign walk_last = (int'(walk_count) + 1) * WalkLanes >= int'(a_q);

  // Pattern entries kept for K
  logic [KMaxIl-1:0] keep_next;

  always_comb begin
    for (int entry = 0; entry < KMaxIl; entry++) begin
      keep_next[entry] = KW'(CRC_IL_PATTERN[entry]) >= offset_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      walk_state <= WalkIdle;
    end else if (start) begin
      walk_state <= WalkKeep;
    end else begin
      case (walk_state)
        WalkKeep: walk_state <= WalkRun;
        WalkRun:  if (walk_last) walk_state <= WalkDone;
        default:  ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      a_q <= a;
      offset_q <= KW'(KMaxIl) - k;
      walk_count <= '0;
      column_state <= CrcPoly;
      const_state <= crc_of_ones();
    end else if (walk_state == WalkKeep) begin
      keep <= keep_next;
    end else if (walk_state == WalkRun) begin
      for (int lane = 0; lane < WalkLanes; lane++) begin
        if (int'(walk_count) * WalkLanes + lane < AMax) begin
          column_table[int'(walk_count)*WalkLanes+lane] <= column_chain[lane];
        end
      end
      column_state <= column_chain[WalkLanes];
      const_state  <= const_chain[WalkLanes];
      walk_count   <= walk_count + 1'b1;
    end
  end

  assign crc_const = const_state;

  // ORDER ITERATOR
  // Finds the next kept pattern entry, maps it to its CRC order position and
  // looks up its column, one pipeline stage each.
  logic [PatternW-1:0] cursor;
  logic exhausted;
  logic find_valid;
  logic [PatternW-1:0] find_entry;
  logic map_valid;
  logic [KW-1:0] map_pos;
  logic [CountW-1:0] count;
  logic issue;
  logic found;
  logic [PatternW-1:0] found_entry;

  always_comb begin
    found = 1'b0;
    found_entry = '0;
    for (int entry = KMaxIl - 1; entry >= 0; entry--) begin
      if (keep[entry] && PatternW'(entry) >= cursor) begin
        found = 1'b1;
        found_entry = PatternW'(entry);
      end
    end
    issue = walk_state == WalkDone && !exhausted
            && int'(count) + int'(find_valid) + int'(map_valid) < Depth;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      cursor <= '0;
      exhausted <= 1'b0;
      find_valid <= 1'b0;
      map_valid <= 1'b0;
    end else begin
      find_valid <= issue && found;
      if (issue) begin
        if (found) cursor <= found_entry + 1'b1;
        else exhausted <= 1'b1;
      end
      map_valid <= find_valid;
    end
  end

  logic [KW-1:0] pattern_value;

  always_comb begin
    pattern_value = '0;
    for (int entry = 0; entry < KMaxIl; entry++) begin
      if (find_entry == PatternW'(entry)) pattern_value = KW'(CRC_IL_PATTERN[entry]);
    end
  end

  always_ff @(posedge clk) begin
    if (issue) find_entry <= found_entry;
    if (find_valid) map_pos <= pattern_value - offset_q;
  end

  info_bit_t mapped;
  logic [KW-1:0] crc_bit;
  logic [AW-1:0] table_index;

  always_comb begin
    crc_bit = map_pos - KW'(a_q);
    table_index = a_q - AW'(1) - AW'(map_pos);
    mapped.pos = map_pos;
    mapped.unmasked = map_pos >= KW'(a_q) && crc_bit < KW'(CrcUnmasked);
    mapped.index = crc_bit[CrcIndexW-1:0];
    if (map_pos < KW'(a_q)) begin
      mapped.column = '0;
      for (int entry = 0; entry < AMax; entry++) begin
        if (table_index == AW'(entry)) mapped.column = column_table[entry];
      end
    end else begin
      mapped.column = CrcW'(1) << (CrcW - 1 - int'(crc_bit[$clog2(CrcW)-1:0]));
    end
  end

  // QUEUE
  info_bit_t queue[Depth];
  logic take;
  logic [IndexW-1:0] write_index;

  assign take = pop && count != '0;
  assign write_index = IndexW'(count - CountW'(take));

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      count <= '0;
    end else begin
      count <= count + CountW'(map_valid) - CountW'(take);
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      queue[0] <= queue[1];
    end
    if (map_valid) begin
      queue[write_index] <= mapped;
    end
  end

  assign head   = queue[0];
  assign filled = count;

endmodule
