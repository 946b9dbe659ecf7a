// Rate matcher: sub-block interleaving, bit selection, Gold scrambling and QPSK bit pairs.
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
  localparam int unsigned Blocks = 32;
  localparam int unsigned BlockW = $clog2(Blocks);
  localparam int unsigned ShiftW = 3;  // n - 5, 0..4
  localparam int unsigned ChunkW = 64;
  localparam int unsigned ChunkLog2 = $clog2(ChunkW);
  localparam int unsigned PairsW = EW - 1;  // E / 2 up to 864
  localparam int unsigned Lanes = 2;

  typedef logic [GoldW-1:0][GoldW-1:0] gold_matrix_t;

  typedef enum logic [1:0] {
    Idle,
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

  // SUB-BLOCK INTERLEAVER
  function automatic logic [NAddrW-1:0] subblock_index(input logic [NAddrW-1:0] n,
                                                       input logic [ShiftW-1:0] shift);
    logic [BlockW-1:0] block = BlockW'(n >> shift);
    logic [NAddrW-1:0] low_mask = ~({NAddrW{1'b1}} << shift);
    return (NAddrW'(SUBBLOCK_PATTERN[block]) << shift) | (n & low_mask);
  endfunction

  function automatic logic gen_killed(input gen_job_t held, input logic kill_valid,
                                      input logic [SlotW-1:0] kill_slot);
    return kill_valid && held.desc.slot == kill_slot && held.meta.status == StOk;
  endfunction

  // JOB
  phase_e phase;
  logic gen_kill;
  gen_job_t job_q;
  logic [NMax-1:0] buffer_q;
  logic [NLog2W-1:0] n_log2_q;
  rm_mode_e mode_q;
  logic [ShiftW-1:0] shift_q;
  logic accept;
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
  assign codeword.ready = phase == Idle;
  assign gen_kill = slot_bus.kill.valid && slot_bus.kill.gen_en;
  assign kill_job = phase != Idle && gen_killed(job_q, gen_kill, slot_bus.kill.gen_slot);
  assign advance = !out_valid_q || sym.ready;
  assign last_taken = out_valid_q && out_last_q && sym.ready;

  always_ff @(posedge clk) begin
    if (accept) begin
      job_q <= codeword.job;
      if (gen_killed(codeword.job, gen_kill, slot_bus.kill.gen_slot)) begin
        job_q.meta.status <= slot_bus.kill.status;
      end
      buffer_q <= codeword.codeword;
      n_log2_q <= codeword.cons.n_log2;
      mode_q   <= codeword.cons.mode;
      shift_q  <= ShiftW'(codeword.cons.n_log2 - NLog2W'(NLog2Min));
    end else if (kill_job) begin
      job_q.meta.status <= slot_bus.kill.status;
    end
  end

  // BIT SELECTION AND SCRAMBLING STATE
  logic [NAddrW-1:0] y_index_q;  // y position of e_2i
  logic [PairsW-1:0] pairs_left_q;
  logic [GoldW-1:0] x1_q;
  logic [GoldW-1:0] x2_q;
  logic [EW-1:0] e_size;
  logic [EW:0] n_size;
  logic issue;
  logic issue_close;
  logic [NAddrW-1:0] y_next;

  assign e_size = e_of_al(job_q.desc.al);
  assign n_size = (EW + 1)'(1) << n_log2_q;
  assign issue = phase == Issue && advance && !kill_job;
  assign issue_close = issue && job_q.meta.status != StOk;

  // Repetition wraps at N, the other modes never reach it
  always_comb begin
    y_next = y_index_q + NAddrW'(Lanes);
    if (mode_q == RmRepeat && (EW + 1)'(y_index_q) + (EW + 1)'(Lanes) == n_size) begin
      y_next = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (phase == Prepare) begin
      x1_q <= X1Start;
      x2_q <= x2_jump(c_init_of(job_q.meta.cfg.n_rnti, job_q.meta.cfg.n_id));
      y_index_q <= mode_q == RmPuncture ? NAddrW'(n_size - (EW + 1)'(e_size)) : '0;
    end else if (issue && !issue_close) begin
      x1_q <= x1_step(x1_step(x1_q));
      x2_q <= x2_step(x2_step(x2_q));
      y_index_q <= y_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pairs_left_q <= '0;
    end else if (phase == Prepare) begin
      pairs_left_q <= PairsW'(e_size >> 1);
    end else if (issue && !issue_close) begin
      pairs_left_q <= pairs_left_q - PairsW'(1);
    end
  end

  // PAIR PIPELINE
  // Stage 1: y positions and scrambling bits
  logic index_valid_q;
  logic index_close_q;
  logic index_last_q;
  logic [Lanes-1:0][NAddrW-1:0] index_y_q;
  logic [Lanes-1:0] index_gold_q;

  // Stage 2: codeword positions J(n)
  logic map_valid_q;
  logic map_close_q;
  logic map_last_q;
  logic [Lanes-1:0][NAddrW-1:0] map_d_q;
  logic [Lanes-1:0] map_gold_q;

  // Stage 3: codeword chunk of each lane
  logic chunk_valid_q;
  logic chunk_close_q;
  logic chunk_last_q;
  logic [Lanes-1:0][ChunkW-1:0] chunk_bits_q;
  logic [Lanes-1:0][ChunkLog2-1:0] chunk_offset_q;
  logic [Lanes-1:0] chunk_gold_q;
  logic [Lanes-1:0] pair_bits;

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
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        index_y_q[lane] <= y_index_q + NAddrW'(lane);
        index_gold_q[lane] <= x1_q[lane] ^ x2_q[lane];
      end

      map_close_q <= index_close_q;
      map_last_q  <= index_last_q;
      map_gold_q  <= index_gold_q;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        map_d_q[lane] <= subblock_index(index_y_q[lane], shift_q);
      end

      chunk_close_q <= map_close_q;
      chunk_last_q  <= map_last_q;
      chunk_gold_q  <= map_gold_q;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        chunk_bits_q[lane]   <= buffer_q[map_d_q[lane][NAddrW-1:ChunkLog2]*ChunkW+:ChunkW];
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

  // The information set is not needed after encoding
  logic unused_info;
  assign unused_info = ^codeword.cons.info;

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
          if (accept) begin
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
