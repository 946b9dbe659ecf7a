// Rate matcher: sub-block interleaving, bit selection, coded-bit interleaving, scrambling and QPSK bit pairs.
module hps_rm
  import hps_pkg::*;
  import hps_rom_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          hps_slot_if.sink  slot_bus,
          hps_cw_if.sink    codeword,
          hps_sym_if.source sym
);

  localparam int unsigned GoldW = 31;
  localparam int unsigned GoldAdvance = 1600;
  localparam int unsigned SubBlocks = 32;
  localparam int unsigned SubBlockW = $clog2(SubBlocks);
  localparam int unsigned ShiftW = 3;  // n - 5, 0..5
  localparam int unsigned ChunkW = 64;
  localparam int unsigned ChunkLog2 = $clog2(ChunkW);
  localparam int unsigned PairsW = UciEW - 1;  // E / 2 up to 4,096
  localparam int unsigned IndexW = UciEW - 1;  // index into the E_r selected bits of a block
  localparam int unsigned SideW = 8;  // interleaver side T, up to 128
  localparam int unsigned SideSearchW = SideW - 1;
  localparam int unsigned Lanes = 2;

  typedef logic [GoldW-1:0][GoldW-1:0] gold_matrix_t;
  typedef logic [PbchNuNum-1:0][GoldW-1:0] pbch_x1_table_t;
  typedef logic [PbchNuNum-1:0][PbchCellW-1:0][GoldW-1:0] pbch_x2_table_t;
  typedef logic [UciTMax-1:0][UciEW-1:0] triangle_table_t;

  typedef enum logic [2:0] {
    Idle,
    Size,
    Prepare,
    Issue,
    Drain
  } phase_e;

  // GOLD SEQUENCE
  function automatic logic [GoldW-1:0] x1_step(input logic [GoldW-1:0] x);
    return {x[0] ^ x[3], x[GoldW-1:1]};
  endfunction

  function automatic logic [GoldW-1:0] x2_step(input logic [GoldW-1:0] x);
    return {x[0] ^ x[1] ^ x[2] ^ x[3], x[GoldW-1:1]};
  endfunction

  function automatic logic [GoldW-1:0] x1_advanced();
    logic [GoldW-1:0] x = GoldW'(1);
    for (int unsigned step = 0; step < GoldAdvance; step++) begin
      x = x1_step(x);
    end
    return x;
  endfunction

  // Row j is the x2 state 1600 steps after the unit state e_j
  function automatic gold_matrix_t x2_jump_matrix();
    gold_matrix_t matrix;
    logic [GoldW-1:0] x;
    for (int unsigned column = 0; column < GoldW; column++) begin
      x = GoldW'(1) << column;
      for (int unsigned step = 0; step < GoldAdvance; step++) begin
        x = x2_step(x);
      end
      matrix[column] = x;
    end
    return matrix;
  endfunction

  localparam logic [GoldW-1:0] X1Start = x1_advanced();
  localparam gold_matrix_t X2Jump = x2_jump_matrix();

  function automatic logic [GoldW-1:0] x2_jump(input logic [CinitW-1:0] c_init);
    logic [GoldW-1:0] x = '0;
    for (int unsigned column = 0; column < GoldW; column++) begin
      if (c_init[column]) begin
        x = x ^ X2Jump[column];
      end
    end
    return x;
  endfunction

  // PBCH GOLD START
  // A PBCH job starts its sequence at index 1,600 + 864 nu with c_init =
  // N_ID^cell, so x1 takes one of eight constant states and x2 one of eight
  // jump matrices, each of ten columns because the cell fits in ten bits.
  function automatic pbch_x1_table_t pbch_x1_table();
    pbch_x1_table_t table_out;
    logic [GoldW-1:0] x = GoldW'(1);
    for (int unsigned step = 0; step < GoldAdvance; step++) begin
      x = x1_step(x);
    end
    for (int unsigned nu = 0; nu < PbchNuNum; nu++) begin
      table_out[nu] = x;
      for (int unsigned step = 0; step < PbchE; step++) begin
        x = x1_step(x);
      end
    end
    return table_out;
  endfunction

  function automatic pbch_x2_table_t pbch_x2_table();
    pbch_x2_table_t table_out;
    logic [GoldW-1:0] x;
    for (int unsigned column = 0; column < PbchCellW; column++) begin
      x = GoldW'(1) << column;
      for (int unsigned step = 0; step < GoldAdvance; step++) begin
        x = x2_step(x);
      end
      for (int unsigned nu = 0; nu < PbchNuNum; nu++) begin
        table_out[nu][column] = x;
        for (int unsigned step = 0; step < PbchE; step++) begin
          x = x2_step(x);
        end
      end
    end
    return table_out;
  endfunction

  localparam pbch_x1_table_t PbchX1 = pbch_x1_table();
  localparam pbch_x2_table_t PbchX2 = pbch_x2_table();

  function automatic logic [GoldW-1:0] pbch_x2_jump(input logic [PbchCellW-1:0] cell_id,
                                                    input logic [PbchNuW-1:0] nu);
    logic [GoldW-1:0] x = '0;
    for (int unsigned column = 0; column < PbchCellW; column++) begin
      if (cell_id[column]) begin
        x = x ^ PbchX2[nu][column];
      end
    end
    return x;
  endfunction

  // SUB-BLOCK INTERLEAVER
  function automatic logic [UciNAddrW-1:0] subblock_index(input logic [UciNAddrW-1:0] n,
                                                          input logic [ShiftW-1:0] shift);
    logic [SubBlockW-1:0] block = SubBlockW'(n >> shift);
    logic [UciNAddrW-1:0] low_mask = ~({UciNAddrW{1'b1}} << shift);
    return (UciNAddrW'(SUBBLOCK_PATTERN[block]) << shift) | (n & low_mask);
  endfunction

  // INTERLEAVER SIDE TABLE
  // Entry t is t (t + 1) / 2, the size of a triangle of side t
  function automatic triangle_table_t triangle_table();
    triangle_table_t table_out;
    for (int unsigned side = 0; side < UciTMax; side++) begin
      table_out[side] = UciEW'(side * (side + 1) / 2);
    end
    return table_out;
  endfunction

  localparam triangle_table_t Triangle = triangle_table();

  function automatic logic gen_killed(input gen_job_t held, input logic kill_valid,
                                      input logic [SlotW-1:0] kill_slot);
    return kill_valid && held.desc.slot == kill_slot && held.meta.status == StOk;
  endfunction

  // JOB
  phase_e phase;
  logic gen_kill;
  gen_job_t job_q;
  logic [UciBlocks-1:0][UciNMax-1:0] buffer_q;
  logic [NLog2W-1:0] n_log2_q;
  rm_mode_e mode_q;
  logic [ShiftW-1:0] shift_q;
  logic uci_q;
  logic pbch_q;
  logic [PbchNuW-1:0] nu_q;
  logic [UciEW-1:0] e_block_q;  // E_r, or E for PDCCH
  logic [UciEW-1:0] e_pdcch_in;
  logic expect_more_q;  // block 1 of the job not yet taken
  logic have_second_q;
  logic accept;
  logic accept_first;
  logic accept_second;
  logic kill_job;
  logic advance;
  logic last_taken;

  // Output beat
  logic out_valid_q;
  logic out_has_symbol_q;
  logic out_last_q;
  logic [Lanes-1:0] out_bits_q;
  status_e out_status_q;

  assign accept = codeword.valid && codeword.ready;
  assign e_pdcch_in = UciEW'(e_of_al(codeword.job.desc.al));
  assign accept_first = accept && !expect_more_q;
  assign accept_second = accept && expect_more_q;
  assign codeword.ready = phase == Idle || expect_more_q;
  assign gen_kill = slot_bus.kill.valid && slot_bus.kill.gen_en;
  assign kill_job = phase != Idle && gen_killed(job_q, gen_kill, slot_bus.kill.gen_slot);
  assign advance = !out_valid_q || sym.ready;
  assign last_taken = out_valid_q && out_last_q && sym.ready;

  always_ff @(posedge clk) begin
    if (accept_first) begin
      job_q <= codeword.job;
      if (gen_killed(codeword.job, gen_kill, slot_bus.kill.gen_slot)) begin
        job_q.meta.status <= slot_bus.kill.status;
      end
      buffer_q[0] <= codeword.codeword;
      n_log2_q <= codeword.cons.n_log2;
      mode_q <= codeword.cons.mode;
      shift_q <= ShiftW'(codeword.cons.n_log2 - NLog2W'(NLog2Min));
      uci_q <= codeword.job.desc.kind == KindUci;
      pbch_q <= codeword.job.desc.kind == KindPbch;
      nu_q <= codeword.job.desc.pbch.lmax == Lmax4 ? {1'b0, codeword.job.desc.pbch.ssb[1:0]} :
          codeword.job.desc.pbch.ssb[PbchNuW-1:0];
      unique case (codeword.job.desc.kind)
        KindUci: e_block_q <= codeword.blk.e;
        KindPbch: e_block_q <= UciEW'(PbchE);
        default: e_block_q <= e_pdcch_in;
      endcase
    end else if (kill_job) begin
      job_q.meta.status <= slot_bus.kill.status;
    end
    if (accept_second) begin
      buffer_q[1] <= codeword.codeword;
    end
  end

  // Block 1 of a job is taken while block 0 is read out, and a job closed
  // early by a kill still takes its block 1 before the next job starts.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_more_q <= 1'b0;
      have_second_q <= 1'b0;
    end else if (accept_first) begin
      expect_more_q <= !codeword.last;
      have_second_q <= 1'b0;
    end else if (accept_second) begin
      expect_more_q <= !codeword.last;
      have_second_q <= 1'b1;
    end
  end

  // INTERLEAVER SIDE SEARCH
  // Binary search for the least T with T (T + 1) / 2 >= E_r, one bit a cycle
  logic [SideSearchW-1:0] below_q;  // largest t with t (t + 1) / 2 < E_r, so far
  logic [$clog2(SideSearchW)-1:0] search_bit_q;
  logic [SideSearchW-1:0] probe;
  logic [SideW-1:0] side;

  assign probe = below_q | (SideSearchW'(1) << search_bit_q);
  assign side  = SideW'(below_q) + SideW'(1);

  always_ff @(posedge clk) begin
    if (accept_first) begin
      below_q <= '0;
      search_bit_q <= $clog2(SideSearchW)'(SideSearchW - 1);
    end else if (phase == Size) begin
      if (Triangle[probe] < e_block_q) begin
        below_q <= probe;
      end
      search_bit_q <= search_bit_q - $clog2(SideSearchW)'(1);
    end
  end

  // BIT SELECTION AND SCRAMBLING STATE
  logic [PairsW-1:0] pairs_left_q;
  logic [GoldW-1:0] x1_q;
  logic [GoldW-1:0] x2_q;
  logic [UciNAddrW-1:0] offset_q;  // y position of selected bit 0
  logic [UciNAddrW-1:0] mask_q;
  logic [SideW-1:0] side_q;
  logic [UciNMax:0] n_size;
  logic [CinitW-1:0] c_init;
  logic issue;
  logic issue_close;

  assign n_size = (UciNMax + 1)'(1) << n_log2_q;

  always_comb begin
    if (uci_q) begin
      c_init = uci_c_init_of(job_q.meta.cfg.uci_rnti, job_q.meta.cfg.uci_nid);
    end else begin
      c_init = c_init_of(job_q.meta.cfg.n_rnti, job_q.meta.cfg.n_id);
    end
  end

  always_ff @(posedge clk) begin
    if (phase == Prepare) begin
      x1_q <= pbch_q ? PbchX1[nu_q] : X1Start;
      x2_q <= pbch_q ? pbch_x2_jump(job_q.desc.pbch.cell_id, nu_q) : x2_jump(c_init);
      offset_q <= mode_q == RmPuncture ? UciNAddrW'(n_size - (UciNMax + 1)'(e_block_q)) : '0;
      mask_q <= UciNAddrW'(n_size - (UciNMax + 1)'(1));
      side_q <= side;
    end else if (issue && !issue_close) begin
      x1_q <= x1_step(x1_step(x1_q));
      x2_q <= x2_step(x2_step(x2_q));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pairs_left_q <= '0;
    end else if (phase == Prepare) begin
      pairs_left_q <= uci_q ? PairsW'(job_q.desc.e >> 1) : PairsW'(e_block_q >> 1);
    end else if (issue && !issue_close) begin
      pairs_left_q <= pairs_left_q - PairsW'(1);
    end
  end

  // CODED-BIT INTERLEAVER WALK
  // Lane 0 reads selected bit index_q of block block_q, at row i and column
  // col_q of the triangle. The walk goes down a column while the next row is
  // long enough and its index is below E_r, and each row down adds the row
  // length T - i (step_q). Two steps are taken a cycle, so the four ways of
  // taking them are found side by side. PDCCH bits are read in order.
  logic [IndexW-1:0] index_q;
  logic [SideW-1:0] step_q;  // T - i
  logic [SideW-1:0] rows_q;  // rows below row i in column col_q
  logic [SideW-1:0] col_q;
  logic [SideW-1:0] cols_q;  // T - 1 - col_q
  logic [SideW:0] col_side_q;  // col_q + 1 + T, index of row 1 of the next column
  logic block_q;
  logic [UciEW-1:0] left_q;  // bits of the block from lane 0 on

  logic [UciEW-1:0] one_down;
  logic [UciEW-1:0] two_down;
  logic [UciEW-1:0] next_col_down;
  logic go_down;
  logic go_down_twice;
  logic go_next_col_down;
  logic straddle;
  logic block_end;
  logic need_second;
  logic [Lanes-1:0][IndexW-1:0] lane_index;
  logic [Lanes-1:0] lane_block;

  assign one_down = UciEW'(index_q) + UciEW'(step_q);
  assign two_down = UciEW'(index_q) + UciEW'({step_q, 1'b0}) - UciEW'(1);
  assign next_col_down = UciEW'(col_side_q);
  assign go_down = rows_q != '0 && one_down < e_block_q;
  assign go_down_twice = rows_q >= SideW'(2) && two_down < e_block_q;
  assign go_next_col_down = cols_q >= SideW'(2) && next_col_down < e_block_q;
  assign straddle = left_q == UciEW'(1);
  assign block_end = left_q == UciEW'(2);
  assign need_second = uci_q && (block_q || straddle);

  always_comb begin
    lane_index[0] = index_q;
    lane_block[0] = block_q;
    lane_block[1] = block_q || (uci_q && straddle);
    if (!uci_q) begin
      lane_index[1] = index_q + IndexW'(1);
    end else if (straddle) begin
      lane_index[1] = '0;
    end else if (go_down) begin
      lane_index[1] = IndexW'(one_down);
    end else begin
      lane_index[1] = IndexW'(col_q) + IndexW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (phase == Prepare) begin
      index_q <= '0;
      step_q <= side;
      rows_q <= side - SideW'(1);
      col_q <= '0;
      cols_q <= side - SideW'(1);
      col_side_q <= (SideW + 1)'(side) + (SideW + 1)'(1);
      block_q <= 1'b0;
      left_q <= e_block_q;
    end else if (issue && !issue_close) begin
      left_q <= left_q - UciEW'(2);
      if (!uci_q) begin
        index_q <= index_q + IndexW'(2);
      end else if (straddle) begin
        // lane 1 took row 0 of block 1, so lane 0 goes on at row 1
        index_q <= IndexW'(side_q);
        step_q <= side_q - SideW'(1);
        rows_q <= side_q - SideW'(2);
        col_q <= '0;
        cols_q <= side_q - SideW'(1);
        col_side_q <= (SideW + 1)'(side_q) + (SideW + 1)'(1);
        block_q <= 1'b1;
        left_q <= e_block_q - UciEW'(1);
      end else if (block_end) begin
        index_q <= '0;
        step_q <= side_q;
        rows_q <= side_q - SideW'(1);
        col_q <= '0;
        cols_q <= side_q - SideW'(1);
        col_side_q <= (SideW + 1)'(side_q) + (SideW + 1)'(1);
        block_q <= 1'b1;
        left_q <= e_block_q;
      end else if (go_down && go_down_twice) begin
        index_q <= IndexW'(two_down);
        step_q  <= step_q - SideW'(2);
        rows_q  <= rows_q - SideW'(2);
      end else if (go_down) begin
        index_q <= IndexW'(col_q) + IndexW'(1);
        step_q <= side_q;
        rows_q <= cols_q - SideW'(1);
        col_q <= col_q + SideW'(1);
        cols_q <= cols_q - SideW'(1);
        col_side_q <= col_side_q + (SideW + 1)'(1);
      end else if (go_next_col_down) begin
        index_q <= IndexW'(next_col_down);
        step_q <= side_q - SideW'(1);
        rows_q <= cols_q - SideW'(2);
        col_q <= col_q + SideW'(1);
        cols_q <= cols_q - SideW'(1);
        col_side_q <= col_side_q + (SideW + 1)'(1);
      end else begin
        index_q <= IndexW'(col_q) + IndexW'(2);
        step_q <= side_q;
        rows_q <= cols_q - SideW'(2);
        col_q <= col_q + SideW'(2);
        cols_q <= cols_q - SideW'(2);
        col_side_q <= col_side_q + (SideW + 1)'(2);
      end
    end
  end

  // A pair that needs block 1 waits for it, unless the job is closing
  assign issue = phase == Issue && advance && !kill_job &&
      (issue_close || !need_second || have_second_q);
  assign issue_close = job_q.meta.status != StOk;

  // PAIR PIPELINE
  // Stage 1: selected bit indices and scrambling bits
  logic index_valid_q;
  logic index_close_q;
  logic index_last_q;
  logic [Lanes-1:0][IndexW-1:0] index_lane_q;
  logic [Lanes-1:0] index_block_q;
  logic [Lanes-1:0] index_gold_q;

  // Stage 2: codeword positions J(y)
  logic map_valid_q;
  logic map_close_q;
  logic map_last_q;
  logic [Lanes-1:0][UciNAddrW-1:0] map_d_q;
  logic [Lanes-1:0] map_block_q;
  logic [Lanes-1:0] map_gold_q;
  logic [Lanes-1:0][UciNAddrW-1:0] y_index;

  // Stage 3: codeword chunk of each lane
  logic chunk_valid_q;
  logic chunk_close_q;
  logic chunk_last_q;
  logic [Lanes-1:0][ChunkW-1:0] chunk_bits_q;
  logic [Lanes-1:0][ChunkLog2-1:0] chunk_offset_q;
  logic [Lanes-1:0] chunk_gold_q;
  logic [Lanes-1:0] pair_bits;

  // Repetition wraps at N by the mask, and puncturing starts at N - E_r
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      y_index[lane] = (UciNAddrW'(index_lane_q[lane]) + offset_q) & mask_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || kill_job) begin
      index_valid_q <= 1'b0;
      map_valid_q   <= 1'b0;
      chunk_valid_q <= 1'b0;
    end else if (advance) begin
      index_valid_q <= issue;
      map_valid_q   <= index_valid_q;
      chunk_valid_q <= map_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      index_close_q <= issue_close;
      index_last_q  <= issue_close || pairs_left_q == PairsW'(1);
      index_lane_q  <= lane_index;
      index_block_q <= lane_block;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        index_gold_q[lane] <= x1_q[lane] ^ x2_q[lane];
      end

      map_close_q <= index_close_q;
      map_last_q  <= index_last_q;
      map_gold_q  <= index_gold_q;
      map_block_q <= index_block_q;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        map_d_q[lane] <= subblock_index(y_index[lane], shift_q);
      end

      chunk_close_q <= map_close_q;
      chunk_last_q  <= map_last_q;
      chunk_gold_q  <= map_gold_q;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        chunk_bits_q[lane] <=
            buffer_q[map_block_q[lane]][map_d_q[lane][UciNAddrW-1:ChunkLog2]*ChunkW+:ChunkW];
        chunk_offset_q[lane] <= map_d_q[lane][ChunkLog2-1:0];
      end
    end
  end

  // f_2i goes to bit 1 of the pair
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      pair_bits[Lanes-1-lane] = chunk_bits_q[lane][chunk_offset_q[lane]] ^ chunk_gold_q[lane];
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (advance) begin
      out_valid_q <= chunk_valid_q && !kill_job;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && chunk_valid_q) begin
      out_has_symbol_q <= !chunk_close_q;
      out_last_q <= chunk_last_q;
      out_bits_q <= chunk_close_q ? '0 : pair_bits;
      out_status_q <= job_q.meta.status;
    end
  end

  // Code construction and block sizes other than E_r are not needed after encoding
  logic unused_cons;
  assign unused_cons = ^{codeword.cons.info, codeword.cons.pc, codeword.blk.two_blocks,
                         codeword.blk.filler, codeword.blk.long_crc, codeword.blk.k,
                         codeword.block};

  assign sym.valid = out_valid_q;
  assign sym.beat.has_symbol = out_has_symbol_q;
  assign sym.beat.last = out_last_q;
  assign sym.beat.bits = out_bits_q;

  always_comb begin
    sym.beat.job = job_q;
    sym.beat.job.meta.status = out_status_q;
  end

  // PHASES
  // A kill flushes the pairs in flight and the job closes with one beat, unless its
  // final pair already waits in the output register.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= Idle;
    end else if (last_taken) begin
      phase <= Idle;
    end else if (kill_job) begin
      phase <= out_valid_q && out_last_q ? Drain : Issue;
    end else begin
      unique case (phase)
        Idle: begin
          if (accept_first) begin
            phase <= codeword.job.desc.kind == KindUci && codeword.job.meta.status == StOk ?
                Size : Prepare;
          end
        end
        Size: begin
          if (search_bit_q == '0) begin
            phase <= Prepare;
          end
        end
        Prepare: phase <= Issue;
        Issue: begin
          if (issue && (issue_close || pairs_left_q == PairsW'(1))) begin
            phase <= Drain;
          end
        end
        default: begin
        end
      endcase
    end
  end

endmodule
