// Result register of a decoder core, with the UCI winner and its payload walk.
module hps_scl_result
  import hps_pkg::*;
  import hps_scl_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    // DECODE
    input  logic                                     start,
    input  logic         [      AW-1:0]              start_a,
    input  kind_e                                    start_kind,
    input  logic         [  NLog2W-1:0]              start_n_log2,
    input  logic                                     drop,
    input  logic                                     latch,
    input  logic         [ DecIdxW-1:0]              latch_entry,
    input  logic                                     latch_generation,
    input  logic         [  CycleW-1:0]              latch_cycles,
    input  logic         [ListSize-1:0]              failed,
    input  logic         [ListSize-1:0][    PmW-1:0] metric,
    input  logic         [ PmBaseW-1:0]              base,
    input  logic         [ListSize-1:0][   CrcW-1:0] syndrome,
    input  store_t       [ListSize-1:0]              store,
    // UCI WINNER
    input  logic                                     settled,
    input  logic         [ListSize-1:0]              crc_zero,
    input  logic         [ListSize-1:0][LaneNum-1:0] node_bits,
    input  logic         [  StageW-1:0]              last_stage,
    input  logic         [    NMax-1:0]              info,
    output logic         [   PathW-1:0]              pick_path,
    input  logic         [    NMax-2:0]              pick_left,
    output logic                                     pick_done,
    // SEARCH CONTROLLER
    output logic                                     full,
    input  logic                                     ready,
    output logic                                     valid,
    output core_result_t                             result
);

  localparam int unsigned RankW = LaneLog2;
  localparam int unsigned WideStages = StageNum - LaneLog2;  // stages of whole chunks, 5 to 9

  logic [AW-1:0] a;
  logic uci;
  logic [NLog2W-1:0] n_log2;

  always_ff @(posedge clk) begin
    if (start) begin
      a <= start_a;
      uci <= start_kind == KindUci;
      n_log2 <= start_n_log2;
    end
  end

  // WINNER
  // The least path metric among the paths whose CRC register is zero, else
  // among all live paths, the lower path on a tie. Full metrics are not
  // compared because the base can saturate at N = 1,024.
  typedef enum logic [2:0] {
    PickIdle,
    PickRead,
    PickWalk,
    PickDrain,
    PickDone
  } pick_state_e;

  pick_state_e pick_state;
  logic [PathW-1:0] winner;
  logic winner_pass;
  logic [PmBaseW-1:0] winner_metric;
  logic [PathW-1:0] best;
  logic best_pass;

  // A tournament of three levels, the left entrant winning a tie
  always_comb begin
    logic [ListSize-1:0][PmW+1:0] key;
    logic [ListSize-1:0][PathW-1:0] entrant;
    for (int path = 0; path < ListSize; path++) begin
      key[path] = {failed[path], !crc_zero[path], metric[path]};
      entrant[path] = PathW'(path);
    end
    for (int level = 0; level < PathW; level++) begin
      for (int match = 0; match < (ListSize >> (level + 1)); match++) begin
        if (key[2*match+1] < key[2*match]) begin
          key[match] = key[2*match+1];
          entrant[match] = entrant[2*match+1];
        end else begin
          key[match] = key[2*match];
          entrant[match] = entrant[2*match];
        end
      end
    end
    best = entrant[0];
    best_pass = !key[0][PmW];
  end

  logic pick_begin;

  assign pick_begin = uci && settled && pick_state == PickIdle;

  always_ff @(posedge clk) begin
    if (pick_begin) begin
      winner <= best;
      winner_pass <= best_pass;
    end
  end

  assign pick_path = winner;

  // PAYLOAD WALK
  // The winner's u bits are the polar transform of its left children along
  // the right spine, and of the last node's own bits. The partial-sum unit
  // registers the children one cycle after the winner. The walk then takes 32
  // positions a cycle from the top: transform inputs (A), transform and
  // compaction of the information positions (B), then a shift into the
  // payload register (C), so that c_0 ends at bit 0.
  logic [PickChunkW-1:0] walk_index;  // chunks from the top
  logic [PickChunkW-1:0] walk_last;
  logic [StageW-1:0] walk_stage;
  logic [PickChunkW-1:0] walk_chunk;  // chunk within the stage
  logic [PickChunkW-1:0] info_chunk;  // chunk of the codeword
  logic walk_end;
  logic a_valid;
  logic a_last;
  logic b_valid;
  logic b_last;

  assign walk_end = walk_index == walk_last;

  // The winner's full metric is formed in the first walk cycle, from a
  // path state that no longer moves, to keep the add off the compare.
  always_ff @(posedge clk) begin
    if (pick_state == PickWalk && walk_index == '0) begin
      logic [PmBaseW:0] full_metric;
      full_metric = {1'b0, base} + (PmBaseW + 1)'(metric[winner]);
      winner_metric <= full_metric[PmBaseW] ? '1 : full_metric[PmBaseW-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || drop || start) begin
      pick_state <= PickIdle;
    end else begin
      case (pick_state)
        PickIdle: if (pick_begin) pick_state <= PickRead;
        PickRead: pick_state <= PickWalk;
        PickWalk: if (walk_end) pick_state <= PickDrain;
        PickDrain: if (b_last) pick_state <= PickDone;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pick_begin) begin
      walk_last  <= PickChunkW'((1 << (n_log2 - NLog2W'(LaneLog2))) - 1);
      info_chunk <= PickChunkW'((1 << (n_log2 - NLog2W'(LaneLog2))) - 1);
      walk_index <= '0;
      walk_stage <= StageW'(LaneLog2);
      walk_chunk <= '0;
    end else if (pick_state == PickWalk) begin
      walk_index <= walk_index + 1'b1;
      info_chunk <= info_chunk - 1'b1;
      if (walk_index != '0) begin
        if (walk_chunk == '0) begin
          walk_stage <= walk_stage + 1'b1;
          walk_chunk <= PickChunkW'((1 << (walk_stage + StageW'(1) - StageW'(LaneLog2))) - 1);
        end else begin
          walk_chunk <= walk_chunk - 1'b1;
        end
      end
    end
  end

  // A: TRANSFORM INPUTS
  // Below the top chunk, stage s >= 5 gives chunk c the XOR of its chunks c'
  // that contain c, which is the part of the transform across chunks. The
  // top chunk holds the stages below 5 and the last node side by side.
  logic [LaneNum-1:0] top_bits;
  logic [LaneNum-1:0] wide_bits;
  logic [LaneNum-1:0] chunk_info;
  logic [LaneNum-1:0][RankW-1:0] chunk_rank;
  logic [PickCountW-1:0] chunk_count;

  always_comb begin
    logic [LaneNum-1:0] own;
    own = node_bits[winner];
    top_bits = '0;
    if (last_stage >= StageW'(LaneLog2)) begin
      top_bits = own;
    end else begin
      for (int stage = 0; stage < LaneLog2; stage++) begin
        if (StageW'(stage) >= last_stage) begin
          for (int position = 0; position < (1 << stage); position++) begin
            top_bits[LaneNum-(2<<stage)+position] = pick_left[(1<<stage)-1+position];
          end
        end
      end
      for (int lane = 0; lane < LaneNum; lane++) begin
        if (lane >= LaneNum - (1 << last_stage)) begin
          top_bits[lane] = own[lane-(LaneNum-(1<<last_stage))];
        end
      end
    end
  end

  always_comb begin
    wide_bits = '0;
    for (int wide = 0; wide < WideStages; wide++) begin
      for (int chunk = 0; chunk < (1 << wide); chunk++) begin
        if (walk_stage == StageW'(LaneLog2 + wide)
            && (PickChunkW'(chunk) & walk_chunk) == walk_chunk) begin
          wide_bits = wide_bits ^ pick_left[(LaneNum<<wide)-1+chunk*LaneNum+:LaneNum];
        end
      end
    end
  end

  // The information mask of the next chunk is fetched a cycle ahead.
  logic [LaneNum-1:0] info_word;
  logic [PickChunkW-1:0] info_next;

  assign info_next = (pick_state == PickRead) ? info_chunk : info_chunk - 1'b1;

  always_ff @(posedge clk) begin
    if (pick_state == PickRead || pick_state == PickWalk) begin
      info_word <= info[int'(info_next)*LaneNum+:LaneNum];
    end
  end

  // Counts of information lanes up to each lane, by a prefix tree of five
  // levels, since a chain of 32 additions does not fit the cycle.
  logic [LaneLog2:0][LaneNum-1:0][RankW:0] upto;

  assign chunk_info = info_word;

  for (genvar lane = 0; lane < LaneNum; lane++) begin : g_upto_lane
    assign upto[0][lane] = (RankW + 1)'(chunk_info[lane]);
  end

  for (genvar level = 0; level < LaneLog2; level++) begin : g_upto_level
    for (genvar lane = 0; lane < LaneNum; lane++) begin : g_lane
      if (((lane >> level) & 1) == 1) begin : g_add
        assign upto[level+1][lane] = upto[level][lane]
                                     + upto[level][((lane>>(level+1))<<(level+1))+(1<<level)-1];
      end else begin : g_keep
        assign upto[level+1][lane] = upto[level][lane];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LaneNum; lane++) begin
      chunk_rank[lane] = (lane == 0) ? '0 : upto[LaneLog2][lane-1][RankW-1:0];
    end
    chunk_count = upto[LaneLog2][LaneNum-1];
  end

  logic a_top;
  logic [LaneNum-1:0] a_bits;
  logic [LaneNum-1:0] a_info;
  logic [LaneNum-1:0][RankW-1:0] a_rank;
  logic [PickCountW-1:0] a_count;

  always_ff @(posedge clk) begin
    if (!rst_n || drop || start) begin
      a_valid <= 1'b0;
      a_last  <= 1'b0;
    end else begin
      a_valid <= pick_state == PickWalk;
      a_last  <= pick_state == PickWalk && walk_end;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_state == PickWalk) begin
      a_top   <= walk_index == '0;
      a_bits  <= (walk_index == '0) ? top_bits : wide_bits;
      a_info  <= chunk_info;
      a_rank  <= chunk_rank;
      a_count <= chunk_count;
    end
  end

  // B: TRANSFORM AND COMPACTION
  // In the top chunk a butterfly only joins lanes of one piece, a piece of
  // 2^s lanes taking levels below s.
  logic [LaneNum-1:0] piece_u;
  logic [LaneNum-1:0] packed_bits;

  function automatic int piece_log2(input int lane, input logic [StageW-1:0] last);
    int size_log2;
    size_log2 = LaneLog2;
    if (last < StageW'(LaneLog2)) begin
      for (int stage = 0; stage < LaneLog2; stage++) begin
        if (lane >= LaneNum - (2 << stage) && lane < LaneNum - (1 << stage)) size_log2 = stage;
      end
      if (lane >= LaneNum - (1 << last)) size_log2 = int'(last);
    end
    return size_log2;
  endfunction

  always_comb begin
    piece_u = a_bits;
    for (int level = 0; level < LaneLog2; level++) begin
      for (int lane = 0; lane < LaneNum; lane++) begin
        if (((lane >> level) & 1) == 0 && (!a_top || piece_log2(lane, last_stage) > level)) begin
          piece_u[lane] = piece_u[lane] ^ piece_u[lane+(1<<level)];
        end
      end
    end
    packed_bits = '0;
    for (int slot = 0; slot < LaneNum; slot++) begin
      for (int lane = 0; lane < LaneNum; lane++) begin
        if (a_info[lane] && a_rank[lane] == RankW'(slot) && piece_u[lane]) packed_bits[slot] = 1'b1;
      end
    end
  end

  logic [LaneNum-1:0] b_bits;
  logic [PickCountW-1:0] b_count;

  always_ff @(posedge clk) begin
    if (!rst_n || drop || start) begin
      b_valid <= 1'b0;
      b_last  <= 1'b0;
    end else begin
      b_valid <= a_valid;
      b_last  <= a_last;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid) begin
      b_bits  <= packed_bits;
      b_count <= a_count;
    end
  end

  // C: PAYLOAD SHIFT
  logic [UciKMax-1:0] payload;

  always_ff @(posedge clk) begin
    if (pick_begin) begin
      payload <= '0;
    end else if (b_valid) begin
      payload <= (payload << b_count) | UciKMax'(b_bits);
    end
  end

  assign pick_done = pick_state == PickDone;

  // FORMAT
  // Payload bit a_p is kept at A - 1 - p and CRC bit p_i at CrcBase + i, so the
  // result takes the payload reversed and shifted down and the CRC bits
  // shifted up to A.
  core_result_t data;

  always_comb begin
    data = '0;
    data.entry = latch_entry;
    data.generation = latch_generation;
    data.cycles = latch_cycles;
    if (uci) begin
      data.uci_pass = winner_pass;
      data.uci_metric = winner_metric;
      data.uci_bits = payload;
    end else begin
      data.failed = failed;
    end
    for (int path = 0; path < ListSize; path++) begin
      logic [PmBaseW:0] full_metric;
      logic [ KMax-1:0] reversed;
      logic [ KMax-1:0] payload_bits;
      logic [ KMax-1:0] crc_bits;
      full_metric = {1'b0, base} + (PmBaseW + 1)'(metric[path]);
      reversed = '0;
      for (int z = 0; z < CrcBase; z++) reversed[CrcBase-1-z] = store[path][z];
      payload_bits = reversed >> (KW'(CrcBase) - KW'(a));
      for (int position = 0; position < KMax; position++) begin
        if (position >= int'(a)) payload_bits[position] = 1'b0;
      end
      crc_bits = KMax'(store[path][StoreW-1:CrcBase]) << a;
      if (!uci) begin
        data.metric[path] = full_metric[PmBaseW] ? '1 : full_metric[PmBaseW-1:0];
        data.syndrome[path] = syndrome[path];
        data.bits[path] = payload_bits | crc_bits;
      end
    end
  end

  // REGISTER
  // Valid comes straight from the flop that the reset clears. The search
  // controller is in reset in the same cycles, so it takes no result in the
  // first reset cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full <= 1'b0;
    end else if (latch) begin
      full <= 1'b1;
    end else if (ready) begin
      full <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (latch) result <= data;
  end

  assign valid = full;

endmodule
