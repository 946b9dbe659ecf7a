// DCI preparation: descriptor check, CRC24C attach with RNTI mask and CRC interleaving.
module hps_dci
  import hps_pkg::*;
  import hps_rom_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          hps_slot_if.sink    slot_bus,
          hps_gen_job_if.sink job_in,
          hps_cons_if.client  cons,
          hps_cbits_if.source cbits
);

  localparam int unsigned ChunkW = 16;  // CRC input bits and interleaver entries a cycle
  localparam int unsigned Chunks = (CrcW + AMax + ChunkW - 1) / ChunkW;
  localparam int unsigned StreamW = Chunks * ChunkW;
  localparam int unsigned ChunkIdxW = $clog2(Chunks + 1);
  localparam int unsigned LaneCountW = $clog2(ChunkW + 1);
  localparam int unsigned KWide = KW + 1;  // A + 24 before the range check
  localparam int unsigned CceSumW = CceW + 1;
  localparam logic [CrcW-1:0] CrcPoly = 24'hB2B117;  // gCRC24C without the x^24 term

  typedef enum logic [2:0] {
    Idle,
    Check,
    Crc,
    Link,
    Interleave,
    Done
  } phase_e;

  // HELPERS
  function automatic logic gen_killed(input gen_job_t held, input logic kill_valid,
                                      input logic [SlotW-1:0] kill_slot);
    return kill_valid && held.desc.slot == kill_slot && held.meta.status == StOk;
  endfunction

  function automatic logic [CrcW-1:0] crc_update(input logic [CrcW-1:0] crc,
                                                 input logic [ChunkW-1:0] bits);
    logic [CrcW-1:0] state = crc;
    for (int index = ChunkW - 1; index >= 0; index--) begin
      logic feedback;
      feedback = state[CrcW-1] ^ bits[index];
      state = {state[CrcW-2:0], 1'b0} ^ (feedback ? CrcPoly : '0);
    end
    return state;
  endfunction

  // WORK SLOT
  phase_e phase;
  logic gen_kill;
  gen_job_t job_q;
  logic kill_work;
  logic kill_out;
  logic leave;
  logic [KWide-1:0] k_wide;
  logic [ChunkIdxW-1:0] step_q;

  assign gen_kill = slot_bus.kill.valid && slot_bus.kill.gen_en;
  assign kill_work = phase != Idle && gen_killed(job_q, gen_kill, slot_bus.kill.gen_slot);
  assign k_wide = KWide'(job_q.desc.a) + KWide'(CrcW);
  assign job_in.ready = phase == Idle;

  // DESCRIPTOR CHECK
  logic descriptor_ok;
  logic [AlCodeW+1:0] al_cces;
  logic [EW:0] e_wide;

  assign al_cces = (AlCodeW + 2)'(al_of_code(job_q.desc.al));
  assign e_wide  = (EW + 1)'(e_of_al(job_q.desc.al));

  always_comb begin
    descriptor_ok = 1'b1;
    if (job_q.desc.a < AW'(AMin) || job_q.desc.a > AW'(AMax)) begin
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

  // CRC STREAM
  // The stream is 24 ones and the A payload bits, right-aligned in StreamW bits. The
  // leading zeros leave a cleared CRC register unchanged.
  logic [StreamW-1:0] stream_q;
  logic [StreamW-1:0] stream_init;
  logic [CrcW-1:0] crc_q;
  logic [KMax-1:0] keep_init;

  always_comb begin
    for (int unsigned index = 0; index < StreamW; index++) begin
      if (index < AMax && AW'(index) < job_q.desc.a) begin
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
  cons_rsp_t cons_q;
  logic rsp_take;

  assign cons.req_valid = req_pending_q;
  assign cons.req.k = KW'(k_wide);
  assign cons.req.e = e_of_al(job_q.desc.al);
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
        if (phase == Check && job_q.meta.status == StOk && descriptor_ok) begin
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

  // PHASES
  logic out_valid_q;
  logic out_free;
  logic finished;

  assign out_free = !out_valid_q || cbits.ready;
  assign finished = phase == Done && (job_q.meta.status != StOk || rsp_have_q);
  assign leave = finished && out_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= Idle;
    end else if (leave) begin
      phase <= Idle;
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
          phase <= job_q.meta.status == StOk && descriptor_ok ? Crc : Done;
        end
        Crc: begin
          if (step_q == ChunkIdxW'(Chunks - 1)) begin
            phase <= Link;
          end
        end
        Link: phase <= Interleave;
        Interleave: begin
          if (step_q == ChunkIdxW'(Chunks)) begin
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
    end else if (kill_work) begin
      job_q.meta.status <= slot_bus.kill.status;
    end else if (phase == Check && job_q.meta.status == StOk && !descriptor_ok) begin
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
        crc_q <= crc_update(crc_q, stream_q[StreamW-1-:ChunkW]);
        stream_q <= stream_q << ChunkW;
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

  // OUTPUT REGISTER
  gen_job_t out_job_q;
  logic [KMax-1:0] out_cbits_q;
  cons_rsp_t out_cons_q;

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
      out_cbits_q <= c_il_q;
      out_cons_q  <= cons_q;
    end else if (kill_out) begin
      out_job_q.meta.status <= slot_bus.kill.status;
    end
  end

  assign cbits.valid = out_valid_q;
  assign cbits.job   = out_job_q;
  assign cbits.cbits = out_cbits_q;
  assign cbits.cons  = out_cons_q;

endmodule
