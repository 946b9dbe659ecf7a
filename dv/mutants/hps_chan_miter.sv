// Miter of the channel unit against the m20 mutant copy, which captures the
// loopback LLR pair on every retire. Both copies start from a common state
// and take the same inputs, and the noise source and the amplitude unit are
// the free stand-ins of hps_chan_free.sv. Every register but pair_llr must
// stay equal, pair_llr while the next symbol to retire is odd, and every
// output must match, the loopback data in the cycles of a write.
module hps_chan_miter
  import hps_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  slot_start,
    input logic                  slot_loaded,
    input logic      [SlotW-1:0] slot,
    input logic                  fill_bank,
    input kill_t                 kill,
    input logic      [GainW-1:0] gain,
    input logic                  sym_valid,
    input sym_beat_t             sym_beat,
    input logic                  sym_tready,
    input logic                  loop_ready,
    input logic                  rpt_ready
);

  localparam int unsigned JobSlots = 4;
  localparam int unsigned Depth = 27;
  localparam int unsigned OutDepth = 2;

  // SHARED INPUTS
  hps_slot_if slot_bus ();
  hps_csr_if csr ();

  assign slot_bus.slot_start = slot_start;
  assign slot_bus.slot_loaded = slot_loaded;
  assign slot_bus.slot = slot;
  assign slot_bus.fill_bank = fill_bank;
  assign slot_bus.kill = kill;
  assign csr.gain = gain;
  assign csr.llr_drop = 1'b0;

  // BOTH COPIES
  hps_sym_if sym_gold ();
  hps_sym_if sym_gate ();
  hps_llr_wr_if loop_gold ();
  hps_llr_wr_if loop_gate ();
  hps_rpt_if rpt_gold ();
  hps_rpt_if rpt_gate ();

  assign sym_gold.valid  = sym_valid;
  assign sym_gold.beat   = sym_beat;
  assign sym_gate.valid  = sym_valid;
  assign sym_gate.beat   = sym_beat;
  assign loop_gold.ready = loop_ready;
  assign loop_gate.ready = loop_ready;
  assign rpt_gold.ready  = rpt_ready;
  assign rpt_gate.ready  = rpt_ready;

  typedef struct packed {
    logic                 sym_ready;
    logic                 tvalid;
    logic [SymTdataW-1:0] tdata;
    logic [SymTuserW-1:0] tuser;
    logic                 tlast;
    logic                 loop_valid;
    logic [WordAddrW-1:0] loop_addr;
    logic                 clear_valid;
    logic                 clear_bank;
    logic [WordAddrW-1:0] clear_first;
    logic [WordAddrW-1:0] clear_last;
    logic                 rpt_valid;
    logic [RptW-1:0]      rpt_data;
    logic                 rpt_last;
  } outputs_t;

  outputs_t out_gold;
  outputs_t out_gate;

  hps_chan gold (
      .clk,
      .rst_n,
      .slot_bus         (slot_bus.sink),
      .csr              (csr.chan),
      .sym              (sym_gold.sink),
      .m_axis_sym_tvalid(out_gold.tvalid),
      .m_axis_sym_tready(sym_tready),
      .m_axis_sym_tdata (out_gold.tdata),
      .m_axis_sym_tuser (out_gold.tuser),
      .m_axis_sym_tlast (out_gold.tlast),
      .loop_wr          (loop_gold.source),
      .rpt              (rpt_gold.source)
  );

  hps_chan_gate gate (
      .clk,
      .rst_n,
      .slot_bus         (slot_bus.sink),
      .csr              (csr.chan),
      .sym              (sym_gate.sink),
      .m_axis_sym_tvalid(out_gate.tvalid),
      .m_axis_sym_tready(sym_tready),
      .m_axis_sym_tdata (out_gate.tdata),
      .m_axis_sym_tuser (out_gate.tuser),
      .m_axis_sym_tlast (out_gate.tlast),
      .loop_wr          (loop_gate.source),
      .rpt              (rpt_gate.source)
  );

  assign out_gold.sym_ready = sym_gold.ready;
  assign out_gold.loop_valid = loop_gold.valid;
  assign out_gold.loop_addr = loop_gold.addr;
  assign out_gold.clear_valid = loop_gold.clear_valid;
  assign out_gold.clear_bank = loop_gold.clear_bank;
  assign out_gold.clear_first = loop_gold.clear_first;
  assign out_gold.clear_last = loop_gold.clear_last;
  assign out_gold.rpt_valid = rpt_gold.valid;
  assign out_gold.rpt_data = rpt_gold.data;
  assign out_gold.rpt_last = rpt_gold.last;
  assign out_gate.sym_ready = sym_gate.ready;
  assign out_gate.loop_valid = loop_gate.valid;
  assign out_gate.loop_addr = loop_gate.addr;
  assign out_gate.clear_valid = loop_gate.clear_valid;
  assign out_gate.clear_bank = loop_gate.clear_bank;
  assign out_gate.clear_first = loop_gate.clear_first;
  assign out_gate.clear_last = loop_gate.clear_last;
  assign out_gate.rpt_valid = rpt_gate.valid;
  assign out_gate.rpt_data = rpt_gate.data;
  assign out_gate.rpt_last = rpt_gate.last;

  // STAND-INS
  // Sound as long as both copies drive the same inputs, which a_units asserts
  always_comb begin
    assume ({gold.gauss_i, gold.neg_i, gold.gauss_q, gold.neg_q}
            == {gate.gauss_i, gate.neg_i, gate.gauss_q, gate.neg_q});
    assume ({gold.amp_done, gold.amp_tag, gold.amp_sigma, gold.amp_shift, gold.amp_first,
             gold.amp_last}
            == {gate.amp_done, gate.amp_tag, gate.amp_sigma, gate.amp_shift, gate.amp_first,
                gate.amp_last});
  end

  logic same_units;

  assign same_units = gold.draw == gate.draw && gold.advance == gate.advance
      && gold.alloc == gate.alloc && gold.alloc_ptr == gate.alloc_ptr;

  // SYMBOL STREAM
  // A beat without a symbol is a token or the closing beat of a killed job,
  // and both are last (the beats of hps_rm).
  always_comb if (sym_valid && !sym_beat.has_symbol) assume (sym_beat.last);

  logic beats_ok;

  always_comb begin
    beats_ok = 1'b1;
    for (int stage = 0; stage < Depth; stage++) begin
      if (gold.pipe_valid[stage] && !gold.pipe_symbol[stage] && !gold.pipe_last[stage]) begin
        beats_ok = 1'b0;
      end
    end
  end

  // STATE RELATION
  logic same_tables;
  logic same_state;
  logic same_pair;

  always_comb begin
    same_tables = 1'b1;
    for (int job = 0; job < JobSlots; job++) begin
      if (gold.status[job] != gate.status[job] || gold.symbols[job] != gate.symbols[job]
          || gold.info[job] != gate.info[job] || gold.sigma[job] != gate.sigma[job]
          || gold.shift[job] != gate.shift[job] || gold.word_first[job] != gate.word_first[job]
          || gold.word_last[job] != gate.word_last[job]) begin
        same_tables = 1'b0;
      end
    end
    for (int stage = 0; stage < Depth; stage++) begin
      if (gold.pipe_bits[stage] != gate.pipe_bits[stage]
          || gold.pipe_tag[stage] != gate.pipe_tag[stage]) begin
        same_tables = 1'b0;
      end
    end
    for (int entry = 0; entry < OutDepth; entry++) begin
      if (gold.out_buffer[entry] != gate.out_buffer[entry]) same_tables = 1'b0;
    end
  end

  assign same_state = same_tables
      && gold.busy == gate.busy && gold.done == gate.done && gold.wrote == gate.wrote
      && gold.truncated == gate.truncated
      && gold.alloc_ptr == gate.alloc_ptr && gold.retire_ptr == gate.retire_ptr
      && gold.report_ptr == gate.report_ptr && gold.job_count == gate.job_count
      && gold.in_job == gate.in_job && gold.in_tag == gate.in_tag
      && gold.report_phase == gate.report_phase
      && gold.pipe_valid == gate.pipe_valid && gold.pipe_symbol == gate.pipe_symbol
      && gold.pipe_last == gate.pipe_last
      && gold.sigma_s16 == gate.sigma_s16 && gold.shift_s16 == gate.shift_s16
      && gold.upper_i_s17 == gate.upper_i_s17 && gold.lower_i_s17 == gate.lower_i_s17
      && gold.upper_q_s17 == gate.upper_q_s17 && gold.lower_q_s17 == gate.lower_q_s17
      && gold.shift_s17 == gate.shift_s17
      && gold.product_i_s18 == gate.product_i_s18 && gold.product_q_s18 == gate.product_q_s18
      && gold.shift_s18 == gate.shift_s18
      && gold.shifted_i_s19 == gate.shifted_i_s19 && gold.shifted_q_s19 == gate.shifted_q_s19
      && gold.noise_i_s20 == gate.noise_i_s20 && gold.noise_q_s20 == gate.noise_q_s20
      && gold.neg_i_delay == gate.neg_i_delay && gold.neg_q_delay == gate.neg_q_delay
      && gold.sum_i_s21 == gate.sum_i_s21 && gold.sum_q_s21 == gate.sum_q_s21
      && gold.noise_off_s21 == gate.noise_off_s21 && gold.gain_s22 == gate.gain_s22
      && gold.noisy_i_s22 == gate.noisy_i_s22 && gold.noisy_q_s22 == gate.noisy_q_s22
      && gold.unclipped_i_s22 == gate.unclipped_i_s22
      && gold.unclipped_q_s22 == gate.unclipped_q_s22
      && gold.low_upper_i_s23 == gate.low_upper_i_s23
      && gold.low_lower_i_s23 == gate.low_lower_i_s23
      && gold.low_upper_q_s23 == gate.low_upper_q_s23
      && gold.low_lower_q_s23 == gate.low_lower_q_s23
      && gold.high_i_s23 == gate.high_i_s23 && gold.high_q_s23 == gate.high_q_s23
      && gold.noisy_i_s23 == gate.noisy_i_s23 && gold.noisy_q_s23 == gate.noisy_q_s23
      && gold.low_i_s24 == gate.low_i_s24 && gold.low_q_s24 == gate.low_q_s24
      && gold.high_i_s24 == gate.high_i_s24 && gold.high_q_s24 == gate.high_q_s24
      && gold.noisy_i_s24 == gate.noisy_i_s24 && gold.noisy_q_s24 == gate.noisy_q_s24
      && gold.scaled_i_s25 == gate.scaled_i_s25 && gold.scaled_q_s25 == gate.scaled_q_s25
      && gold.noisy_i_s25 == gate.noisy_i_s25 && gold.noisy_q_s25 == gate.noisy_q_s25
      && gold.noisy_i_s26 == gate.noisy_i_s26 && gold.noisy_q_s26 == gate.noisy_q_s26
      && gold.llr_i_s26 == gate.llr_i_s26 && gold.llr_q_s26 == gate.llr_q_s26
      && gold.need_out_s26 == gate.need_out_s26
      && gold.packet_open == gate.packet_open && gold.sym_index == gate.sym_index
      && gold.retire_first == gate.retire_first
      && gold.out_count == gate.out_count && gold.out_read == gate.out_read
      && gold.out_write == gate.out_write
      && gold.clear_pending == gate.clear_pending && gold.clear_valid_q == gate.clear_valid_q
      && gold.clear_bank_q == gate.clear_bank_q && gold.clear_first_q == gate.clear_first_q
      && gold.clear_last_q == gate.clear_last_q
      && gold.rpt_valid_q == gate.rpt_valid_q && gold.rpt_last_q == gate.rpt_last_q
      && gold.rpt_data_q == gate.rpt_data_q;

  assign same_pair = !gold.sym_index[0] || gold.pair_llr == gate.pair_llr;

  // CHECKS
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  // The relation is asserted in the first cycle as well, so that the
  // induction takes it as a plain fact rather than under !first.
  always_comb begin
    if (first) assume (same_state && same_pair && beats_ok);
    a_beats : assert (beats_ok);
    a_state : assert (same_state);
    a_pair : assert (same_pair);
    a_units : assert (same_units);
    a_outputs : assert (out_gold == out_gate);
    if (loop_gold.valid) a_loop_data : assert (loop_gold.data == loop_gate.data);
  end

endmodule
