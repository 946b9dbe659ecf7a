// AWGN channel, symbol stream, loopback quantizer and generate reports of every kind.
module hps_chan
  import hps_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
           hps_slot_if.sink                     slot_bus,
           hps_csr_if.chan                      csr,
           hps_sym_if.sink                      sym,
    output logic                                m_axis_sym_tvalid,
    input  logic                                m_axis_sym_tready,
    output logic                [SymTdataW-1:0] m_axis_sym_tdata,
    output logic                [SymTuserW-1:0] m_axis_sym_tuser,
    output logic                                m_axis_sym_tlast,
           hps_llr_wr_if.source                 loop_wr,
           hps_rpt_if.source                    rpt
);

  localparam int unsigned JobSlots = 4;
  localparam int unsigned TagW = 2;
  localparam int unsigned JobCountW = 3;
  localparam int unsigned Depth = 27;  // stage 0 at accept, retire at the last
  localparam int unsigned Last = Depth - 1;
  localparam int unsigned GaussStage = 16;
  localparam int unsigned FactorStage = GaussStage - 1;  // per-job noise factors read
  localparam int unsigned GaussW = 16;
  localparam int unsigned SigmaW = 16;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned ByteW = 8;  // partial products of a split multiply
  localparam int unsigned NoisePartialW = GaussW + ByteW;
  localparam int unsigned NoiseProductW = GaussW + SigmaW;
  localparam int unsigned NoiseShiftedW = 21;
  localparam int unsigned NoiseW = 20;
  localparam int unsigned SumW = 22;
  localparam int unsigned QuantShift = 16;
  localparam int unsigned LowPartialW = QuantShift + ByteW;
  localparam int unsigned LowProductW = QuantShift + GainW;
  localparam int unsigned HighProductW = SumW - QuantShift + GainW;
  localparam int unsigned QuantW = SumW;
  localparam int unsigned SymIndexW = UciEW - 1;  // up to 4,096 symbols a job
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountW = 2;
  localparam logic signed [SymW-1:0] SymMax = 16'sh7FFF;
  localparam logic signed [SymW-1:0] SymMin = -16'sh8000;
  localparam logic signed [ChLlrW-1:0] LlrMax = 6'sd31;
  localparam logic signed [ChLlrW-1:0] LlrMin = -6'sd31;

  typedef struct packed {
    logic [SeqW-1:0] seq;
    logic [SlotW-1:0] slot;
    logic [EpochW-1:0] epoch;
    logic [UeW-1:0] ue;
    kind_e kind;
    logic [RntiW-1:0] rnti;
    logic [UciAW-1:0] a;
    al_code_t al;
    logic [CceW-1:0] cce;
    logic [UciEW-1:0] e;
    logic [WordAddrW-1:0] llr_word;
    logic noise_off;
    logic loopback;
    logic sym_out;
    logic [GainW-1:0] gain;
    logic [PbchCellW-1:0] cell_id;
    lmax_e lmax;
    logic [PbchSsbW-1:0] ssb;
  } job_info_t;

  typedef struct packed {
    logic [SymTdataW-1:0] data;
    logic [SymTuserW-1:0] user;
    logic last;
  } sym_out_t;

  // JOB TABLE
  logic [JobSlots-1:0] busy;
  logic [JobSlots-1:0] done;
  logic [JobSlots-1:0] wrote;
  logic [JobSlots-1:0] truncated;
  status_e status[JobSlots];
  logic [SymIndexW-1:0] symbols[JobSlots];
  job_info_t info[JobSlots];
  logic [SigmaW-1:0] sigma[JobSlots];
  logic [ShiftW-1:0] shift[JobSlots];
  logic [WordAddrW-1:0] word_first[JobSlots];
  logic [WordAddrW-1:0] word_last[JobSlots];

  logic [TagW-1:0] alloc_ptr;
  logic [TagW-1:0] retire_ptr;
  logic [TagW-1:0] report_ptr;
  logic [JobCountW-1:0] job_count;
  logic in_job;
  logic [TagW-1:0] in_tag;
  logic report_phase;  // header offered, generate beat next

  // PIPELINE CONTROL
  logic [Depth-1:0] pipe_valid;
  logic [Depth-1:0] pipe_symbol;
  logic [Depth-1:0] pipe_last;
  logic [1:0] pipe_bits[Depth];
  logic [TagW-1:0] pipe_tag[Depth];

  logic advance;
  logic accept;
  logic first_beat;
  logic draw;
  logic alloc;
  logic release_job;

  assign first_beat = !in_job;
  assign sym.ready = advance && (in_job || (job_count < JobCountW'(JobSlots)));
  assign accept = sym.valid && sym.ready;
  assign alloc = accept && first_beat;
  assign draw = accept && sym.beat.has_symbol;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else if (advance) begin
      pipe_valid <= {pipe_valid[Last-1:0], accept};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      pipe_symbol <= {pipe_symbol[Last-1:0], sym.beat.has_symbol};
      pipe_last <= {pipe_last[Last-1:0], sym.beat.last};
      pipe_bits[0] <= sym.beat.bits;
      pipe_tag[0] <= first_beat ? alloc_ptr : in_tag;
      for (int stage = 1; stage < Depth; stage++) begin
        pipe_bits[stage] <= pipe_bits[stage-1];
        pipe_tag[stage]  <= pipe_tag[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_job <= 1'b0;
      in_tag <= '0;
    end else if (accept) begin
      in_job <= !sym.beat.last;
      if (first_beat) begin
        in_tag <= alloc_ptr;
      end
    end
  end

  // NOISE SOURCE
  logic [GaussW-1:0] gauss_i;
  logic [GaussW-1:0] gauss_q;
  logic neg_i;
  logic neg_q;

  hps_chan_noise u_noise (
      .clk    (clk),
      .rst_n  (rst_n),
      .draw   (draw),
      .advance(advance),
      .gauss_i(gauss_i),
      .neg_i  (neg_i),
      .gauss_q(gauss_q),
      .neg_q  (neg_q)
  );

  // AMPLITUDE PER JOB
  logic amp_done;
  logic [TagW-1:0] amp_tag;
  logic [SigmaW-1:0] amp_sigma;
  logic [ShiftW-1:0] amp_shift;
  logic [WordAddrW-1:0] amp_first;
  logic [WordAddrW-1:0] amp_last;

  hps_chan_amp #(
      .TagW(TagW)
  ) u_amp (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (alloc),
      .start_tag (alloc_ptr),
      .snr       ($signed(sym.beat.job.desc.snr)),
      .cce       (sym.beat.job.desc.cce),
      .al        (sym.beat.job.desc.al),
      .kind      (sym.beat.job.desc.kind),
      .llr_word  (sym.beat.job.desc.llr_word),
      .e         (sym.beat.job.desc.e),
      .done      (amp_done),
      .done_tag  (amp_tag),
      .sigma     (amp_sigma),
      .shift     (amp_shift),
      .word_first(amp_first),
      .word_last (amp_last)
  );

  // NOISE SCALING
  // The job's noise factors are read a stage ahead, so that the multiply
  // starts from flops and not from a select over the jobs in flight.
  // A product of two operands wider than a byte is formed over two stages,
  // partial products by byte of one operand and then their sum, because a
  // 16 x 16 multiply between flops misses the clock in the whole design.
  logic [SigmaW-1:0] sigma_s16;
  logic [ShiftW-1:0] shift_s16;
  logic [NoisePartialW-1:0] upper_i_s17;
  logic [NoisePartialW-1:0] lower_i_s17;
  logic [NoisePartialW-1:0] upper_q_s17;
  logic [NoisePartialW-1:0] lower_q_s17;
  logic [ShiftW-1:0] shift_s17;
  logic [NoiseProductW-1:0] product_i_s18;
  logic [NoiseProductW-1:0] product_q_s18;
  logic [ShiftW-1:0] shift_s18;
  logic [NoiseShiftedW-1:0] shifted_i_s19;
  logic [NoiseShiftedW-1:0] shifted_q_s19;
  logic [NoiseW-1:0] noise_i_s20;
  logic [NoiseW-1:0] noise_q_s20;
  logic [3:0] neg_i_delay;
  logic [3:0] neg_q_delay;

  always_ff @(posedge clk) begin
    if (advance) begin
      sigma_s16 <= sigma[pipe_tag[FactorStage]];
      shift_s16 <= shift[pipe_tag[FactorStage]];
      upper_i_s17 <= gauss_i * sigma_s16[SigmaW-1:ByteW];
      lower_i_s17 <= gauss_i * sigma_s16[ByteW-1:0];
      upper_q_s17 <= gauss_q * sigma_s16[SigmaW-1:ByteW];
      lower_q_s17 <= gauss_q * sigma_s16[ByteW-1:0];
      shift_s17 <= shift_s16;
      product_i_s18 <= (NoiseProductW'(upper_i_s17) << ByteW) + NoiseProductW'(lower_i_s17);
      product_q_s18 <= (NoiseProductW'(upper_q_s17) << ByteW) + NoiseProductW'(lower_q_s17);
      shift_s18 <= shift_s17;
      shifted_i_s19 <= NoiseShiftedW'(product_i_s18 >> (shift_s18 - ShiftW'(1)));
      shifted_q_s19 <= NoiseShiftedW'(product_q_s18 >> (shift_s18 - ShiftW'(1)));
      noise_i_s20 <= NoiseW'(({1'b0, shifted_i_s19} + (NoiseShiftedW + 1)'(1)) >> 1);
      noise_q_s20 <= NoiseW'(({1'b0, shifted_q_s19} + (NoiseShiftedW + 1)'(1)) >> 1);
      neg_i_delay <= {neg_i_delay[2:0], neg_i};
      neg_q_delay <= {neg_q_delay[2:0], neg_q};
    end
  end

  // NOISE ADDITION
  function automatic logic signed [SumW-1:0] clean(input logic bit_value);
    return bit_value ? -SumW'(QpskAmplitude) : SumW'(QpskAmplitude);
  endfunction

  function automatic logic signed [SymW-1:0] saturate(input logic signed [SumW-1:0] value);
    if (value > SumW'(SymMax)) return SymMax;
    if (value < SumW'(SymMin)) return SymMin;
    return SymW'(value);
  endfunction

  logic signed [SumW-1:0] clean_i;
  logic signed [SumW-1:0] clean_q;
  logic signed [SumW-1:0] noise_i;
  logic signed [SumW-1:0] noise_q;
  logic signed [SumW-1:0] sum_i_s21;
  logic signed [SumW-1:0] sum_q_s21;
  logic signed [SymW-1:0] noisy_i_s22;
  logic signed [SymW-1:0] noisy_q_s22;
  logic signed [SumW-1:0] unclipped_i_s22;
  logic signed [SumW-1:0] unclipped_q_s22;
  logic noise_off_s21;

  assign clean_i = clean(pipe_bits[20][1]);
  assign clean_q = clean(pipe_bits[20][0]);
  assign noise_i = $signed(SumW'(noise_i_s20));
  assign noise_q = $signed(SumW'(noise_q_s20));

  always_ff @(posedge clk) begin
    if (advance) begin
      sum_i_s21 <= neg_i_delay[3] ? clean_i - noise_i : clean_i + noise_i;
      sum_q_s21 <= neg_q_delay[3] ? clean_q - noise_q : clean_q + noise_q;
      noise_off_s21 <= info[pipe_tag[20]].noise_off;
      if (noise_off_s21) begin
        noisy_i_s22 <= SymW'(clean(pipe_bits[21][1]));
        noisy_q_s22 <= SymW'(clean(pipe_bits[21][0]));
        unclipped_i_s22 <= clean(pipe_bits[21][1]);
        unclipped_q_s22 <= clean(pipe_bits[21][0]);
      end else begin
        noisy_i_s22 <= saturate(sum_i_s21);
        noisy_q_s22 <= saturate(sum_q_s21);
        unclipped_i_s22 <= sum_i_s21;
        unclipped_q_s22 <= sum_q_s21;
      end
    end
  end

  // QUANTIZER
  function automatic logic signed [ChLlrW-1:0] clamp_llr(input logic signed [QuantW-1:0] value);
    if (value > QuantW'(LlrMax)) return LlrMax;
    if (value < QuantW'(LlrMin)) return LlrMin;
    return ChLlrW'(value);
  endfunction

  logic [LowPartialW-1:0] low_upper_i_s23;
  logic [LowPartialW-1:0] low_lower_i_s23;
  logic [LowPartialW-1:0] low_upper_q_s23;
  logic [LowPartialW-1:0] low_lower_q_s23;
  logic signed [HighProductW-1:0] high_i_s23;
  logic signed [HighProductW-1:0] high_q_s23;
  logic [LowProductW-1:0] low_i_s24;
  logic [LowProductW-1:0] low_q_s24;
  logic signed [HighProductW-1:0] high_i_s24;
  logic signed [HighProductW-1:0] high_q_s24;
  logic signed [QuantW-1:0] scaled_i_s25;
  logic signed [QuantW-1:0] scaled_q_s25;
  logic signed [SymW-1:0] noisy_i_s23;
  logic signed [SymW-1:0] noisy_q_s23;
  logic signed [SymW-1:0] noisy_i_s24;
  logic signed [SymW-1:0] noisy_q_s24;
  logic signed [SymW-1:0] noisy_i_s25;
  logic signed [SymW-1:0] noisy_q_s25;
  logic signed [SymW-1:0] noisy_i_s26;
  logic signed [SymW-1:0] noisy_q_s26;
  logic signed [ChLlrW-1:0] llr_i_s26;
  logic signed [ChLlrW-1:0] llr_q_s26;
  logic need_out_s26;

  // The unclipped sum is split at the quantizer shift, so the high partial
  // product adds to the top half of the low one unshifted. The low part is
  // 16 bits wide and is multiplied by the two bytes of the gain.
  function automatic logic signed [QuantW-1:0] round_sum(input logic signed [HighProductW-1:0] high,
                                                         input logic [LowProductW-1:0] low);
    return QuantW'(high) + QuantW'(low[LowProductW-1:QuantShift]) + QuantW'(low[QuantShift-1]);
  endfunction

  logic [GainW-1:0] gain_s22;
  logic signed [GainW:0] signed_gain;

  assign signed_gain = $signed({1'b0, gain_s22});

  always_ff @(posedge clk) begin
    if (advance) begin
      gain_s22 <= info[pipe_tag[21]].gain;
      low_upper_i_s23 <= unclipped_i_s22[QuantShift-1:0] * gain_s22[GainW-1:ByteW];
      low_lower_i_s23 <= unclipped_i_s22[QuantShift-1:0] * gain_s22[ByteW-1:0];
      low_upper_q_s23 <= unclipped_q_s22[QuantShift-1:0] * gain_s22[GainW-1:ByteW];
      low_lower_q_s23 <= unclipped_q_s22[QuantShift-1:0] * gain_s22[ByteW-1:0];
      high_i_s23 <= $signed(unclipped_i_s22[SumW-1:QuantShift]) * signed_gain;
      high_q_s23 <= $signed(unclipped_q_s22[SumW-1:QuantShift]) * signed_gain;
      noisy_i_s23 <= noisy_i_s22;
      noisy_q_s23 <= noisy_q_s22;
      low_i_s24 <= (LowProductW'(low_upper_i_s23) << ByteW) + LowProductW'(low_lower_i_s23);
      low_q_s24 <= (LowProductW'(low_upper_q_s23) << ByteW) + LowProductW'(low_lower_q_s23);
      high_i_s24 <= high_i_s23;
      high_q_s24 <= high_q_s23;
      noisy_i_s24 <= noisy_i_s23;
      noisy_q_s24 <= noisy_q_s23;
      scaled_i_s25 <= round_sum(high_i_s24, low_i_s24);
      scaled_q_s25 <= round_sum(high_q_s24, low_q_s24);
      noisy_i_s25 <= noisy_i_s24;
      noisy_q_s25 <= noisy_q_s24;
      llr_i_s26 <= clamp_llr(scaled_i_s25);
      llr_q_s26 <= clamp_llr(scaled_q_s25);
      noisy_i_s26 <= noisy_i_s25;
      noisy_q_s26 <= noisy_q_s25;
      need_out_s26 <= pipe_last[Last-1] || (pipe_symbol[Last-1] && info[pipe_tag[Last-1]].sym_out);
    end
  end

  // SLOT CHECKS
  logic gen_kill;
  logic [SlotW-1:0] kill_slot;
  logic [SlotW-1:0] current_slot;
  logic slot_loaded;

  assign gen_kill = slot_bus.kill.valid && slot_bus.kill.gen_en;
  assign kill_slot = slot_bus.kill.gen_slot;
  assign current_slot = slot_bus.slot;
  assign slot_loaded = slot_bus.slot_loaded;

  // A job still in flight when its slot has ended is overrun. It is marked
  // here at once, so no word of it reaches the next slot's fill bank.
  function automatic logic slot_ended(input logic loaded, input logic [SlotW-1:0] current,
                                      input logic [SlotW-1:0] job_slot);
    return loaded && (job_slot != current);
  endfunction

  // RETIRE
  logic [TagW-1:0] retire_tag;
  logic retire_stale;
  logic retire_live;
  logic retire;
  logic push_symbol;
  logic push_close;
  logic write_word;
  logic finish;
  logic packet_open;
  logic [SymIndexW-1:0] sym_index;
  logic [2*ChLlrW-1:0] pair_llr;
  logic [WordAddrW-1:0] retire_first;
  logic [OutCountW-1:0] out_count;
  logic out_space;

  assign retire_tag = pipe_tag[Last];
  assign retire_stale = slot_ended(slot_loaded, current_slot, info[retire_tag].slot);
  assign retire_live = (status[retire_tag] == StOk) && !retire_stale;
  assign out_space = out_count < OutCountW'(OutDepth);
  assign advance = !pipe_valid[Last] || ((!need_out_s26 || out_space) && loop_wr.ready);
  assign retire = pipe_valid[Last] && advance;
  assign push_symbol = retire && pipe_symbol[Last] && retire_live && info[retire_tag].sym_out;
  assign push_close = retire && pipe_last[Last] && packet_open && !push_symbol;
  assign write_word = retire && pipe_symbol[Last] && retire_live && info[retire_tag].loopback
      && (sym_index[0] || pipe_last[Last]);
  assign finish = retire && pipe_last[Last];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      packet_open <= 1'b0;
      sym_index   <= '0;
      retire_ptr  <= '0;
    end else if (retire) begin
      if (finish) begin
        packet_open <= 1'b0;
        sym_index   <= '0;
        retire_ptr  <= retire_ptr + TagW'(1);
      end else begin
        if (push_symbol) begin
          packet_open <= 1'b1;
        end
        if (pipe_symbol[Last]) begin
          sym_index <= sym_index + SymIndexW'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      retire_first <= word_first[pipe_tag[Last-1]];
    end
  end

  always_ff @(posedge clk) begin
    if (retire && pipe_symbol[Last] && !sym_index[0]) begin
      pair_llr <= {llr_q_s26, llr_i_s26};
    end
  end

  // LOOPBACK WRITE
  // A UCI job with E / 2 odd ends on an even symbol, whose word is written
  // at once with zero in its upper two LLRs.
  assign loop_wr.valid = write_word;
  assign loop_wr.addr = retire_first + WordAddrW'(sym_index >> 1);
  assign loop_wr.data  = sym_index[0] ? {llr_q_s26, llr_i_s26, pair_llr} :
      {(2 * ChLlrW)'(0), llr_q_s26, llr_i_s26};

  // SYMBOL OUTPUT BUFFER
  sym_out_t out_buffer[OutDepth];
  logic out_read;
  logic out_write;
  logic out_push;
  logic out_pop;
  sym_out_t out_entry;

  assign out_push = push_symbol || push_close;
  assign out_pop  = m_axis_sym_tvalid && m_axis_sym_tready;

  always_comb begin
    out_entry.user = {push_close, info[retire_tag].seq};
    out_entry.last = pipe_last[Last];
    out_entry.data = push_close ? '0 : {noisy_q_s26, noisy_i_s26};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_count <= '0;
      out_read  <= 1'b0;
      out_write <= 1'b0;
    end else begin
      out_count <= out_count + OutCountW'(out_push) - OutCountW'(out_pop);
      if (out_push) begin
        out_write <= !out_write;
      end
      if (out_pop) begin
        out_read <= !out_read;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_push) begin
      out_buffer[out_write] <= out_entry;
    end
  end

  assign m_axis_sym_tvalid = out_count != '0;
  assign m_axis_sym_tdata  = out_buffer[out_read].data;
  assign m_axis_sym_tuser  = out_buffer[out_read].user;
  assign m_axis_sym_tlast  = out_buffer[out_read].last;

  // KILLS AND STALE JOBS
  logic [JobSlots-1:0] offered;
  logic [JobSlots-1:0] kill_match;
  logic [JobSlots-1:0] stale;
  logic [JobSlots-1:0] beat_kill;
  logic [JobSlots-1:0] killed_now;
  status_e kill_status[JobSlots];
  status_e alloc_status;

  always_comb begin
    for (int job = 0; job < JobSlots; job++) begin
      offered[job] = report_phase && (report_ptr == TagW'(job));
      kill_match[job] = gen_kill && (info[job].slot == kill_slot);
      stale[job] = slot_ended(slot_loaded, current_slot, info[job].slot);
      beat_kill[job] = accept && !first_beat && (in_tag == TagW'(job))
          && (sym.beat.job.meta.status != StOk);
      killed_now[job] = busy[job] && !offered[job] && (status[job] == StOk)
          && (kill_match[job] || stale[job] || beat_kill[job]);
      if (kill_match[job]) begin
        kill_status[job] = slot_bus.kill.status;
      end else if (beat_kill[job]) begin
        kill_status[job] = sym.beat.job.meta.status;
      end else begin
        kill_status[job] = StOverrun;
      end
    end

    alloc_status = sym.beat.job.meta.status;
    if (alloc_status == StOk) begin
      if (gen_kill && (sym.beat.job.desc.slot == kill_slot)) begin
        alloc_status = slot_bus.kill.status;
      end else if (slot_ended(slot_loaded, current_slot, sym.beat.job.desc.slot)) begin
        alloc_status = StOverrun;
      end
    end
  end

  // RANGE CLEARS
  // Several finished jobs can be killed in one cycle, so their clears wait in
  // a pending mask and leave one a cycle, each ahead of its job's report.
  logic [JobSlots-1:0] clear_pending;
  logic [JobSlots-1:0] clear_request;
  logic [JobSlots-1:0] clear_candidates;
  logic [JobSlots-1:0] clear_grant;
  logic [TagW-1:0] clear_tag;
  logic clear_valid_q;
  logic clear_bank_q;
  logic [WordAddrW-1:0] clear_first_q;
  logic [WordAddrW-1:0] clear_last_q;

  always_comb begin
    for (int job = 0; job < JobSlots; job++) begin
      clear_request[job] = killed_now[job] && info[job].loopback
          && (wrote[job] || (write_word && (retire_tag == TagW'(job))));
    end
    clear_candidates = clear_pending | clear_request;
    // Oldest job first, so clears leave in job order
    clear_grant = '0;
    clear_tag = '0;
    for (int age = JobSlots - 1; age >= 0; age--) begin
      if (clear_candidates[report_ptr+TagW'(age)]) begin
        clear_grant = '0;
        clear_grant[report_ptr+TagW'(age)] = 1'b1;
        clear_tag = report_ptr + TagW'(age);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_pending <= '0;
      clear_valid_q <= 1'b0;
    end else begin
      clear_pending <= clear_candidates & ~clear_grant;
      clear_valid_q <= clear_candidates != '0;
    end
  end

  always_ff @(posedge clk) begin
    clear_bank_q  <= info[clear_tag].slot[0];
    clear_first_q <= word_first[clear_tag];
    clear_last_q  <= word_last[clear_tag];
  end

  assign loop_wr.clear_valid = clear_valid_q;
  assign loop_wr.clear_bank  = clear_bank_q;
  assign loop_wr.clear_first = clear_first_q;
  assign loop_wr.clear_last  = clear_last_q;

  // TABLE UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
      done <= '0;
      wrote <= '0;
      truncated <= '0;
      for (int job = 0; job < JobSlots; job++) begin
        status[job]  <= StOk;
        symbols[job] <= '0;
      end
    end else begin
      for (int job = 0; job < JobSlots; job++) begin
        if (killed_now[job]) begin
          status[job] <= kill_status[job];
        end
      end

      if (retire) begin
        if (pipe_symbol[Last] && retire_live) begin
          symbols[retire_tag] <= symbols[retire_tag] + SymIndexW'(1);
        end
        if (write_word) begin
          wrote[retire_tag] <= 1'b1;
        end
        if (push_close) begin
          truncated[retire_tag] <= 1'b1;
        end
        if (finish) begin
          done[retire_tag] <= 1'b1;
        end
      end

      if (release_job) begin
        busy[report_ptr] <= 1'b0;
      end

      if (alloc) begin
        busy[alloc_ptr] <= 1'b1;
        done[alloc_ptr] <= 1'b0;
        wrote[alloc_ptr] <= 1'b0;
        truncated[alloc_ptr] <= 1'b0;
        status[alloc_ptr] <= alloc_status;
        symbols[alloc_ptr] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc) begin
      info[alloc_ptr].seq <= sym.beat.job.meta.seq;
      info[alloc_ptr].slot <= sym.beat.job.desc.slot;
      info[alloc_ptr].epoch <= sym.beat.job.meta.epoch;
      info[alloc_ptr].ue <= sym.beat.job.desc.ue;
      info[alloc_ptr].rnti <= sym.beat.job.desc.rnti;
      info[alloc_ptr].kind <= sym.beat.job.desc.kind;
      info[alloc_ptr].a <= sym.beat.job.desc.a;
      info[alloc_ptr].e <= sym.beat.job.desc.e;
      info[alloc_ptr].llr_word <= sym.beat.job.desc.llr_word;
      info[alloc_ptr].al <= sym.beat.job.desc.al;
      info[alloc_ptr].cce <= sym.beat.job.desc.cce;
      info[alloc_ptr].noise_off <= sym.beat.job.desc.noise_off;
      info[alloc_ptr].loopback <= sym.beat.job.desc.loopback;
      info[alloc_ptr].sym_out <= sym.beat.job.desc.sym_out;
      info[alloc_ptr].gain <= csr.gain;
      info[alloc_ptr].cell_id <= sym.beat.job.desc.pbch.cell_id;
      info[alloc_ptr].lmax <= sym.beat.job.desc.pbch.lmax;
      info[alloc_ptr].ssb <= sym.beat.job.desc.pbch.ssb;
    end
    if (amp_done) begin
      sigma[amp_tag] <= amp_sigma;
      shift[amp_tag] <= amp_shift;
      word_first[amp_tag] <= amp_first;
      word_last[amp_tag] <= amp_last;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr <= '0;
      job_count <= '0;
    end else begin
      if (alloc) begin
        alloc_ptr <= alloc_ptr + TagW'(1);
      end
      job_count <= job_count + JobCountW'(alloc) - JobCountW'(release_job);
    end
  end

  // REPORTS
  rpt_header_t header;
  rpt_gen_t gen_beat;
  rpt_ugen_t ugen_beat;
  rpt_bgen_t bgen_beat;
  logic report_load;
  logic rpt_valid_q;
  logic rpt_last_q;
  logic [RptW-1:0] rpt_data_q;

  always_comb begin
    header = '0;
    header.status = killed_now[report_ptr] ? kill_status[report_ptr] : status[report_ptr];
    header.is_search = 1'b0;
    header.kind = info[report_ptr].kind;
    header.seq = info[report_ptr].seq;
    header.slot = info[report_ptr].slot;
    header.ue = info[report_ptr].ue;
    header.epoch = info[report_ptr].epoch;
    header.flags.truncated = truncated[report_ptr];

    gen_beat = '0;
    gen_beat.symbols = 16'(symbols[report_ptr]);
    gen_beat.rnti = info[report_ptr].rnti;
    gen_beat.a = AW'(info[report_ptr].a);
    gen_beat.al = info[report_ptr].al;
    gen_beat.cce = info[report_ptr].cce;

    ugen_beat = '0;
    ugen_beat.symbols = 16'(symbols[report_ptr]);
    ugen_beat.a = info[report_ptr].a;
    ugen_beat.e = info[report_ptr].e;
    ugen_beat.llr_word = info[report_ptr].llr_word;

    bgen_beat = '0;
    bgen_beat.symbols = 16'(symbols[report_ptr]);
    bgen_beat.cell_id = info[report_ptr].cell_id;
    bgen_beat.lmax = info[report_ptr].lmax;
    bgen_beat.ssb = info[report_ptr].ssb;
    bgen_beat.llr_word = info[report_ptr].llr_word;
  end

  assign report_load = (!rpt_valid_q || rpt.ready) && busy[report_ptr] && done[report_ptr]
      && !clear_candidates[report_ptr];
  assign release_job = report_load && report_phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rpt_valid_q  <= 1'b0;
      report_phase <= 1'b0;
      report_ptr   <= '0;
    end else if (report_load) begin
      rpt_valid_q  <= 1'b1;
      report_phase <= !report_phase;
      if (report_phase) begin
        report_ptr <= report_ptr + TagW'(1);
      end
    end else if (rpt.ready) begin
      rpt_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (report_load) begin
      if (!report_phase) begin
        rpt_data_q <= RptW'(header);
      end else if (info[report_ptr].kind == KindUci) begin
        rpt_data_q <= RptW'(ugen_beat);
      end else if (info[report_ptr].kind == KindPbch) begin
        rpt_data_q <= RptW'(bgen_beat);
      end else begin
        rpt_data_q <= RptW'(gen_beat);
      end
      rpt_last_q <= report_phase;
    end
  end

  assign rpt.valid = rpt_valid_q;
  assign rpt.data  = rpt_data_q;
  assign rpt.last  = rpt_last_q;

endmodule
