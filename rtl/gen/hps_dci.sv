// Generate job preparation: descriptor check, CRC attach, PBCH payload and UCI segmentation.
module hps_dci
  import hps_pkg::*;
  import hps_rom_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          hps_slot_if.sink       slot_bus,
          hps_gen_job_if.sink    job_in,
          hps_pay_if.reader      pay,
          hps_gen_cons_if.client cons,
          hps_cbits_if.source    cbits
);

  localparam int unsigned ChunkW = 16;  // CRC input bits and interleaver entries a cycle
  localparam int unsigned Chunks = (CrcW + AMax + ChunkW - 1) / ChunkW;
  localparam int unsigned StreamW = Chunks * ChunkW;
  localparam int unsigned ChunkIdxW = $clog2(Chunks + 1);
  localparam int unsigned LaneCountW = $clog2(ChunkW + 1);
  localparam int unsigned KWide = KW + 1;  // A + 24 before the range check
  localparam int unsigned CceSumW = CceW + 1;
  localparam logic [CrcW-1:0] CrcPoly = 24'hB2B117;  // gCRC24C without the x^24 term

  localparam int unsigned PayloadW = UciPayloadWordW;
  localparam int unsigned WordIdxW = UciPayloadWordIdxW;
  localparam int unsigned WordBitW = $clog2(PayloadW);
  localparam int unsigned BlockWords = (UciKMax + PayloadW - 1) / PayloadW;  // 16
  localparam int unsigned BuildW = (BlockWords + 1) * PayloadW;  // payload words and the CRC word
  localparam int unsigned BuildIdxW = $clog2(BlockWords + 1);
  localparam int unsigned PadW = WordBitW;
  localparam int unsigned LlrSumW = UciEW + 1;
  localparam logic [UciCrcLongW-1:0] Crc11Poly = 11'h621;  // D^11 + D^10 + D^9 + D^5 + 1
  localparam logic [UciCrcShortW-1:0] Crc6Poly = 6'h21;  // D^6 + D^5 + 1

  typedef enum logic [3:0] {
    Idle,
    Check,
    Crc,
    Link,
    Interleave,
    PbchMask,
    UciSize,
    UciStart,
    UciRead,
    UciCrc,
    UciAlign,
    Done
  } phase_e;

  // HELPERS
  function automatic logic gen_killed(input gen_job_t held, input logic kill_valid,
                                      input logic [SlotW-1:0] kill_slot);
    return kill_valid && held.desc.slot == kill_slot && held.meta.status == StOk;
  endfunction

  // One CRC register of width bits, right-aligned, takes the count lowest
  // input bits, highest first
  function automatic logic [CrcW-1:0] crc_step(
      input logic [CrcW-1:0] crc, input logic [CrcW-1:0] poly, input int unsigned width,
      input logic [PayloadW-1:0] bits, input int unsigned count);
    logic [CrcW-1:0] state = crc;
    for (int index = int'(count) - 1; index >= 0; index--) begin
      logic feedback;
      feedback = state[width-1] ^ bits[index];
      state = ({state[CrcW-2:0], 1'b0} ^ (feedback ? poly : '0)) & ~({CrcW{1'b1}} << width);
    end
    return state;
  endfunction

  function automatic logic [PayloadW-1:0] reverse_word(input logic [PayloadW-1:0] bits);
    logic [PayloadW-1:0] reversed;
    for (int unsigned index = 0; index < PayloadW; index++) begin
      reversed[index] = bits[PayloadW-1-index];
    end
    return reversed;
  endfunction

  // WORK SLOT
  phase_e phase;
  logic gen_kill;
  gen_job_t job_q;
  logic is_uci;
  logic is_pbch;
  logic bch_idle;
  logic kill_work;
  logic kill_out;
  logic leave;
  logic [KWide-1:0] k_wide;
  logic [ChunkIdxW-1:0] step_q;

  assign gen_kill = slot_bus.kill.valid && slot_bus.kill.gen_en;
  assign kill_work = phase != Idle && gen_killed(job_q, gen_kill, slot_bus.kill.gen_slot);
  assign is_uci = job_q.desc.kind == KindUci;
  assign is_pbch = job_q.desc.kind == KindPbch;
  assign k_wide = KWide'(job_q.desc.a) + KWide'(CrcW);
  assign job_in.ready = phase == Idle && bch_idle;

  // DESCRIPTOR CHECK
  logic descriptor_ok;
  logic [AlCodeW+1:0] al_cces;
  logic [EW:0] e_wide;

  assign al_cces = (AlCodeW + 2)'(al_of_code(job_q.desc.al));
  assign e_wide  = (EW + 1)'(e_of_al(job_q.desc.al));

  always_comb begin
    descriptor_ok = 1'b1;
    if (job_q.desc.a < UciAW'(AMin) || job_q.desc.a > UciAW'(AMax)) begin
      descriptor_ok = 1'b0;
    end
    if (job_q.desc.al > al_code_t'(AlNum - 1)) begin
      descriptor_ok = 1'b0;
    end else begin
      if ((EW + 1)'(k_wide) > e_wide) begin
        descriptor_ok = 1'b0;
      end
      if (CceSumW'(job_q.desc.cce) + CceSumW'(al_cces) > CceSumW'(CceNum)) begin
        descriptor_ok = 1'b0;
      end
    end
  end

  // UCI SIZES
  // Sizes and the simple range checks are registered in the check cycle, and
  // the K_r + n_PC <= E_r check follows in the size cycle.
  logic [UciAW-1:0] half_a;
  logic [UciKW-1:0] part;
  logic [LlrSumW-1:0] llr_end;
  uci_blk_t blk_next;
  uci_blk_t blk_q;
  logic [UciKW-1:0] part_q;  // A'/C, payload bits of a block with the filler
  logic [UciAW-1:0] half_q;  // A'/2
  logic uci_range_ok_q;
  logic pc_bits_q;
  logic uci_ok;

  assign half_a = UciAW'((UciAW + 1)'(job_q.desc.a) + (UciAW + 1)'(1) >> 1);
  assign blk_next.two_blocks = job_q.desc.a >= UciAW'(UciASegLong) ||
      (job_q.desc.a >= UciAW'(UciASegShort) && job_q.desc.e >= UciEW'(UciESeg));
  assign blk_next.filler = blk_next.two_blocks && job_q.desc.a[0];
  assign blk_next.long_crc = job_q.desc.a >= UciAW'(UciAShortCrc);
  assign part = blk_next.two_blocks ? UciKW'(half_a) : UciKW'(job_q.desc.a);
  assign blk_next.k = part + (blk_next.long_crc ? UciKW'(UciCrcLongW) : UciKW'(UciCrcShortW));
  assign blk_next.e = blk_next.two_blocks ? job_q.desc.e >> 1 : job_q.desc.e;
  assign llr_end = LlrSumW'({job_q.desc.llr_word, 2'b00}) + LlrSumW'(job_q.desc.e);

  always_ff @(posedge clk) begin
    if (phase == Check) begin
      blk_q <= blk_next;
      part_q <= part;
      half_q <= half_a;
      pc_bits_q <= !blk_next.long_crc;
      uci_range_ok_q <= job_q.desc.a >= UciAW'(UciAMin) && job_q.desc.a <= UciAW'(UciAMax) &&
          !job_q.desc.e[0] && job_q.desc.e >= UciEW'(UciEMin) && job_q.desc.e <= UciEW'(UciEMax) &&
          llr_end <= LlrSumW'(BankLlrs);
    end
  end

  assign uci_ok = uci_range_ok_q &&
      (UciEW + 1)'(blk_q.k) + (UciEW + 1)'(pc_bits_q ? UciPcNum : 0) <= (UciEW + 1)'(blk_q.e);

  // PBCH PAYLOAD
  // The payload is the MIB, the SFN's 4th to 1st LSB, the half-frame bit and
  // three bits that depend on L_max, with a-bar_0 at bit 31. It is interleaved
  // by wiring, because G is the same for every L_max.
  localparam int unsigned PbchTailW = 3;

  logic [PbchA-1:0] pbch_payload;
  logic [PbchA-1:0] pbch_interleaved;
  logic [PbchTailW-1:0] pbch_tail;

  assign pbch_tail = job_q.desc.pbch.lmax == Lmax64 ? job_q.desc.pbch.ssb[PbchSsbW-1-:PbchTailW] :
      {job_q.desc.pbch.kssb, 2'b00};
  assign pbch_payload = {job_q.desc.pbch.mib, job_q.desc.pbch.sfn4, job_q.desc.pbch.hrf, pbch_tail};

  for (genvar index = 0; index < PbchA; index++) begin : g_pbch_interleave
    localparam int unsigned Position = int'(pbch_position(index));
    assign pbch_interleaved[PbchA-1-Position] = pbch_payload[PbchA-1-index];
  end

  // PAYLOAD SCRAMBLING
  // A request is never withdrawn, so a job that is killed while its mask is
  // owed still takes the response, and no job is accepted until it has.
  hps_bch_if bch ();

  hps_bch u_bch (
      .clk  (clk),
      .rst_n(rst_n),
      .port (bch.server)
  );

  logic bch_req_q;
  logic bch_wait_q;
  logic bch_take;
  logic [PbchA-1:0] pbch_scrambled;

  assign bch.req_valid = bch_req_q;
  assign bch.req_bits = pbch_interleaved;
  assign bch.req_cell = job_q.desc.pbch.cell_id;
  assign bch.req_lmax = job_q.desc.pbch.lmax;
  assign bch.rsp_ready = bch_wait_q;
  assign bch_take = bch.rsp_valid && bch.rsp_ready;
  assign bch_idle = !bch_req_q && !bch_wait_q;
  assign pbch_scrambled = pbch_interleaved ^ bch.rsp_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bch_req_q  <= 1'b0;
      bch_wait_q <= 1'b0;
    end else begin
      if (phase == Check && is_pbch && job_q.meta.status == StOk && !kill_work) begin
        bch_req_q <= 1'b1;
      end else if (bch.req_ready) begin
        bch_req_q <= 1'b0;
      end
      if (bch.req_valid && bch.req_ready) begin
        bch_wait_q <= 1'b1;
      end else if (bch_take) begin
        bch_wait_q <= 1'b0;
      end
    end
  end

  // CRC STREAM
  // The stream is 24 ones and the A payload bits, right-aligned in StreamW bits. The
  // leading zeros leave a cleared CRC register unchanged. A PBCH job puts its
  // scrambled payload there once its mask is in, with no ones.
  logic [StreamW-1:0] stream_q;
  logic [StreamW-1:0] stream_init;
  logic [CrcW-1:0] crc_q;
  logic [KMax-1:0] keep_init;

  always_comb begin
    for (int unsigned index = 0; index < StreamW; index++) begin
      if (index < AMax && UciAW'(index) < job_q.desc.a) begin
        stream_init[index] = job_q.desc.payload[index];
      end else begin
        stream_init[index] = KWide'(index) >= KWide'(job_q.desc.a) && KWide'(index) < k_wide;
      end
    end
  end

  // Entry m of the 164-entry pattern survives for K when P(m) >= 164 - K
  always_comb begin
    for (int unsigned m = 0; m < KMax; m++) begin
      keep_init[m] = KWide'(CRC_IL_PATTERN[m]) + k_wide >= KWide'(KMax);
    end
  end

  // INTERLEAVER
  // c_i sits at bit K-1-i of {payload, CRC}, so entry m reads bit 163 - P(m) of
  // the 164-bit word for every K, and the entries dropped for K < 164 are
  // exactly those that would read above bit K-1.
  logic [KMax-1:0] c_word;
  logic [StreamW-1:0] c_permuted;
  logic [StreamW-1:0] pick_bits_q;
  logic [StreamW-1:0] pick_keep_q;
  logic [ChunkW-1:0] lane_bits;
  logic [ChunkW-1:0] lane_keep;
  logic [ChunkW-1:0] packed_bits;
  logic [LaneCountW-1:0] packed_count;
  logic packed_valid_q;
  logic [ChunkW-1:0] packed_bits_q;
  logic [LaneCountW-1:0] packed_count_q;
  logic [KMax-1:0] c_il_q;

  assign c_word = {job_q.desc.payload, crc_q ^ CrcW'(job_q.desc.rnti)};

  always_comb begin
    c_permuted = '0;
    for (int unsigned m = 0; m < KMax; m++) begin
      c_permuted[m] = c_word[KMax-1-int'(CRC_IL_PATTERN[m])];
    end
  end

  // Entries go from the top of the pattern down and enter c' at bit 0, so c'_0
  // ends at bit 0 and c'_{K-1} at bit K-1
  assign lane_bits = pick_bits_q[StreamW-1-:ChunkW];
  assign lane_keep = pick_keep_q[StreamW-1-:ChunkW];

  always_comb begin
    logic [LaneCountW-1:0] slot_index;
    packed_bits = '0;
    slot_index  = '0;
    for (int unsigned lane = 0; lane < ChunkW; lane++) begin
      if (lane_keep[lane]) begin
        packed_bits[slot_index[LaneCountW-2:0]] = lane_bits[lane];
        slot_index += LaneCountW'(1);
      end
    end
    packed_count = slot_index;
  end

  // CONSTRUCTION REQUEST
  logic req_pending_q;
  logic req_out_q;
  logic rsp_have_q;
  logic flush_q;
  gen_cons_rsp_t cons_q;
  logic rsp_take;
  logic req_raise;

  assign req_raise = job_q.meta.status == StOk &&
      ((phase == Check && !is_uci && (is_pbch || descriptor_ok)) || (phase == UciSize && uci_ok));
  assign cons.req_valid = req_pending_q;
  assign cons.req.kind = job_q.desc.kind;
  assign cons.req.k = is_uci ? blk_q.k : UciKW'(k_wide);
  assign cons.req.e = is_uci ? blk_q.e : UciEW'(e_of_al(job_q.desc.al));
  assign cons.rsp_ready = req_out_q;
  assign cons.flush = flush_q;
  assign rsp_take = cons.rsp_valid && cons.rsp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_pending_q <= 1'b0;
      req_out_q <= 1'b0;
      rsp_have_q <= 1'b0;
      flush_q <= 1'b0;
    end else begin
      flush_q <= kill_work && (req_pending_q || (req_out_q && !rsp_take));
      if (kill_work) begin
        req_pending_q <= 1'b0;
        req_out_q <= 1'b0;
      end else begin
        if (req_raise) begin
          req_pending_q <= 1'b1;
        end else if (cons.req_valid && cons.req_ready) begin
          req_pending_q <= 1'b0;
          req_out_q <= 1'b1;
        end
        if (rsp_take) begin
          req_out_q <= 1'b0;
        end
      end
      if (job_in.valid && job_in.ready) begin
        rsp_have_q <= 1'b0;
      end else if (rsp_take) begin
        rsp_have_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_take) begin
      cons_q <= cons.rsp;
    end
  end

  // UCI BLOCK BUILD
  // A block is read from the payload number in 64-bit windows that end at its
  // lowest bit, so every window but the first is full and the zeros above the
  // block leave the cleared CRC register unchanged. Window t from the top is
  // written reversed into word t of the build register, and the CRC into the
  // word after the last, which puts c_i at build bit i + pad.
  logic block_q;  // block in progress
  logic [WordBitW-1:0] shift_q;  // lowest payload bit of the block within its word
  logic [UciAW-1:0] top_q;  // payload bits from here up are not in the block
  logic [BuildIdxW-1:0] windows_q;  // U, 64-bit windows of the block
  logic [PadW-1:0] pad_q;
  logic [WordIdxW-1:0] read_word_q;
  logic [BuildIdxW:0] reads_left_q;
  logic [BuildIdxW-1:0] written_q;
  logic [BuildW-1:0] build_q;
  logic [UciCrcLongW-1:0] crc11_q;
  logic [UciCrcShortW-1:0] crc6_q;
  logic last_block;

  assign last_block = !is_uci || !blk_q.two_blocks || block_q || job_q.meta.status != StOk;

  // Payload reads, top word first, one more word than windows
  logic read_issue;
  logic [1:0] tag_valid_q;
  logic [1:0] tag_window_q;
  logic [1:0][WordIdxW-1:0] tag_word_q;

  assign read_issue = phase == UciRead && reads_left_q != '0;
  assign pay.rd_en = read_issue && read_word_q <= WordIdxW'(top_q >> WordBitW);
  assign pay.rd_entry = job_q.desc.pay_entry;
  assign pay.rd_word = read_word_q;

  always_ff @(posedge clk) begin
    if (!rst_n || phase != UciRead) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[0], read_issue};
    end
  end

  always_ff @(posedge clk) begin
    tag_word_q <= {tag_word_q[0], read_word_q};
    tag_window_q <= {
      tag_window_q[0], reads_left_q != (BuildIdxW + 1)'(windows_q) + (BuildIdxW + 1)'(1)
    };
  end

  // Words keep only the payload bits below top_q
  logic [PayloadW-1:0] word_mask;
  logic [PayloadW-1:0] word_q;
  logic [PayloadW-1:0] word_above_q;
  logic word_valid_q;
  logic [WordIdxW-1:0] top_word;
  logic [WordBitW-1:0] top_bit;

  assign top_word = WordIdxW'(top_q >> WordBitW);
  assign top_bit  = WordBitW'(top_q);

  always_comb begin
    if (tag_word_q[1] < top_word) begin
      word_mask = '1;
    end else if (tag_word_q[1] == top_word) begin
      word_mask = ~({PayloadW{1'b1}} << top_bit);
    end else begin
      word_mask = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || phase != UciRead) begin
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= tag_valid_q[1] && tag_window_q[1];
    end
  end

  always_ff @(posedge clk) begin
    if (tag_valid_q[1]) begin
      word_q <= pay.rd_data & word_mask;
      word_above_q <= word_q;
    end
  end

  // Window from the two latest words, ending at the block's lowest bit
  logic [PayloadW-1:0] window_q;
  logic window_valid_q;
  always_ff @(posedge clk) begin
    if (!rst_n || phase != UciRead) begin
      window_valid_q <= 1'b0;
    end else begin
      window_valid_q <= word_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (word_valid_q) begin
      window_q <= PayloadW'({word_above_q, word_q} >> shift_q);
    end
  end

  // CRC registers and the build register
  logic [PayloadW-1:0] crc_word;
  logic [PayloadW-1:0] fill;
  logic fill_en;
  logic [BuildIdxW-1:0] fill_at;

  always_comb begin
    crc_word = '0;
    for (int unsigned index = 0; index < UciCrcLongW; index++) begin
      if (blk_q.long_crc) begin
        crc_word[index] = crc11_q[UciCrcLongW-1-index];
      end else if (index < UciCrcShortW) begin
        crc_word[index] = crc6_q[UciCrcShortW-1-index];
      end
    end
  end

  assign fill_en = window_valid_q || phase == UciCrc;
  assign fill = window_valid_q ? reverse_word(window_q) : crc_word;
  assign fill_at = written_q;

  always_ff @(posedge clk) begin
    if (phase == UciStart) begin
      crc11_q <= '0;
      crc6_q  <= '0;
    end else if (window_valid_q) begin
      crc11_q <= UciCrcLongW'(crc_step(
          CrcW'(crc11_q), CrcW'(Crc11Poly), UciCrcLongW, window_q, PayloadW
      ));
      crc6_q <= UciCrcShortW'(crc_step(
          CrcW'(crc6_q), CrcW'(Crc6Poly), UciCrcShortW, window_q, PayloadW
      ));
    end
  end

  always_ff @(posedge clk) begin
    if (phase == UciStart) begin
      build_q <= '0;
    end else if (fill_en) begin
      for (int unsigned word = 0; word <= BlockWords; word++) begin
        if (fill_at == BuildIdxW'(word)) begin
          build_q[word*PayloadW+:PayloadW] <= fill;
        end
      end
    end else if (phase == UciAlign) begin
      build_q <= pad_q >= PadW'(8) ? build_q >> 8 : build_q >> 1;
    end
  end

  // Block counters
  logic [UciAW-1:0] block_low;
  logic [UciAW-1:0] block_top;
  logic [BuildIdxW-1:0] block_windows;

  assign block_low = blk_q.two_blocks && !block_q ? half_q : '0;
  assign block_top = blk_q.two_blocks && block_q ? half_q : job_q.desc.a;
  assign block_windows = BuildIdxW'(((UciKW + 1)'(part_q) + (UciKW + 1)'(PayloadW - 1)) >> WordBitW);

  always_ff @(posedge clk) begin
    if (!rst_n || phase == Check) begin
      block_q <= 1'b0;
    end else if (leave) begin
      block_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (phase == UciStart) begin
      shift_q <= WordBitW'(block_low);
      top_q <= block_top;
      windows_q <= block_windows;
      pad_q <= PadW'(-part_q);
      read_word_q <= WordIdxW'(block_low >> WordBitW) + WordIdxW'(block_windows);
      reads_left_q <= (BuildIdxW + 1)'(block_windows) + (BuildIdxW + 1)'(1);
      written_q <= '0;
    end else begin
      if (read_issue) begin
        read_word_q  <= read_word_q - WordIdxW'(1);
        reads_left_q <= reads_left_q - (BuildIdxW + 1)'(1);
      end
      if (fill_en) begin
        written_q <= written_q + BuildIdxW'(1);
      end
      if (phase == UciAlign) begin
        pad_q <= pad_q >= PadW'(8) ? pad_q - PadW'(8) : pad_q - PadW'(1);
      end
    end
  end

  // PHASES
  logic out_valid_q;
  logic out_free;
  logic finished;
  logic read_done;

  assign out_free = !out_valid_q || cbits.ready;
  assign finished = phase == Done && (job_q.meta.status != StOk || rsp_have_q);
  assign leave = finished && out_free;
  assign read_done = window_valid_q && written_q == windows_q - BuildIdxW'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= Idle;
    end else if (leave) begin
      phase <= last_block ? Idle : UciStart;
    end else if (kill_work) begin
      phase <= Done;
    end else begin
      unique case (phase)
        Idle: begin
          if (job_in.valid && job_in.ready) begin
            phase <= Check;
          end
        end
        Check: begin
          if (job_q.meta.status != StOk) begin
            phase <= Done;
          end else if (is_uci) begin
            phase <= UciSize;
          end else if (is_pbch) begin
            phase <= PbchMask;
          end else begin
            phase <= descriptor_ok ? Crc : Done;
          end
        end
        Crc: begin
          if (step_q == ChunkIdxW'(Chunks - 1)) begin
            phase <= Link;
          end
        end
        PbchMask: begin
          if (bch_take) begin
            phase <= Crc;
          end
        end
        Link: phase <= Interleave;
        Interleave: begin
          if (step_q == ChunkIdxW'(Chunks)) begin
            phase <= Done;
          end
        end
        UciSize: phase <= uci_ok ? UciStart : Done;
        UciStart: phase <= job_q.meta.status == StOk ? UciRead : Done;
        UciRead: begin
          if (read_done) begin
            phase <= UciCrc;
          end
        end
        UciCrc: phase <= pad_q == '0 ? Done : UciAlign;
        UciAlign: begin
          if (pad_q == PadW'(8) || pad_q == PadW'(1)) begin
            phase <= Done;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Job register, status updated by check and kill
  always_ff @(posedge clk) begin
    if (job_in.valid && job_in.ready) begin
      job_q <= job_in.job;
      if (gen_killed(job_in.job, gen_kill, slot_bus.kill.gen_slot)) begin
        job_q.meta.status <= slot_bus.kill.status;
      end
      // A PBCH job goes on as the PDCCH job of A 32 at AL 8 with no RNTI mask
      if (job_in.job.desc.kind == KindPbch) begin
        job_q.desc.a <= UciAW'(PbchA);
        job_q.desc.al <= al_code_t'(PbchAlCode);
        job_q.desc.rnti <= '0;
      end
    end else if (kill_work) begin
      job_q.meta.status <= slot_bus.kill.status;
    end else if (phase == PbchMask && bch_take) begin
      job_q.desc.payload <= AMax'(pbch_scrambled);
    end else if (phase == Check && job_q.meta.status == StOk && !is_uci && !is_pbch &&
                 !descriptor_ok) begin
      job_q.meta.status <= StInvalid;
    end else if (phase == UciSize && job_q.meta.status == StOk && !uci_ok) begin
      job_q.meta.status <= StInvalid;
    end
  end

  // Datapath
  always_ff @(posedge clk) begin
    unique case (phase)
      Check: begin
        stream_q <= stream_init;
        pick_keep_q <= StreamW'(keep_init);
        crc_q <= '0;
      end
      Crc: begin
        crc_q <= crc_step(crc_q, CrcPoly, CrcW, PayloadW'(stream_q[StreamW-1-:ChunkW]), ChunkW);
        stream_q <= stream_q << ChunkW;
      end
      PbchMask: begin
        if (bch_take) begin
          stream_q <= StreamW'(pbch_scrambled);
        end
      end
      Link: begin
        pick_bits_q <= c_permuted;
        c_il_q <= '0;
      end
      Interleave: begin
        if (step_q != ChunkIdxW'(Chunks)) begin
          pick_bits_q <= pick_bits_q << ChunkW;
          pick_keep_q <= pick_keep_q << ChunkW;
        end
        if (packed_valid_q) begin
          c_il_q <= (c_il_q << packed_count_q) | KMax'(packed_bits_q);
        end
      end
      default: begin
      end
    endcase
  end

  // Step count of the CRC and interleave phases
  always_ff @(posedge clk) begin
    if (!rst_n || phase == Check || phase == Link) begin
      step_q <= '0;
    end else if (phase == Crc || (phase == Interleave && step_q != ChunkIdxW'(Chunks))) begin
      step_q <= step_q + ChunkIdxW'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packed_valid_q <= 1'b0;
    end else begin
      packed_valid_q <= phase == Interleave && step_q != ChunkIdxW'(Chunks) && !kill_work;
    end
  end

  always_ff @(posedge clk) begin
    packed_bits_q  <= packed_bits;
    packed_count_q <= packed_count;
  end

  // PAYLOAD RELEASE
  // A UCI job frees its entry as it leaves for the last time, whatever its status
  logic release_q;
  logic [UciPayloadIdxW-1:0] release_entry_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_q <= 1'b0;
    end else begin
      release_q <= leave && is_uci && last_block;
    end
  end

  always_ff @(posedge clk) begin
    if (leave) begin
      release_entry_q <= job_q.desc.pay_entry;
    end
  end

  assign pay.release_valid = release_q;
  assign pay.release_entry = release_entry_q;

  // OUTPUT REGISTER
  gen_job_t out_job_q;
  logic [UciKMax-1:0] out_cbits_q;
  gen_cons_rsp_t out_cons_q;
  uci_blk_t out_blk_q;
  logic out_block_q;
  logic out_last_q;

  assign kill_out = out_valid_q && gen_killed(out_job_q, gen_kill, slot_bus.kill.gen_slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (leave) begin
      out_valid_q <= 1'b1;
    end else if (cbits.ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (leave) begin
      out_job_q <= job_q;
      if (kill_work) begin
        out_job_q.meta.status <= slot_bus.kill.status;
      end
      out_cbits_q <= is_uci ? build_q[UciKMax-1:0] : UciKMax'(c_il_q);
      out_cons_q  <= cons_q;
      out_blk_q   <= is_uci ? blk_q : '0;
      out_block_q <= is_uci && block_q;
      out_last_q  <= last_block;
    end else if (kill_out) begin
      out_job_q.meta.status <= slot_bus.kill.status;
    end
  end

  assign cbits.valid = out_valid_q;
  assign cbits.job   = out_job_q;
  assign cbits.cbits = out_cbits_q;
  assign cbits.cons  = out_cons_q;
  assign cbits.blk   = out_blk_q;
  assign cbits.block = out_block_q;
  assign cbits.last  = out_last_q;

endmodule
