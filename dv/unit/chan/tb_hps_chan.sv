// Unit testbench of hps_chan against a behavioural model of its arithmetic.
`timescale 1ns / 1ps

// NOISE AND QUANTIZER MODEL
// Tables are rebuilt here from their formulas, not read from the ROM package.
class chan_model;
  longint ln_base[257];
  longint ln_exp[33];
  longint sqrt_base[257];
  longint sin_base[257];
  longint sigma_mant[101];
  int sigma_shift[101];
  longint sigma_fine[100];
  bit [31:0] gen[2][4];  // radius, angle
  longint draws;

  static function longint round_half_up(real value);
    return longint'($floor(value + 0.5));
  endfunction

  function new();
    real pi = 3.14159265358979323846;
    for (int i = 0; i <= 256; i++) begin
      ln_base[i]  = round_half_up((2.0 ** 24) * 2.0 * $ln(1.0 + i / 256.0));
      sin_base[i] = round_half_up((2.0 ** 15) * $sin(pi * i / 512.0));
    end
    for (int z = 0; z <= 32; z++) begin
      ln_exp[z] = round_half_up((2.0 ** 24) * 2.0 * (z + 1) * $ln(2.0));
    end
    for (int j = 64; j <= 256; j++) begin
      sqrt_base[j] = round_half_up((2.0 ** 15) * $sqrt(j / 64.0));
    end
    for (int w = 0; w <= 100; w++) begin
      real sigma = 8192.0 * (10.0 ** (-(w - 20) / 20.0));
      int  st = 0;
      while (sigma * (2.0 ** (st - 13)) < 32768.0) st++;
      sigma_shift[w] = st;
      sigma_mant[w]  = round_half_up(sigma * (2.0 ** (st - 13)));
    end
    for (int h = 0; h < 100; h++) begin
      sigma_fine[h] = round_half_up((2.0 ** 15) * (10.0 ** (-h / 2000.0)));
    end
    reset();
  endfunction

  function void reset();
    gen[0] = '{32'h6A09E667, 32'hBB67AE85, 32'h3C6EF372, 32'hA54FF53A};
    gen[1] = '{32'h510E527F, 32'h9B05688C, 32'h1F83D9AB, 32'h5BE0CD19};
    draws  = 0;
  endfunction

  static function bit [31:0] rotl(bit [31:0] x, int k);
    return (x << k) | (x >> (32 - k));
  endfunction

  function bit [31:0] step(int g);
    bit [31:0] result = rotl(gen[g][0] + gen[g][3], 7) + gen[g][0];
    bit [31:0] t = gen[g][1] << 9;
    gen[g][2] ^= gen[g][0];
    gen[g][3] ^= gen[g][1];
    gen[g][1] ^= gen[g][2];
    gen[g][0] ^= gen[g][3];
    gen[g][2] ^= t;
    gen[g][3] = rotl(gen[g][3], 11);
    return result;
  endfunction

  static function int lzc(longint value, int width);
    for (int b = width - 1; b >= 0; b--) begin
      if (value[b]) return width - 1 - b;
    end
    return width;
  endfunction

  function longint sinq(longint p);
    longint i = p >> 22;
    longint t = 2 * ((p >> 7) % (1 << 15)) + 1;
    return sin_base[i] + (((sin_base[i+1] - sin_base[i]) * t) >> 16);
  endfunction

  // One complex sample: magnitudes with 13 fraction bits and signs
  function void draw(output longint g_i, output bit neg_i, output longint g_q, output bit neg_q);
    longint a = longint'(step(0));
    longint b = longint'(step(1));
    longint v = 2 * a + 1;
    int z = lzc(v, 33);
    longint f = (v << z) % (64'd1 << 32);
    longint i = f >> 24;
    longint t = (f >> 8) % 65536;
    longint e = ln_exp[z] - ln_base[i] - (((ln_base[i+1] - ln_base[i]) * t) >> 16);
    int q = lzc(e, 30) >> 1;
    longint m = e << (2 * q);
    longint j = m >> 22;
    longint tq = (m >> 6) % 65536;
    longint s = sqrt_base[j] + (((sqrt_base[j+1] - sqrt_base[j]) * tq) >> 16);
    longint r = s >> q;
    longint quadrant = b >> 30;
    longint p = b % (64'd1 << 30);
    longint sin_mag = sinq(p);
    longint cos_mag = sinq(p ^ ((64'd1 << 30) - 1));
    longint mag_i, mag_q;
    if (e < 1) $fatal(1, "model: e out of range");
    case (quadrant)
      0: begin
        mag_i = cos_mag;
        neg_i = 0;
        mag_q = sin_mag;
        neg_q = 0;
      end
      1: begin
        mag_i = sin_mag;
        neg_i = 1;
        mag_q = cos_mag;
        neg_q = 0;
      end
      2: begin
        mag_i = cos_mag;
        neg_i = 1;
        mag_q = sin_mag;
        neg_q = 1;
      end
      default: begin
        mag_i = sin_mag;
        neg_i = 0;
        mag_q = cos_mag;
        neg_q = 1;
      end
    endcase
    g_i = (r * mag_i + (1 << 14)) >> 15;
    g_q = (r * mag_q + (1 << 14)) >> 15;
    draws++;
  endfunction

  function void amplitude(int snr, output longint sm, output int st);
    int x = (snr < -2000 ? -2000 : (snr > 8000 ? 8000 : snr)) + 2000;
    int w = x / 100;
    int h = x - 100 * w;
    sm = (sigma_mant[w] * sigma_fine[h]) >> 15;
    st = sigma_shift[w];
  endfunction

  // Noisy component ahead of the symbol stream's saturation
  static function int unclipped(int clean, longint g, bit neg, longint sm, int st);
    longint n = (g * sm + (64'd1 << (st - 1))) >> st;
    return int'(neg ? clean - n : clean + n);
  endfunction

  static function int saturate(int v);
    if (v > 32767) return 32767;
    if (v < -32768) return -32768;
    return v;
  endfunction

  static function int quantize(int v, int gain);
    longint product = longint'(v) * longint'(gain) + 32768;
    longint scaled = product >>> 16;
    if (scaled > 31) scaled = 31;
    if (scaled < -31) scaled = -31;
    return int'(scaled);
  endfunction
endclass

// JOB RECORD
class job_rec;
  int id;
  int seq;
  int slot;
  int al;
  int cce;
  int a;
  int rnti;
  int ue;
  bit uci;
  bit pbch;
  int cell_id;  // PBCH only, with lmax, ssb and the other PBCH fields
  int lmax;
  int ssb;
  int mib;
  int sfn4;
  bit hrf;
  bit kssb;
  int e;  // UCI only
  int llr_word;  // UCI only
  int epoch;
  int snr;
  bit noise_off;
  bit loopback;
  bit sym_out;
  bit export_noise;
  int nsym;
  bit [1:0] bits[];
  hps_pkg::status_e start_status;
  hps_pkg::status_e drv_status;
  bit cut_upstream;
  bit kill_seen;
  longint offer_cycle;
  hps_pkg::status_e kill_status;
  longint kill_cycle;
  int gain;
  int accepted_symbols;
  int clip_changes;  // LLRs that quantizing the saturated symbol would change
  int exp_i[$];
  int exp_q[$];
  int exp_llr_i[$];
  int exp_llr_q[$];
  int delivered;
  bit packet_closed;
  bit packet_truncated;
  bit reported;
  hps_pkg::status_e rpt_status;
  int rpt_symbols;
  bit rpt_truncated;
endclass

module tb;
  import hps_pkg::*;

  localparam int unsigned CycleLimit = 4_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // INTERFACES AND DUT
  hps_slot_if slot_bus ();
  hps_csr_if csr ();
  hps_sym_if sym ();
  hps_llr_wr_if loop_wr ();
  hps_rpt_if rpt ();

  logic m_axis_sym_tvalid;
  logic m_axis_sym_tready;
  logic [SymTdataW-1:0] m_axis_sym_tdata;
  logic [SymTuserW-1:0] m_axis_sym_tuser;
  logic m_axis_sym_tlast;

  hps_chan u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_bus         (slot_bus.sink),
      .csr              (csr.chan),
      .sym              (sym.sink),
      .m_axis_sym_tvalid(m_axis_sym_tvalid),
      .m_axis_sym_tready(m_axis_sym_tready),
      .m_axis_sym_tdata (m_axis_sym_tdata),
      .m_axis_sym_tuser (m_axis_sym_tuser),
      .m_axis_sym_tlast (m_axis_sym_tlast),
      .loop_wr          (loop_wr.source),
      .rpt              (rpt.source)
  );

  // The buffer side of the loopback port never refuses a write
  assign loop_wr.ready = 1'b1;

  // STATE
  chan_model model;
  job_rec jobs[$];
  longint cycle;
  int errors;
  int released;
  int drv_idx;
  int drv_pos;
  int rpt_idx;
  int pkt_idx;
  bit rpt_phase;
  bit rpt_phase_q;  // rpt_phase as the DUT sees it in this cycle
  logic [RptW-1:0] rpt_header_q;
  int next_seq;
  int cur_slot;
  int p_valid;
  int p_tready;
  int p_rready;
  int noise_fd;
  int symbols_checked;
  int words_checked;
  int clears_checked;
  int uci_words;
  int uci_partial_words;
  int uci_clears;
  int uci_reports;
  int pbch_reports;
  int pbch_words;
  int pbch_end_words;  // words at the last word of the bank
  int pbch_clears[8];  // by the status of the report
  int pbch_end_clears;
  int truncated_seen;
  int killed_whole;
  longint last_clear_cycle;
  bit snoop_header;
  int status_count[8];
  bit rst_n_seen;
  bit preload;
  bit hold_reset;
  bit expect_first_accept;

  typedef struct {
    longint cycle;
    int addr;
    int data;
  } write_t;
  typedef struct {
    longint cycle;
    int bank;
    int first;
    int last;
  } clear_t;
  write_t writes[$];
  clear_t clears[$];

  kill_t kill_drive;
  kill_t kill_q;
  bit snoop_armed;
  int snoop_left;

  // A kill can also be raised in the very cycle of a chosen loopback write
  always_comb begin
    slot_bus.kill = kill_q;
    if ((snoop_armed && loop_wr.valid && snoop_left == 0)
        || (snoop_header && rpt.valid && rpt.ready && rpt_phase_q)) begin
      slot_bus.kill = '0;
      slot_bus.kill.valid = 1'b1;
      slot_bus.kill.status = StAborted;
      slot_bus.kill.gen_en = 1'b1;
      slot_bus.kill.gen_slot = SlotW'(cur_slot);
    end
  end

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // JOB CREATION
  function automatic job_rec make_job(int al, int snr, bit noise_off, bit loopback, bit sym_out,
                                      status_e start_status);
    job_rec job = new();
    job.id = jobs.size();
    job.seq = next_seq;
    next_seq = (next_seq + 1) % 256;
    job.slot = cur_slot;
    job.al = al;
    job.cce = $urandom % (76 - (1 << al));
    job.a = 12 + $urandom % 129;
    job.rnti = $urandom % 65536;
    job.ue = $urandom % 8;
    job.epoch = $urandom % 65536;
    job.snr = snr;
    job.noise_off = noise_off;
    job.loopback = loopback;
    job.sym_out = sym_out;
    job.nsym = 54 << al;
    job.bits = new[job.nsym];
    foreach (job.bits[i]) job.bits[i] = 2'($urandom);
    job.start_status = start_status;
    job.drv_status   = start_status;
    job.kill_status  = StOk;
    job.offer_cycle  = -1;
    jobs.push_back(job);
    return job;
  endfunction

  // A UCI job of E bits from bank word W
  function automatic job_rec make_uci_job(int e, int llr_word, int snr, bit noise_off, bit loopback,
                                          bit sym_out, status_e start_status);
    job_rec job = make_job(0, snr, noise_off, loopback, sym_out, start_status);
    job.uci = 1'b1;
    job.e = e;
    job.llr_word = llr_word;
    job.a = 12 + $urandom % 1695;
    job.nsym = e / 2;
    job.bits = new[job.nsym];
    foreach (job.bits[i]) job.bits[i] = 2'($urandom);
    return job;
  endfunction

  // E even from 18, mostly short, and W such that 4W + E fits the bank
  function automatic job_rec random_uci_job(int snr, bit noise_off, bit loopback, bit sym_out,
                                            status_e st);
    int e = chance(10) ? 18 + 2 * ($urandom % 4088) : 18 + 2 * ($urandom % 300);
    int llr_word = chance(20) ? (BankLlrs - e) / 4 : $urandom % ((BankLlrs - e) / 4 + 1);
    return make_uci_job(e, llr_word, snr, noise_off, loopback, sym_out, st);
  endfunction

  // A PBCH job: 432 symbols from word W. Its PDCCH and UCI fields are
  // random, because hps_chan must not read them.
  function automatic job_rec make_pbch_job(int llr_word, int snr, bit noise_off, bit loopback,
                                           bit sym_out, status_e start_status);
    job_rec job = make_job($urandom % 5, snr, noise_off, loopback, sym_out, start_status);
    job.pbch = 1'b1;
    job.e = $urandom % (1 << UciEW);
    job.llr_word = llr_word;
    job.a = $urandom % (1 << UciAW);
    job.lmax = $urandom % 3;
    job.ssb = $urandom % (job.lmax == 0 ? 4 : (job.lmax == 1 ? 8 : 64));
    job.cell_id = chance(10) ? PbchCellMax : $urandom % (PbchCellMax + 1);
    job.mib = $urandom % (1 << PbchMibW);
    job.sfn4 = $urandom % 16;
    job.hrf = 1'($urandom);
    job.kssb = job.lmax == 2 ? 1'b0 : 1'($urandom);
    job.nsym = PbchE / 2;
    job.bits = new[job.nsym];
    foreach (job.bits[i]) job.bits[i] = 2'($urandom);
    return job;
  endfunction

  // W up to 1,832, whose range ends at the bank's last LLR
  function automatic job_rec random_pbch_job(int snr, bit noise_off, bit loopback, bit sym_out,
                                             status_e st);
    int last_start = (BankLlrs - PbchE) / 4;
    int llr_word = chance(25) ? last_start : $urandom % (last_start + 1);
    return make_pbch_job(llr_word, snr, noise_off, loopback, sym_out, st);
  endfunction

  function automatic job_rec random_job();
    int al = $urandom % 5;
    int snr = int'($urandom % 11500) - 2500;
    status_e st = StOk;
    if (chance(10)) st = status_e'(1 + $urandom % 4);
    if (chance(30)) return random_uci_job(snr, chance(15), chance(60), chance(75), st);
    if (chance(15)) return random_pbch_job(snr, chance(15), chance(60), chance(75), st);
    if (al == 4 && chance(50)) al = $urandom % 3;
    return make_job(al, snr, chance(15), chance(60), chance(75), st);
  endfunction

  function automatic int job_first_word(job_rec job);
    return (job.uci || job.pbch) ? job.llr_word : 27 * job.cce;
  endfunction

  function automatic int job_last_word(job_rec job);
    if (job.pbch) return job.llr_word + PbchWords - 1;
    return job.uci ? job.llr_word + (job.e + 3) / 4 - 1 : 27 * (job.cce + (1 << job.al)) - 1;
  endfunction

  function automatic kind_e job_kind(job_rec job);
    if (job.pbch) return KindPbch;
    return job.uci ? KindUci : KindPdcch;
  endfunction

  // BEATS
  function automatic sym_beat_t beat_of(job_rec job, int pos);
    sym_beat_t beat = '0;
    beat.job.meta.seq = SeqW'(job.seq);
    beat.job.meta.epoch = EpochW'(job.epoch);
    beat.job.meta.status = job.drv_status;
    beat.job.desc.slot = SlotW'(job.slot);
    beat.job.desc.kind = job_kind(job);
    beat.job.desc.a = UciAW'(job.a);
    beat.job.desc.e = UciEW'(job.e);
    beat.job.desc.llr_word = WordAddrW'(job.llr_word);
    beat.job.desc.rnti = RntiW'(job.rnti);
    beat.job.desc.ue = UeW'(job.ue);
    beat.job.desc.al = AlCodeW'(job.al);
    beat.job.desc.cce = CceW'(job.cce);
    beat.job.desc.snr = SnrW'(job.snr);
    beat.job.desc.noise_off = job.noise_off;
    beat.job.desc.loopback = job.loopback;
    beat.job.desc.sym_out = job.sym_out;
    beat.job.desc.pbch.mib = PbchMibW'(job.mib);
    beat.job.desc.pbch.sfn4 = PbchSfn4W'(job.sfn4);
    beat.job.desc.pbch.hrf = job.hrf;
    beat.job.desc.pbch.ssb = PbchSsbW'(job.ssb);
    beat.job.desc.pbch.kssb = job.kssb;
    beat.job.desc.pbch.lmax = lmax_e'(job.lmax);
    beat.job.desc.pbch.cell_id = PbchCellW'(job.cell_id);
    if (job.drv_status != StOk) begin
      beat.has_symbol = 1'b0;
      beat.last = 1'b1;
    end else begin
      beat.has_symbol = 1'b1;
      beat.last = (pos == job.nsym - 1);
      beat.bits = job.bits[pos];
    end
    return beat;
  endfunction

  // KILL EVENTS, as hps_rm and the slot sequencer would see them
  task automatic note_kill(int slot, status_e status);
    for (int k = rpt_idx; k < jobs.size(); k++) begin
      if (jobs[k].slot == slot && !jobs[k].kill_seen && jobs[k].offer_cycle < 0
          && jobs[k].start_status == StOk) begin
        jobs[k].kill_seen   = 1'b1;
        jobs[k].kill_status = status;
        jobs[k].kill_cycle  = cycle;
      end
    end
  endtask

  // DRIVER AND MONITORS
  always @(posedge clk) begin
    cycle++;
    if (cycle > CycleLimit) $fatal(1, "cycle limit reached");

    if (rst_n && snoop_header && rpt.valid && rpt.ready && rpt_phase_q) snoop_header <= 1'b0;

    // A report counts as offered from the first cycle its header is valid
    if (rst_n && rpt.valid && !rpt_phase && rpt_idx < jobs.size()
        && jobs[rpt_idx].offer_cycle < 0) begin
      jobs[rpt_idx].offer_cycle = cycle;
    end

    if (rst_n && !rst_n_seen) begin
      if (expect_first_accept && !(sym.valid && sym.ready))
        fail("beat in the first cycle after reset not accepted");
      expect_first_accept = 1'b0;
    end
    rst_n_seen = rst_n;
    rst_n <= !hold_reset;

    if (!rst_n) begin
      if (preload && !hold_reset && drv_idx < released) begin
        sym.valid <= 1'b1;
        sym.beat  <= beat_of(jobs[drv_idx], 0);
        expect_first_accept = 1'b1;
      end else begin
        sym.valid <= 1'b0;
      end
    end else begin
      // Input handshake and model draw
      if (sym.valid && sym.ready) begin
        automatic job_rec job = jobs[drv_idx];
        if (drv_pos == 0) job.gain = int'(csr.gain);
        if (sym.beat.has_symbol) begin
          longint g_i, g_q, sm;
          bit neg_i, neg_q;
          int st, x_i, x_q, v_i, v_q, y_i, y_q, llr_i, llr_q;
          model.draw(g_i, neg_i, g_q, neg_q);
          model.amplitude(job.snr, sm, st);
          x_i   = sym.beat.bits[1] ? -8192 : 8192;
          x_q   = sym.beat.bits[0] ? -8192 : 8192;
          v_i   = job.noise_off ? x_i : chan_model::unclipped(x_i, g_i, neg_i, sm, st);
          v_q   = job.noise_off ? x_q : chan_model::unclipped(x_q, g_q, neg_q, sm, st);
          y_i   = chan_model::saturate(v_i);
          y_q   = chan_model::saturate(v_q);
          llr_i = chan_model::quantize(v_i, job.gain);
          llr_q = chan_model::quantize(v_q, job.gain);
          job.exp_i.push_back(y_i);
          job.exp_q.push_back(y_q);
          job.exp_llr_i.push_back(llr_i);
          job.exp_llr_q.push_back(llr_q);
          if (llr_i != chan_model::quantize(y_i, job.gain)) job.clip_changes++;
          if (llr_q != chan_model::quantize(y_q, job.gain)) job.clip_changes++;
          job.accepted_symbols++;
        end else begin
          job.cut_upstream = 1'b1;
        end
        if (sym.beat.last) begin
          drv_idx++;
          drv_pos = 0;
        end else begin
          drv_pos++;
        end
      end

      if (slot_bus.slot_start) note_kill(int'(slot_bus.slot) - 1, StOverrun);

      // Kill seen by the upstream stage in this cycle
      if (slot_bus.kill.valid && slot_bus.kill.gen_en) begin
        note_kill(int'(slot_bus.kill.gen_slot), slot_bus.kill.status);
        for (int k = drv_idx; k < jobs.size(); k++) begin
          if (jobs[k].drv_status == StOk && jobs[k].slot == int'(slot_bus.kill.gen_slot)) begin
            jobs[k].drv_status = slot_bus.kill.status;
          end
        end
      end

      // Next beat; a stalled beat is held unchanged
      if (!(sym.valid && !sym.ready)) begin
        if (drv_idx < released && chance(p_valid)) begin
          sym.valid <= 1'b1;
          sym.beat  <= beat_of(jobs[drv_idx], drv_pos);
        end else begin
          sym.valid <= 1'b0;
        end
      end
    end

    // Symbol stream
    if (rst_n && m_axis_sym_tvalid && m_axis_sym_tready) begin
      automatic int seq = int'(m_axis_sym_tuser[SeqW-1:0]);
      automatic bit trunc = m_axis_sym_tuser[SeqW];
      automatic int y_i = int'($signed(m_axis_sym_tdata[15:0]));
      automatic int y_q = int'($signed(m_axis_sym_tdata[31:16]));
      while (pkt_idx < jobs.size() && jobs[pkt_idx].seq != seq) begin
        automatic job_rec skipped = jobs[pkt_idx];
        if (skipped.sym_out && skipped.start_status == StOk && skipped.delivered > 0
            && !skipped.packet_closed) begin
          fail($sformatf("packet of job %0d interleaved with seq %0d", skipped.id, seq));
        end
        if (skipped.sym_out && skipped.start_status == StOk && skipped.delivered == 0
            && !skipped.kill_seen) begin
          fail($sformatf("job %0d sent no packet", skipped.id));
        end
        pkt_idx++;
      end
      if (pkt_idx >= jobs.size()) begin
        fail($sformatf("symbol beat with unknown seq %0d", seq));
      end else begin
        automatic job_rec job = jobs[pkt_idx];
        if (job.packet_closed) fail($sformatf("beat after the end of job %0d", job.id));
        if (trunc) begin
          if (!m_axis_sym_tlast || m_axis_sym_tdata != 0 || job.delivered == 0 || !job.kill_seen)
            fail($sformatf("bad closing beat for job %0d", job.id));
          job.packet_closed = 1'b1;
          job.packet_truncated = 1'b1;
          truncated_seen++;
        end else begin
          if (!job.sym_out || job.delivered >= job.exp_i.size()) begin
            fail($sformatf("unexpected symbol for job %0d", job.id));
          end else begin
            if (y_i != job.exp_i[job.delivered] || y_q != job.exp_q[job.delivered]) begin
              fail($sformatf(
                   "job %0d symbol %0d: got (%0d, %0d), expected (%0d, %0d)",
                   job.id,
                   job.delivered,
                   y_i,
                   y_q,
                   job.exp_i[job.delivered],
                   job.exp_q[job.delivered]
                   ));
            end
            if (m_axis_sym_tlast != (job.delivered == job.nsym - 1)) begin
              fail($sformatf(
                   "job %0d symbol %0d: tlast %0d", job.id, job.delivered, m_axis_sym_tlast));
            end
            if (job.export_noise && noise_fd != 0) begin
              automatic int x_i = job.bits[job.delivered][1] ? -8192 : 8192;
              automatic int x_q = job.bits[job.delivered][0] ? -8192 : 8192;
              $fdisplay(noise_fd, "%0d %0d %0d", job.snr, y_i - x_i, y_q - x_q);
            end
            job.delivered++;
            symbols_checked++;
            if (m_axis_sym_tlast) job.packet_closed = 1'b1;
          end
        end
      end
    end

    // Loopback writes and clears
    if (rst_n && loop_wr.valid) begin
      writes.push_back('{cycle, int'(loop_wr.addr), int'(loop_wr.data)});
    end
    if (rst_n && loop_wr.clear_valid) begin
      clears.push_back('{cycle, int'(loop_wr.clear_bank), int'(loop_wr.clear_first),
                       int'(loop_wr.clear_last)});
    end

    // Reports
    if (rst_n && rpt.valid && rpt.ready) begin
      if (!rpt_phase) begin
        rpt_header_q = rpt.data;
        rpt_phase = 1'b1;
      end else begin
        check_report(rpt_header_q, rpt.data);
        rpt_phase = 1'b0;
      end
    end

    // Backpressure
    m_axis_sym_tready <= chance(p_tready);
    rpt.ready <= chance(p_rready);
    rpt_phase_q <= rpt_phase;
    kill_q <= kill_drive;
    kill_drive = '0;
    if (rst_n && snoop_armed && loop_wr.valid) begin
      if (snoop_left == 0) snoop_armed <= 1'b0;
      else snoop_left <= snoop_left - 1;
    end
  end

  // REPORT CHECK
  task automatic check_report(logic [RptW-1:0] header_bits, logic [RptW-1:0] gen_bits);
    rpt_header_t header = rpt_header_t'(header_bits);
    rpt_gen_t gen = rpt_gen_t'(gen_bits);
    rpt_ugen_t ugen = rpt_ugen_t'(gen_bits);
    rpt_bgen_t bgen = rpt_bgen_t'(gen_bits);
    job_rec job;
    int words;
    longint expected_clear;
    if (rpt_idx >= jobs.size()) begin
      fail("report without a job");
      return;
    end
    job = jobs[rpt_idx++];
    job.reported = 1'b1;
    job.rpt_status = header.status;
    job.rpt_symbols = int'(gen.symbols);
    job.rpt_truncated = header.flags.truncated;
    status_count[header.status]++;
    if (header.status != StOk && int'(gen.symbols) == job.nsym) killed_whole++;

    if (header.is_search || int'(header.seq) != job.seq || int'(header.slot) != job.slot
        || int'(header.ue) != job.ue || int'(header.epoch) != job.epoch || header.hit_count != 0
        || header.flags.skipped || header.flags.table_full || header.flags.hits_dropped
        || header.reserved != 0 || header.reserved_ue != 0) begin
      fail($sformatf("job %0d: header fields %h", job.id, header_bits));
    end
    if (header.kind != job_kind(job)) begin
      fail($sformatf("job %0d: header kind %0d", job.id, header.kind));
    end
    if (job.pbch) begin
      pbch_reports++;
      if (int'(bgen.cell_id) != job.cell_id || int'(bgen.lmax) != job.lmax
          || int'(bgen.ssb) != job.ssb || int'(bgen.llr_word) != job.llr_word
          || bgen.reserved != 0) begin
        fail($sformatf("job %0d: PBCH generate beat fields %h", job.id, gen_bits));
      end
    end else if (job.uci) begin
      uci_reports++;
      if (int'(ugen.a) != job.a || int'(ugen.e) != job.e || int'(ugen.llr_word) != job.llr_word
          || ugen.reserved != 0) begin
        fail($sformatf("job %0d: UCI generate beat fields %h", job.id, gen_bits));
      end
    end else if (int'(gen.rnti) != job.rnti || int'(gen.a) != job.a || int'(gen.al) != job.al
        || int'(gen.cce) != job.cce || gen.reserved != 0) begin
      fail($sformatf("job %0d: generate beat fields %h", job.id, gen_bits));
    end

    // Status
    if (job.start_status != StOk) begin
      if (header.status != job.start_status || gen.symbols != 0 || header.flags.truncated)
        fail($sformatf(
             "token job %0d reported status %0d symbols %0d", job.id, header.status, gen.symbols));
    end else if (job.cut_upstream) begin
      if (header.status != job.kill_status)
        fail($sformatf(
             "cut job %0d reported status %0d, expected %0d", job.id, header.status, job.kill_status
             ));
    end else if (!job.kill_seen) begin
      if (header.status != StOk)
        fail($sformatf("job %0d reported status %0d", job.id, header.status));
    end else if (header.status != job.kill_status) begin
      fail($sformatf("job %0d killed before its report reported status %0d", job.id, header.status
           ));
    end

    if (header.status == StOk) begin
      if (int'(gen.symbols) != job.nsym || header.flags.truncated)
        fail($sformatf("job %0d: OK with %0d symbols", job.id, gen.symbols));
    end else if (int'(gen.symbols) > job.accepted_symbols) begin
      fail($sformatf(
           "job %0d: %0d symbols reported, %0d accepted", job.id, gen.symbols, job.accepted_symbols
           ));
    end

    // Loopback words of this job. With E / 2 odd the last word holds one
    // symbol and two zero LLRs, and it is written once the last symbol is.
    words = (job.loopback && job.start_status == StOk) ? int'(gen.symbols) / 2 : 0;
    if (job.loopback && job.start_status == StOk && int'(gen.symbols) == job.nsym) begin
      words = (job.nsym + 1) / 2;
    end
    for (int k = 0; k < words; k++) begin
      int expected_data;
      if (writes.size() == 0) begin
        fail($sformatf("job %0d: loopback word %0d missing", job.id, k));
        break;
      end
      expected_data = (job.exp_llr_q[2*k] & 63) << 6 | (job.exp_llr_i[2*k] & 63);
      if (2 * k + 1 < job.nsym) begin
        expected_data |= (job.exp_llr_q[2*k+1] & 63) << 18 | (job.exp_llr_i[2*k+1] & 63) << 12;
      end else begin
        uci_partial_words++;
      end
      if (job.uci) uci_words++;
      if (job.pbch) pbch_words++;
      if (job.pbch && writes[0].addr == BankLlrs / 4 - 1) pbch_end_words++;
      if (writes[0].addr != job_first_word(job) + k || writes[0].data != expected_data) begin
        fail($sformatf(
             "job %0d word %0d: got %0d:%h, expected %0d:%h",
             job.id,
             k,
             writes[0].addr,
             writes[0].data,
             job_first_word(
                 job
             ) + k,
             expected_data
             ));
      end
      if (k == words - 1 && header.status != StOk) begin
        if (clears.size() == 0) begin
          fail($sformatf("job %0d: no clear after a cut loopback", job.id));
        end else begin
          if (job.uci) uci_clears++;
          if (job.pbch) begin
            pbch_clears[header.status]++;
            if (clears[0].last == BankLlrs / 4 - 1) pbch_end_clears++;
          end
          if (clears[0].bank != job.slot % 2 || clears[0].first != job_first_word(
                  job
              ) || clears[0].last != job_last_word(
                  job
              ))
            fail($sformatf(
                 "job %0d: clear %0d %0d..%0d",
                 job.id,
                 clears[0].bank,
                 clears[0].first,
                 clears[0].last
                 ));
          if (clears[0].cycle <= writes[0].cycle) fail("clear before the last write");
          // One clear leaves per cycle, oldest job first
          expected_clear = job.kill_cycle + 1;
          if (expected_clear <= last_clear_cycle) expected_clear = last_clear_cycle + 1;
          if (clears[0].cycle != expected_clear)
            fail($sformatf(
                 "job %0d: clear at %0d, expected %0d", job.id, clears[0].cycle, expected_clear));
          last_clear_cycle = clears[0].cycle;
          if (clears[0].cycle >= job.offer_cycle) fail("clear not ahead of the report");
          void'(clears.pop_front());
          clears_checked++;
        end
      end
      void'(writes.pop_front());
      words_checked++;
    end
  endtask

  // FINAL CHECKS
  task automatic check_end();
    for (int k = 0; k < jobs.size(); k++) begin
      job_rec job = jobs[k];
      if (job.id < 0) continue;
      if (!job.reported) begin
        fail($sformatf("job %0d never reported", job.id));
        continue;
      end
      if (job.sym_out && job.start_status == StOk) begin
        if (job.rpt_status == StOk) begin
          if (job.delivered != job.nsym || !job.packet_closed || job.packet_truncated)
            fail($sformatf("job %0d: %0d of %0d symbols sent", job.id, job.delivered, job.nsym));
        end else begin
          if (job.delivered != job.rpt_symbols)
            fail($sformatf("job %0d: %0d sent, %0d reported", job.id, job.delivered, job.rpt_symbols
                 ));
          // A job killed after its last symbol keeps a whole packet
          if (job.rpt_truncated != job.packet_truncated)
            fail($sformatf("job %0d: truncation flag %0d", job.id, job.rpt_truncated));
          if (job.delivered > 0 && !job.packet_closed)
            fail($sformatf("job %0d: packet never closed", job.id));
          if (job.packet_truncated != (job.delivered > 0 && job.delivered < job.nsym))
            fail($sformatf(
                 "job %0d: %0d symbols and truncation %0d",
                 job.id,
                 job.delivered,
                 job.packet_truncated
                 ));
        end
      end else if (job.delivered != 0 || job.rpt_truncated) begin
        fail($sformatf("job %0d without a packet sent %0d", job.id, job.delivered));
      end
    end
    if (writes.size() != 0) fail($sformatf("%0d loopback writes left over", writes.size()));
    if (clears.size() != 0) fail($sformatf("%0d clears left over", clears.size()));
  endtask

  task automatic wait_idle(int limit);
    int quiet = 0;
    for (int n = 0; n < limit; n++) begin
      @(posedge clk);
      if (rpt_idx == jobs.size() && drv_idx == released && !m_axis_sym_tvalid) quiet++;
      else quiet = 0;
      if (quiet > 8) return;
    end
    fail("traffic did not drain");
  endtask

  task automatic release_all();
    released = jobs.size();
  endtask

  task automatic kill(int slot, status_e status);
    kill_drive.valid = 1'b1;
    kill_drive.status = status;
    kill_drive.gen_en = 1'b1;
    kill_drive.gen_slot = SlotW'(slot);
    kill_drive.srch_en = 1'b1;
    kill_drive.srch_slot = SlotW'(slot - 1);
  endtask

  task automatic next_slot();
    cur_slot++;
    slot_bus.slot <= SlotW'(cur_slot);
    slot_bus.fill_bank <= cur_slot[0];
    slot_bus.slot_start <= 1'b1;
    @(posedge clk);
    slot_bus.slot_start <= 1'b0;
  endtask

  // TEST SEQUENCE
  string noise_path;
  int noise_jobs;
  int low_snrs[2] = '{-1040, -1000};

  initial begin
    model = new();
    errors = 0;
    cycle = 0;
    next_seq = 0;
    cur_slot = 1200;
    p_valid = 100;
    p_tready = 100;
    p_rready = 100;
    rst_n_seen = 1'b0;
    preload = 1'b0;
    hold_reset = 1'b1;
    expect_first_accept = 1'b0;
    kill_drive = '0;
    sym.valid = 1'b0;
    sym.beat = '0;
    m_axis_sym_tready = 1'b1;
    rpt.ready = 1'b1;
    csr.gain = GainReset;
    slot_bus.slot_start = 1'b0;
    slot_bus.slot_loaded = 1'b1;
    slot_bus.slot = SlotW'(cur_slot);
    slot_bus.fill_bank = cur_slot[0];
    kill_q = '0;
    snoop_armed = 1'b0;
    snoop_header = 1'b0;
    rpt_phase_q = 1'b0;
    last_clear_cycle = -1;
    noise_fd = 0;
    if (!$value$plusargs("noise_jobs=%d", noise_jobs)) noise_jobs = 58;
    if ($value$plusargs("noise_file=%s", noise_path)) begin
      noise_fd = $fopen(noise_path, "w");
      if (noise_fd == 0) $fatal(1, "cannot open %s", noise_path);
    end

    repeat (4) @(posedge clk);
    hold_reset = 1'b0;
    repeat (2) @(posedge clk);

    // Noise samples for the statistics check, drawn first so they start at reset
    if (noise_fd != 0) begin
      automatic int snrs[4] = '{800, 1200, 2000, 3000};
      $display("phase: noise export");
      p_valid  = 100;
      p_tready = 100;
      p_rready = 100;
      foreach (snrs[s]) begin
        for (int n = 0; n < noise_jobs; n++) begin
          automatic job_rec job = make_job(4, snrs[s], 1'b0, 1'b0, 1'b1, StOk);
          job.export_noise = 1'b1;
        end
      end
      release_all();
      wait_idle(1000000);
      $fclose(noise_fd);
      noise_fd = 0;
    end

    // Clean symbols at every AL, all flag mixes
    $display("phase: clean symbols");
    for (int al = 0; al < 5; al++) begin
      void'(make_job(al, 0, 1'b1, 1'b1, 1'b1, StOk));
      void'(make_job(al, 0, 1'b1, 1'b0, 1'b1, StOk));
      void'(make_job(al, 0, 1'b1, 1'b1, 1'b0, StOk));
    end
    release_all();
    wait_idle(20000);

    // UCI jobs from word W, E / 2 odd and even, at both ends of the bank
    $display("phase: UCI loopback");
    begin
      automatic int sizes[6] = '{18, 20, 1086, 1088, 8190, 8192};
      foreach (sizes[n]) begin
        void'(make_uci_job(sizes[n], 0, 0, 1'b1, 1'b1, 1'b1, StOk));
        void'(make_uci_job(sizes[n], (BankLlrs - sizes[n]) / 4, 1500, 1'b0, 1'b1, 1'b1, StOk));
        void'(make_uci_job(
            sizes[n], $urandom % ((BankLlrs - sizes[n]) / 4 + 1), 700, 1'b0, 1'b1, 1'b0, StOk
        ));
      end
      void'(make_uci_job(64, 7, 0, 1'b1, 1'b1, 1'b1, StInvalid));
      void'(make_job(2, 0, 1'b1, 1'b1, 1'b1, StOk));
      void'(make_uci_job(66, 2031, 0, 1'b1, 1'b1, 1'b1, StOk));
    end
    release_all();
    wait_idle(100000);

    // PBCH jobs from word W, at both ends of the bank, among the other kinds
    $display("phase: PBCH loopback");
    begin
      automatic int last_start = (BankLlrs - PbchE) / 4;
      void'(make_pbch_job(0, 0, 1'b1, 1'b1, 1'b1, StOk));
      void'(make_pbch_job(last_start, 1500, 1'b0, 1'b1, 1'b1, StOk));
      void'(make_pbch_job($urandom % (last_start + 1), 700, 1'b0, 1'b1, 1'b0, StOk));
      void'(make_pbch_job(last_start, 300, 1'b0, 1'b0, 1'b1, StOk));
      void'(make_pbch_job(17, 0, 1'b1, 1'b1, 1'b1, StInvalid));
      void'(make_uci_job(18, 2043, 0, 1'b1, 1'b1, 1'b1, StOk));
      void'(make_pbch_job(last_start, 0, 1'b1, 1'b1, 1'b1, StOk));
      void'(make_job(3, 0, 1'b1, 1'b1, 1'b1, StOk));
      void'(make_pbch_job(1, 2000, 1'b0, 1'b1, 1'b1, StOk));
    end
    release_all();
    wait_idle(100000);

    // Loopback at AL 16 near the accuracy point, where the symbol stream clips
    // often. About a fifth of these LLRs change if the saturated symbol is
    // quantized instead of the unclipped sum, and at least a tenth must.
    $display("phase: low SNR loopback");
    p_tready = 70;
    foreach (low_snrs[s]) begin
      automatic real sigma = 8192.0 * (10.0 ** (-low_snrs[s] / 2000.0));
      automatic int gain = $rtoi(4.0 * 65536.0 / sigma + 0.5);
      automatic int words_before = words_checked;
      automatic job_rec job;
      csr.gain <= 16'(gain);
      @(posedge clk);
      job = make_job(4, low_snrs[s], 1'b0, 1'b1, 1'b1, StOk);
      release_all();
      wait_idle(20000);
      $display("SNR %0d: GAIN %0d, %0d of %0d LLRs differ from those of the saturated symbols",
               job.snr, job.gain, job.clip_changes, 2 * job.nsym);
      if (!job.reported || job.rpt_status != StOk || words_checked - words_before != job.nsym / 2)
        fail($sformatf("low-SNR job %0d: %0d words checked", job.id, words_checked - words_before));
      if (job.clip_changes < job.nsym / 5)
        fail($sformatf(
             "low-SNR job %0d: only %0d LLRs depend on the clipping", job.id, job.clip_changes));
    end
    p_tready = 100;

    // Random jobs, clamps, tokens and gains under backpressure
    $display("phase: random jobs");
    p_valid  = 70;
    p_tready = 60;
    p_rready = 50;
    for (int n = 0; n < 80; n++) void'(random_job());
    void'(make_job(1, -32768, 1'b0, 1'b1, 1'b1, StOk));
    void'(make_job(1, 32767, 1'b0, 1'b1, 1'b1, StOk));
    void'(make_job(1, -2000, 1'b0, 1'b1, 1'b1, StOk));
    void'(make_job(1, 8000, 1'b0, 1'b1, 1'b1, StOk));
    release_all();
    while (drv_idx < released) begin
      @(posedge clk);
      if (chance(2)) csr.gain <= 16'($urandom);
    end
    wait_idle(50000);

    // Aborts at random points of a job's life
    $display("phase: aborts");
    for (int round = 0; round < 40; round++) begin
      automatic int delay = $urandom % 600;
      for (int n = 0; n < 3; n++) begin
        automatic job_rec job = random_job();
        if (chance(50)) job.loopback = 1'b1;
      end
      release_all();
      repeat (delay) @(posedge clk);
      case ($urandom % 4)
        0: kill(cur_slot + 3, StAborted);
        1: begin
          kill(cur_slot, StAborted);
          kill_drive.gen_en = 1'b0;
        end
        default: kill(cur_slot, StAborted);
      endcase
      wait_idle(50000);
    end

    // Aborts in the cycle of a loopback write, the first one included
    $display("phase: abort on a write");
    for (int round = 0; round < 12; round++) begin
      void'(make_job($urandom % 3, 1500, 1'b0, 1'b1, chance(50), StOk));
      snoop_left  = (round < 6) ? 0 : $urandom % 20;
      snoop_armed = 1'b1;
      release_all();
      wait_idle(50000);
      if (snoop_armed) fail("abort on a write never fired");
      snoop_armed = 1'b0;
    end

    // Aborts of finished jobs whose reports wait on the report stream
    $display("phase: abort after the last symbol");
    begin
      automatic int killed_before = killed_whole;
      for (int round = 0; round < 4; round++) begin
        p_rready = 0;
        for (int n = 0; n < 3; n++) void'(make_job($urandom % 2, 1200, 1'b0, 1'b1, 1'b1, StOk));
        release_all();
        while (jobs[jobs.size()-1].delivered < jobs[jobs.size()-1].nsym) @(posedge clk);
        repeat (3) @(posedge clk);
        kill(cur_slot, StAborted);
        repeat (3) @(posedge clk);
        p_rready = 100;
        wait_idle(50000);
      end
      if (killed_whole - killed_before < 4) fail("too few finished jobs were aborted");
    end

    // Abort in the cycle a finished job's header is loaded behind another report
    $display("phase: abort at a report header");
    for (int round = 0; round < 6; round++) begin
      p_rready = 0;
      for (int n = 0; n < 3; n++) void'(make_job(0, 1200, 1'b0, round[0], chance(50), StOk));
      release_all();
      while (jobs[jobs.size()-1].accepted_symbols < jobs[jobs.size()-1].nsym) @(posedge clk);
      repeat (40) @(posedge clk);
      snoop_header = 1'b1;
      p_rready = 50;
      wait_idle(50000);
      if (snoop_header) fail("abort at a report header never fired");
    end

    // Overrun by a slot change, broadcast two cycles later
    $display("phase: overrun");
    for (int round = 0; round < 20; round++) begin
      automatic int delay = $urandom % 500;
      for (int n = 0; n < 2; n++) begin
        automatic job_rec job = random_job();
        job.loopback = 1'b1;
      end
      release_all();
      repeat (delay) @(posedge clk);
      next_slot();
      @(posedge clk);
      kill(cur_slot - 1, StOverrun);
      wait_idle(50000);
    end

    // Reset in mid-job, then a beat in the first cycle after reset
    $display("phase: reset");
    p_tready = 80;
    for (int round = 0; round < 3; round++) begin
      automatic job_rec job = make_job(3, 1000, 1'b0, 1'b1, 1'b1, StOk);
      release_all();
      repeat (200 + $urandom % 300) @(posedge clk);
      hold_reset = 1'b1;
      repeat (3) @(posedge clk);
      for (int k = rpt_idx; k < jobs.size(); k++) begin
        jobs[k].id = -1;
      end
      rpt_idx   = jobs.size();
      drv_idx   = jobs.size();
      pkt_idx   = jobs.size();
      drv_pos   = 0;
      rpt_phase = 1'b0;
      writes.delete();
      clears.delete();
      model.reset();
      job = make_job(0, 1500, 1'b0, 1'b1, 1'b1, StOk);
      release_all();
      preload = 1'b1;
      hold_reset = 1'b0;
      repeat (3) @(posedge clk);
      preload = 1'b0;
      for (int n = 0; n < 6; n++) void'(random_job());
      release_all();
      wait_idle(50000);
    end

    // UCI jobs aborted and overrun in mid-job, in their last symbols and after them
    $display("phase: UCI aborts");
    p_valid  = 80;
    p_tready = 70;
    p_rready = 60;
    for (int round = 0; round < 30; round++) begin
      automatic job_rec job = random_uci_job(1000, chance(30), 1'b1, chance(70), StOk);
      automatic int delay = $urandom % (job.nsym + 60);
      release_all();
      repeat (delay) @(posedge clk);
      if (chance(30)) begin
        next_slot();
        @(posedge clk);
        kill(cur_slot - 1, StOverrun);
      end else begin
        kill(cur_slot, StAborted);
      end
      wait_idle(50000);
      next_slot();
    end

    // PBCH jobs aborted and overrun once they have written words, the first
    // rounds at the end of the bank, then at random points of their life
    $display("phase: PBCH aborts");
    for (int round = 0; round < 24; round++) begin
      automatic bit overrun = round < 4 ? round[0] : chance(35);
      automatic job_rec job;
      if (round < 4) begin
        job = make_pbch_job((BankLlrs - PbchE) / 4, 900, 1'b0, 1'b1, 1'b1, StOk);
      end else begin
        job = random_pbch_job(900, chance(30), 1'b1, chance(70), StOk);
      end
      release_all();
      if (round < 4) begin
        while (writes.size() < 8) @(posedge clk);
      end else begin
        repeat ($urandom % (job.nsym + 60)) @(posedge clk);
      end
      if (overrun) begin
        next_slot();
        @(posedge clk);
        kill(cur_slot - 1, StOverrun);
      end else begin
        kill(cur_slot, StAborted);
      end
      wait_idle(50000);
      next_slot();
    end

    check_end();
    $display("UCI reports %0d, words %0d, partial words %0d, clears %0d", uci_reports, uci_words,
             uci_partial_words, uci_clears);
    if (uci_partial_words == 0 || uci_clears == 0 || uci_words == 0)
      fail("UCI loopback cases not reached");
    $display("PBCH reports %0d, words %0d (%0d at the last word), clears %0d ABORTED, %0d OVERRUN",
             pbch_reports, pbch_words, pbch_end_words, pbch_clears[StAborted],
             pbch_clears[StOverrun]);
    $display("PBCH clears ending at the last word %0d", pbch_end_clears);
    if (pbch_reports == 0 || pbch_words == 0 || pbch_end_words == 0
        || pbch_clears[StAborted] == 0 || pbch_clears[StOverrun] == 0 || pbch_end_clears == 0)
      fail("PBCH loopback cases not reached");
    $display("draws %0d, jobs %0d, cycles %0d", model.draws, jobs.size(), cycle);
    $display("symbols %0d, words %0d, clears %0d, truncated packets %0d, whole jobs killed %0d",
             symbols_checked, words_checked, clears_checked, truncated_seen, killed_whole);
    $display("reports OK %0d, ABORTED %0d, OVERRUN %0d, LATE %0d, INVALID %0d", status_count[0],
             status_count[1], status_count[2], status_count[3], status_count[4]);
    if (errors == 0) $display("PASS tb_hps_chan");
    else $display("FAIL tb_hps_chan: %0d errors", errors);
    $finish;
  end

endmodule
