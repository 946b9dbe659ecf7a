// Polar code construction shared by the generate and search clients.
module hps_cons
  import hps_pkg::*;
  import hps_rom_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          hps_gen_cons_if.server gen_port,
          hps_cons_if.server     srch_port
);

  localparam int unsigned Lanes = 8;
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned RelRows = (2 * UciNMax - NMin) / Lanes;  // N/8 rows for each N of 32 to 1,024
  localparam int unsigned RelRowW = $clog2(RelRows);
  localparam int unsigned RowCountW = UciNAddrW - LaneW + 1;
  localparam int unsigned Blocks = 32;
  localparam int unsigned BlockW = $clog2(Blocks);
  localparam int unsigned ShiftW = 3;  // n - 5, 0..5
  localparam int unsigned LogW = 4;  // ceil(log2 E) up to 13
  localparam int unsigned BoundW = UciNAddrW + 1;  // position bounds up to 1,024
  localparam int unsigned ProdW = 18;  // 9 E, 16 K and their kin
  localparam int unsigned WeightW = $clog2(UciNAddrW + 1);  // log2 of the row weight
  localparam int unsigned PcFirstK = UciAMin + UciCrcShortW;  // K range with parity-check bits
  localparam int unsigned PcLastK = UciAShortCrc - 1 + UciCrcShortW;

  typedef logic [Lanes-1:0][UciNAddrW-1:0] rel_row_t;
  typedef logic [RelRows-1:0][Lanes-1:0][UciNAddrW-1:0] rel_table_t;
  typedef logic [Blocks-1:0][BlockW-1:0] block_table_t;

  typedef enum logic [2:0] {
    Idle,
    SizeLog,
    SizeN,
    SizeMode,
    Walk,
    Drain,
    PcMove,
    Respond
  } state_e;

  typedef enum logic {
    OwnerGen,
    OwnerSrch
  } owner_e;

  // ROM TABLES

  // First row of the reliability order of mother code 2^n inside the row table
  function automatic int unsigned row_base(int unsigned n_log2);
    int unsigned base = 0;
    for (int unsigned m = NLog2Min; m < n_log2; m++) begin
      base += (1 << m) / Lanes;
    end
    return base;
  endfunction

  // The reliability sequence restricted to positions below N for each N, most
  // reliable first, eight positions a row. A walk never meets a position >= N.
  function automatic rel_table_t build_rel_table();
    rel_table_t  table_rows;
    int unsigned count;
    for (int unsigned row = 0; row < RelRows; row++) begin
      table_rows[row] = '0;
    end
    for (int unsigned n_log2 = NLog2Min; n_log2 <= UciNLog2Max; n_log2++) begin
      count = 0;
      for (int index = REL_SEQ_LEN - 1; index >= 0; index--) begin
        if (int'(REL_SEQ[index]) < (1 << n_log2)) begin
          table_rows[row_base(n_log2)+count/Lanes][count%Lanes] = UciNAddrW'(REL_SEQ[index]);
          count++;
        end
      end
    end
    return table_rows;
  endfunction

  function automatic block_table_t build_block_inverse();
    block_table_t inverse = '0;
    for (int unsigned index = 0; index < Blocks; index++) begin
      inverse[SUBBLOCK_PATTERN[index]] = BlockW'(index);
    end
    return inverse;
  endfunction

  localparam rel_table_t RelTable = build_rel_table();
  localparam block_table_t BlockInverse = build_block_inverse();

  // Bit length of value - 1, i.e. ceil(log2 value) for value >= 1
  function automatic logic [LogW-1:0] ceil_log2(input logic [UciEW-1:0] value);
    logic [UciEW-1:0] below = value - UciEW'(1);
    logic [ LogW-1:0] length = '0;
    for (int unsigned bit_index = 0; bit_index < UciEW; bit_index++) begin
      if (below[bit_index]) begin
        length = LogW'(bit_index + 1);
      end
    end
    return length;
  endfunction

  // Position n of y for u position u: inverse of the sub-block interleaver
  function automatic logic [UciNAddrW-1:0] subblock_inverse(input logic [UciNAddrW-1:0] position,
                                                            input logic [ShiftW-1:0] shift);
    logic [BlockW-1:0] block = BlockW'(position >> shift);
    logic [UciNAddrW-1:0] low_mask = ~({UciNAddrW{1'b1}} << shift);
    return (UciNAddrW'(BlockInverse[block]) << shift) | (position & low_mask);
  endfunction

  // ARBITER
  state_e state;
  owner_e owner;
  logic prefer_srch;
  logic gen_request;
  logic srch_request;
  logic grant_srch;
  logic accept;
  logic owner_flush;
  cons_req_t request;

  assign gen_request = gen_port.req_valid && !gen_port.flush;
  assign srch_request = srch_port.req_valid && !srch_port.flush;
  assign grant_srch = srch_request && (prefer_srch || !gen_request);
  assign gen_port.req_ready = state == Idle && gen_request && !grant_srch;
  assign srch_port.req_ready = state == Idle && grant_srch;
  assign accept = gen_port.req_ready || srch_port.req_ready;
  assign owner_flush = owner == OwnerSrch ? srch_port.flush : gen_port.flush;

  assign request = grant_srch ? srch_port.req : gen_port.req;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_srch <= 1'b0;
    end else if (accept) begin
      prefer_srch <= !grant_srch;
    end
  end

  // SIZE AND MODE
  kind_e kind_q;
  logic [UciKW-1:0] k_q;
  logic [UciEW-1:0] e_q;
  logic [LogW-1:0] e_log_q;
  logic [LogW-1:0] k8_log_q;
  logic low_rate_q;
  logic pc_on_q;  // n_PC = 3
  logic pc_weight_q;  // n_PC^wm = 1
  logic [NLog2W-1:0] n_log2_q;
  rm_mode_e mode_q;
  logic [BoundW-1:0] punct_below_q;
  logic [BoundW-1:0] head_below_q;
  logic [BoundW-1:0] short_from_q;
  logic [ShiftW-1:0] shift_q;

  logic [NLog2W-1:0] n1;
  logic [NLog2W-1:0] n_pick;
  logic [NLog2W-1:0] n_limit;
  logic [ProdW-1:0] n_full;
  logic [ProdW-1:0] e_wide;
  logic [ProdW-1:0] k_wide;
  logic [ProdW-1:0] head_large;
  logic [ProdW-1:0] head_small;

  assign e_wide  = ProdW'(e_q);
  assign k_wide  = ProdW'(k_q);
  assign n_full  = ProdW'(1) << n_log2_q;
  assign n_limit = kind_q == KindUci ? NLog2W'(UciNLog2Max) : NLog2W'(PdcchNLog2Max);

  always_comb begin
    n1 = NLog2W'(e_log_q);
    if (e_log_q != '0 && 8 * e_wide <= 9 * (ProdW'(1) << (e_log_q - LogW'(1))) && low_rate_q) begin
      n1 = NLog2W'(e_log_q - LogW'(1));
    end
    n_pick = n1 < NLog2W'(k8_log_q) ? n1 : NLog2W'(k8_log_q);
    if (n_pick > n_limit) begin
      n_pick = n_limit;
    end
    if (n_pick < NLog2W'(NLog2Min)) begin
      n_pick = NLog2W'(NLog2Min);
    end
  end

  // ceil(3N/4 - E/2) and ceil(9N/16 - E/4), both positive under puncturing
  assign head_large = (3 * n_full - 2 * e_wide + ProdW'(3)) >> 2;
  assign head_small = (9 * n_full - 4 * e_wide + ProdW'(15)) >> 4;

  always_ff @(posedge clk) begin
    if (accept) begin
      kind_q <= request.kind;
      k_q <= request.k;
      e_q <= request.e;
    end
    if (state == SizeLog) begin
      e_log_q <= ceil_log2(e_q);
      k8_log_q <= ceil_log2(UciEW'(k_q)) + LogW'(3);
      low_rate_q <= 16 * k_wide < 9 * e_wide;
      pc_on_q <= kind_q == KindUci && k_q >= UciKW'(PcFirstK) && k_q <= UciKW'(PcLastK);
      pc_weight_q <= e_wide + ProdW'(UciPcNum) > k_wide + ProdW'(UciPcWmLimit);
    end
    if (state == SizeN) begin
      n_log2_q <= n_pick;
      shift_q  <= ShiftW'(n_pick - NLog2W'(NLog2Min));
    end
    if (state == SizeMode) begin
      punct_below_q <= '0;
      head_below_q  <= '0;
      short_from_q  <= BoundW'(UciNMax);
      if (e_wide >= n_full) begin
        mode_q <= RmRepeat;
      end else if (16 * k_wide <= 7 * e_wide) begin
        mode_q <= RmPuncture;
        punct_below_q <= BoundW'(n_full - e_wide);
        head_below_q <= BoundW'(4 * e_wide >= 3 * n_full ? head_large : head_small);
      end else begin
        mode_q <= RmShorten;
        short_from_q <= BoundW'(e_wide);
      end
    end
  end

  // RELIABILITY WALK
  logic [RelRowW-1:0] row_q;
  logic [RowCountW-1:0] rows_left_q;
  logic [UciKW-1:0] remain_q;  // picks still wanted, K + n_PC in all
  logic [UciKW-1:0] info_left_q;  // picks still going to the information set
  logic [UciKW-1:0] top_left_q;  // picks still among the K most reliable
  logic weighted;
  logic issue;

  assign weighted = pc_on_q && pc_weight_q;
  assign issue = state == Walk && rows_left_q != '0 && remain_q != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_q <= '0;
      rows_left_q <= '0;
    end else if (state == SizeMode) begin
      row_q <= RelRowW'((n_full - ProdW'(NMin)) >> LaneW);
      rows_left_q <= RowCountW'(n_full >> LaneW);
    end else if (issue) begin
      row_q <= row_q + RelRowW'(1);
      rows_left_q <= rows_left_q - RowCountW'(1);
    end
  end

  // Stage 1: row read
  logic read_valid_q;
  rel_row_t read_row_q;

  // Stage 2: exclusion by rate matching
  logic keep_valid_q;
  logic [Lanes-1:0] keep_q;
  rel_row_t keep_row_q;
  logic [Lanes-1:0] keep;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      logic [UciNAddrW-1:0] y_index;
      y_index = subblock_inverse(read_row_q[lane], shift_q);
      keep[lane] = !(BoundW'(y_index) < punct_below_q || BoundW'(read_row_q[lane]) < head_below_q ||
                     BoundW'(y_index) >= short_from_q);
    end
  end

  // Stage 3: first K + n_PC kept positions
  logic pick_valid_q;
  logic [Lanes-1:0] pick_q;
  logic [Lanes-1:0] pick_info_q;
  logic [Lanes-1:0] pick_top_q;
  rel_row_t pick_row_q;
  logic [Lanes-1:0] pick;
  logic [Lanes-1:0] pick_info;
  logic [Lanes-1:0] pick_top;
  logic [LaneW:0] kept_count;

  always_comb begin
    logic [LaneW:0] ahead;
    ahead = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      pick[lane] = keep_valid_q && keep_q[lane] && UciKW'(ahead) < remain_q;
      pick_info[lane] = UciKW'(ahead) < info_left_q;
      pick_top[lane] = UciKW'(ahead) < top_left_q;
      ahead += (LaneW + 1)'(keep_q[lane]);
    end
    kept_count = ahead;
  end

  // Stage 4: bitmap, and row weights for the weighted parity-check bit
  logic weigh_valid_q;
  logic [Lanes-1:0] weigh_q;
  rel_row_t weigh_row_q;
  logic [Lanes-1:0][WeightW-1:0] weight_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q  <= 1'b0;
      keep_valid_q  <= 1'b0;
      pick_valid_q  <= 1'b0;
      weigh_valid_q <= 1'b0;
    end else if (!(state == Walk || state == Drain) || owner_flush) begin
      read_valid_q  <= 1'b0;
      keep_valid_q  <= 1'b0;
      pick_valid_q  <= 1'b0;
      weigh_valid_q <= 1'b0;
    end else begin
      read_valid_q  <= issue;
      keep_valid_q  <= read_valid_q;
      pick_valid_q  <= keep_valid_q;
      weigh_valid_q <= pick_valid_q && weighted;
    end
  end

  always_ff @(posedge clk) begin
    read_row_q <= RelTable[row_q];
    keep_row_q <= read_row_q;
    keep_q <= keep;
    pick_row_q <= keep_row_q;
    pick_q <= pick;
    pick_info_q <= pick_info;
    pick_top_q <= pick_top;
    weigh_row_q <= pick_row_q;
    weigh_q <= pick_q & pick_top_q;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      weight_q[lane] <= WeightW'($countones(pick_row_q[lane]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remain_q <= '0;
      info_left_q <= '0;
      top_left_q <= '0;
    end else if (state == SizeMode) begin
      remain_q <= pc_on_q ? k_q + UciKW'(UciPcNum) : k_q;
      info_left_q <= weighted ? k_q + UciKW'(1) : k_q;
      top_left_q <= k_q;
    end else if (keep_valid_q) begin
      remain_q <= UciKW'(kept_count) >= remain_q ? '0 : remain_q - UciKW'(kept_count);
      info_left_q <= UciKW'(kept_count) >= info_left_q ? '0 : info_left_q - UciKW'(kept_count);
      top_left_q <= UciKW'(kept_count) >= top_left_q ? '0 : top_left_q - UciKW'(kept_count);
    end
  end

  logic [UciNMax-1:0] info_q;
  logic [UciNMax-1:0] pc_q;

  // Stage 5: lightest of the K most reliable, ties to the more reliable
  logic [WeightW-1:0] best_weight_q;
  logic [UciNAddrW-1:0] best_row_q;
  logic [WeightW-1:0] row_weight;
  logic [UciNAddrW-1:0] row_lightest;
  logic row_any;

  // The lanes are compared in a tree of pairs, in which the later lane of a
  // pair wins only by a lower weight. A chain over the eight lanes misses the
  // clock in the whole design.
  typedef struct packed {
    logic any;
    logic [WeightW-1:0] weight;
    logic [UciNAddrW-1:0] row;
  } light_t;

  always_comb begin
    light_t [Lanes-1:0] light;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      light[lane].any = weigh_q[lane];
      light[lane].weight = weigh_q[lane] ? weight_q[lane] : '1;
      light[lane].row = weigh_q[lane] ? weigh_row_q[lane] : '0;
    end
    for (int unsigned width = Lanes / 2; width >= 1; width = width / 2) begin
      for (int unsigned pair = 0; pair < width; pair++) begin
        if (light[2*pair+1].any
            && (!light[2*pair].any || light[2*pair+1].weight < light[2*pair].weight)) begin
          light[pair] = light[2*pair+1];
        end else begin
          light[pair] = light[2*pair];
        end
      end
    end
    row_weight = light[0].weight;
    row_lightest = light[0].row;
    row_any = light[0].any;
  end

  always_ff @(posedge clk) begin
    if (state == SizeLog) begin
      best_weight_q <= '1;
      best_row_q <= '0;
    end else if (weigh_valid_q && row_any && row_weight < best_weight_q) begin
      best_weight_q <= row_weight;
      best_row_q <= row_lightest;
    end
  end

  // Bitmaps
  always_ff @(posedge clk) begin
    if (state == SizeLog) begin
      info_q <= '0;
      pc_q   <= '0;
    end else if (pick_valid_q) begin
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        if (pick_q[lane] && pick_info_q[lane]) begin
          info_q[pick_row_q[lane]] <= 1'b1;
        end
        if (pick_q[lane] && !pick_info_q[lane]) begin
          pc_q[pick_row_q[lane]] <= 1'b1;
        end
      end
    end else if (state == PcMove) begin
      info_q[best_row_q] <= 1'b0;
      pc_q[best_row_q]   <= 1'b1;
    end
  end

  // CONTROL
  logic walk_done;
  logic rsp_taken;

  assign walk_done = !issue && !read_valid_q && !keep_valid_q && !pick_valid_q && !weigh_valid_q;
  assign rsp_taken = state == Respond && (owner == OwnerSrch ? srch_port.rsp_ready : gen_port.rsp_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= Idle;
      owner <= OwnerGen;
    end else if (state != Idle && owner_flush) begin
      state <= Idle;
    end else begin
      unique case (state)
        Idle: begin
          if (accept) begin
            state <= SizeLog;
            owner <= grant_srch ? OwnerSrch : OwnerGen;
          end
        end
        SizeLog: state <= SizeN;
        SizeN: state <= SizeMode;
        SizeMode: state <= Walk;
        Walk: begin
          if (!issue) begin
            state <= Drain;
          end
        end
        Drain: begin
          if (walk_done) begin
            state <= weighted ? PcMove : Respond;
          end
        end
        PcMove: state <= Respond;
        Respond: begin
          if (rsp_taken) begin
            state <= Idle;
          end
        end
        default: state <= Idle;
      endcase
    end
  end

  // RESPONSE
  assign gen_port.rsp_valid = state == Respond && owner == OwnerGen;
  assign gen_port.rsp.n_log2 = n_log2_q;
  assign gen_port.rsp.mode = mode_q;
  assign gen_port.rsp.info = info_q;
  assign gen_port.rsp.pc = pc_q;

  assign srch_port.rsp_valid = state == Respond && owner == OwnerSrch;
  assign srch_port.rsp.n_log2 = n_log2_q;
  assign srch_port.rsp.mode = mode_q;
  assign srch_port.rsp.info = info_q;
  assign srch_port.rsp.pc = pc_q;

endmodule
