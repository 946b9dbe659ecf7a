// Search controller testbench: stand-in construction, rate recovery and cores, with every
// report checked against a reference built here on the C decoder model.
module tb;
  import hps_pkg::*;

  import "DPI-C" function void srch_bank_noise(
    input int b,
    input int seed,
    input int amplitude
  );
  import "DPI-C" function int srch_bank_place(
    input int b,
    input int al_code,
    input int cce,
    input int a,
    input int rnti,
    input int n_rnti,
    input int n_id,
    input int w0,
    input int w1,
    input int w2,
    input int w3,
    input int w4,
    input int flips
  );
  import "DPI-C" function int srch_decode(
    input int b,
    input int al_code,
    input int cce,
    input int a,
    input int c_init,
    input int t0,
    input int t1,
    input int t2
  );
  import "DPI-C" function int srch_res_failed(
    input int h,
    input int path
  );
  import "DPI-C" function int srch_res_metric(
    input int h,
    input int path
  );
  import "DPI-C" function int srch_res_syndrome(
    input int h,
    input int path
  );
  import "DPI-C" function int srch_res_cycles(input int h);
  import "DPI-C" function int srch_res_bits(
    input int h,
    input int path,
    input int word
  );
  import "DPI-C" function int srch_stop_after(
    input int k,
    input int c
  );
  import "DPI-C" function int srch_c_init(
    input int n_rnti,
    input int n_id
  );
  import "DPI-C" function void srch_synthetic(
    input int b,
    input int on,
    input int r0,
    input int r1,
    input int r2,
    input int r3
  );

  import "DPI-C" function void srch_uci_clear();
  import "DPI-C" function int srch_uci_job(
    input int b,
    input int a,
    input int e,
    input int w,
    input int n_rnti,
    input int n_id
  );
  import "DPI-C" function int srch_uci_place(
    input int h,
    input int seed,
    input int flips
  );
  import "DPI-C" function int srch_uci_beats(input int h);
  import "DPI-C" function longint srch_uci_beat(
    input int h,
    input int n
  );
  import "DPI-C" function int srch_uci_recovered(input int h);
  import "DPI-C" function void srch_uci_set_missing(
    input int h,
    input int block
  );
  import "DPI-C" function int srch_uci_check(
    input int a,
    input int e,
    input int w
  );

  import "DPI-C" function void srch_bch_clear();
  import "DPI-C" function int srch_bch_job(
    input int b,
    input int cell_id,
    input int lmax_code,
    input int mask,
    input int w
  );
  import "DPI-C" function int srch_bch_check(input int h);
  import "DPI-C" function void srch_bch_set_missing(
    input int h,
    input int nu
  );
  import "DPI-C" function void srch_bch_plan(
    input int h,
    input int nu,
    input int pass,
    input int metric
  );
  import "DPI-C" function int srch_bch_place(
    input int h,
    input int seed,
    input int ssb,
    input int flips
  );
  import "DPI-C" function int srch_bch_expect(
    input int h,
    input int tried,
    input int t0,
    input int t1,
    input int t2
  );
  import "DPI-C" function longint srch_bch_beat(
    input int h,
    input int n
  );

  localparam int unsigned PhaseTimeout = 400000;

  // REFERENCE TYPES
  typedef struct {
    logic [RntiW-1:0] rnti;
    al_code_t al;
    logic [CceW-1:0] cce;
    logic [AW-1:0] a;
    logic size_index;
    logic [PmBaseW-1:0] metric;
    logic [CycleW-1:0] cycles;
    logic [AMax-1:0] payload;
  } ref_hit_t;

  typedef struct {
    srch_job_t job;
    int uci_handle;
    int bch_handle;
    int bch_tried;  // hypotheses the report is built from
    bit accepted;
    longint accept_cycle;
    longint header_cycle;
    bit header_seen;
  } job_rec_t;

  typedef struct {
    longint cycle;
    logic [SlotW-1:0] slot;
    status_e status;
  } kill_rec_t;

  // CLOCK AND RESET
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // INTERFACES
  hps_slot_if slot_bus ();
  hps_srch_job_if job_in ();
  hps_cons_if cons ();
  hps_dec_cmd_if dec_cmd ();
  hps_core_result_if result0 ();
  hps_core_result_if result1 ();
  hps_missing_if missing ();
  hps_rpt_if rpt ();
  hps_stop_if stop_rd ();

  // DUT
  hps_srch u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_bus  (slot_bus.sink),
      .job_in    (job_in.sink),
      .cons      (cons.client),
      .dec_cmd   (dec_cmd.source),
      .stop_rd   (stop_rd.reader),
      .result0   (result0.sink),
      .result1   (result1.sink),
      .missing_in(missing.sink),
      .rpt       (rpt.source)
  );

  // STAND-INS
  logic cons_hold;
  int   cons_delay_max;
  int   cons_flushes;
  int   rr_delay_max;
  int   core_delay_min;
  int   core_delay_max;
  int   dec_ready_percent;
  int   stub_commands;
  int   stub_results;
  int   stub_all_failed;
  int   stub_early_end;
  int   stub_errors;

  srch_stub_cons u_cons (
      .clk      (clk),
      .rst_n    (rst_n),
      .hold     (cons_hold),
      .delay_max(cons_delay_max),
      .port     (cons.server),
      .flushes  (cons_flushes)
  );

  srch_stub_dec u_dec (
      .clk           (clk),
      .rst_n         (rst_n),
      .kill          (slot_bus.kill),
      .rr_delay_max  (rr_delay_max),
      .core_delay_min(core_delay_min),
      .core_delay_max(core_delay_max),
      .ready_percent (dec_ready_percent),
      .dec_cmd       (dec_cmd.sink),
      .result0       (result0.source),
      .result1       (result1.source),
      .missing_out   (missing.source),
      .commands      (stub_commands),
      .results       (stub_results),
      .all_failed    (stub_all_failed),
      .early_end     (stub_early_end),
      .errors        (stub_errors)
  );

  // SLOT BUS, only the kill broadcast matters here
  assign slot_bus.slot_start = 1'b0;
  assign slot_bus.slot_loaded = 1'b1;
  assign slot_bus.slot = '0;
  assign slot_bus.fill_bank = 1'b0;

  kill_t kill_drive;
  assign slot_bus.kill = kill_drive;

  // METRIC-STOP TABLE
  // Two active banks indexed by epoch parity, read one cycle after the address.
  typedef logic [StopPoints-1:0][PmBaseW-1:0] stop_set_t;

  stop_set_t stop_table[2][AlNum][StopKBins];
  logic [EpochW-1:0] slot_epoch[int];

  always @(posedge clk) begin
    if (int'(stop_rd.al) < AlNum) begin
      stop_rd.threshold <= stop_table[stop_rd.parity][stop_rd.al][stop_rd.k_bin];
    end else begin
      stop_rd.threshold <= 'x;
    end
  end

  // Every job of one slot carries the epoch of that slot.
  function automatic logic [EpochW-1:0] epoch_of(input int slot);
    if (!slot_epoch.exists(slot)) slot_epoch[slot] = EpochW'($urandom);
    return slot_epoch[slot];
  endfunction

  function automatic int k_bin_of(input int k);
    if (k < 64) return 0;
    if (k < 96) return 1;
    if (k < 128) return 2;
    return 3;
  endfunction

  function automatic stop_set_t stop_expected(input int slot, input al_code_t al,
                                              input logic [AW-1:0] a);
    return stop_table[epoch_of(slot)%2][al][k_bin_of(int'(a)+CrcW)];
  endfunction

  // Bank 0 holds the reset table, bank 1 a looser one with some checkpoints off.
  // A scale below 100 tightens both.
  task automatic load_stop_tables(input int percent);
    for (int code = 0; code < AlNum; code++) begin
      for (int bin = 0; bin < StopKBins; bin++) begin
        for (int point = 0; point < StopPoints; point++) begin
          int base;
          base = int'(StopReset[code][bin][point]);
          if (base == int'(StopOff)) begin
            stop_table[0][code][bin][point] = StopOff;
            stop_table[1][code][bin][point] = StopOff;
          end else begin
            stop_table[0][code][bin][point] = PmBaseW'(base * percent / 100);
            stop_table[1][code][bin][point] = $urandom_range(5) == 0 ? StopOff :
                PmBaseW'(base * percent / 100 + 1 + $urandom_range(40));
          end
        end
      end
    end
  endtask

  // SCOREBOARD STATE
  job_rec_t recs[$];
  kill_rec_t kills[$];
  int push_index;
  int accept_index;
  int report_index;
  int errors;
  int checks;
  int reports_ok;
  int hits_seen;
  int skipped_seen;
  int killed_seen;
  int table_full_seen;
  logic [RptW-1:0] packet[$];

  // test knobs
  int job_gap_max;
  int rpt_ready_percent;
  logic rpt_hold;
  bit table_model;
  bit table_relaxed;
  bit hits_full_mode;
  string phase_name;

  // decode log, key text to count
  int decode_count[string];
  string decode_order[$];

  // JOB DRIVER
  // Like hps_slot, which is reset in the same cycles, the driver offers no job in reset.
  logic driver_clear;

  always @(posedge clk) begin
    if (driver_clear || !rst_n) begin
      job_in.valid <= 1'b0;
    end else begin
      if (job_in.valid && job_in.ready) begin
        recs[accept_index].accepted = 1'b1;
        recs[accept_index].accept_cycle = cycle;
        accept_index++;
        job_in.valid <= 1'b0;
      end
      if ((!job_in.valid || job_in.ready) && push_index < recs.size() && $urandom_range(
              job_gap_max
          ) == 0) begin
        job_in.valid <= 1'b1;
        job_in.job   <= recs[push_index].job;
        push_index++;
      end
    end
  end

  // REPORT SINK
  always @(posedge clk) begin
    rpt.ready <= !rpt_hold && $urandom_range(99) < rpt_ready_percent;
  end

  // KILL LOG
  always @(posedge clk) begin
    if (rst_n && kill_drive.valid && kill_drive.srch_en) begin
      kills.push_back('{cycle: cycle, slot: kill_drive.srch_slot, status: kill_drive.status});
    end
  end

  // DECODE LOG
  function automatic string key_text(input logic [SlotW-1:0] slot, input al_code_t al,
                                     input logic [CceW-1:0] cce, input logic [AW-1:0] a,
                                     input logic [CinitW-1:0] c_init);
    return $sformatf("%0d/%0d/%0d/%0d/%0h", slot, al, cce, a, c_init);
  endfunction

  always @(posedge clk) begin
    if (rst_n && dec_cmd.valid && dec_cmd.ready) begin
      string text;
      text = key_text(dec_cmd.cmd.slot, dec_cmd.cmd.al, dec_cmd.cmd.cce, dec_cmd.cmd.a,
                      dec_cmd.cmd.c_init);
      if (dec_cmd.cmd.kind == KindUci) begin
        text = $sformatf("uci/%0d/%0d/%0d", dec_cmd.cmd.slot, dec_cmd.cmd.uci.llr_start,
                         dec_cmd.cmd.uci.block);
      end
      if (dec_cmd.cmd.kind == KindPbch) begin
        text = $sformatf("bch/%0d/%0d/%0d/%0d", dec_cmd.cmd.slot, dec_cmd.cmd.uci.llr_start,
                         dec_cmd.cmd.c_init, dec_cmd.cmd.nu);
      end
      if (decode_count.exists(text)) begin
        decode_count[text] = decode_count[text] + 1;
      end else begin
        decode_count[text] = 1;
      end
      decode_order.push_back(text);
      if (dec_cmd.cmd.kind != KindUci) check_stop(dec_cmd.cmd);
    end
  end

  int stop_errors;

  function automatic void check_stop(input dec_cmd_t cmd);
    stop_set_t threshold;
    threshold = stop_expected(int'(cmd.slot), cmd.al, cmd.a);
    for (int point = 0; point < StopPoints; point++) begin
      if (int'(cmd.stop.index[point]) != srch_stop_after(
              int'(cmd.a) + CrcW, point
          ) || cmd.stop.threshold[point] !== threshold[point]) begin
        if (stop_errors < 10) begin
          $display(
              "ERROR %s: checkpoint %0d of slot %0d AL code %0d A %0d is index %0d threshold %0d, expected %0d and %0d",
              phase_name, point, cmd.slot, cmd.al, cmd.a, cmd.stop.index[point],
              cmd.stop.threshold[point], srch_stop_after(int'(cmd.a) + CrcW, point),
              threshold[point]);
        end
        stop_errors++;
        errors++;
        break;
      end
    end
  endfunction

  // REFERENCE
  // Candidates in enumeration order, with the skip rules applied.
  typedef struct {
    al_code_t al;
    logic [CceW-1:0] cce;
    logic [AW-1:0] a;
    logic size_index;
  } ref_cand_t;

  function automatic void enumerate(input srch_job_t job, output ref_cand_t cands[$],
                                    output bit skipped);
    cands   = {};
    skipped = 0;
    for (int code = 0; code < AlNum; code++) begin
      int count;
      int al;
      count = int'(job.desc.count[code]);
      if (count > CandPerAl) count = CandPerAl;
      al = 1 << code;
      for (int index = 0; index < count; index++) begin
        for (int size_index = 0; size_index < SizeNum; size_index++) begin
          int a;
          int cce;
          a   = int'(job.meta.cfg.size[size_index]);
          cce = int'(job.desc.cce[code][index]);
          if (size_index == 1 && job.meta.cfg.size[1] == job.meta.cfg.size[0]) continue;
          if (a < AMin || a > AMax || cce + al > CceNum || a + CrcW > LlrPerCce * al) begin
            skipped = 1;
            continue;
          end
          cands.push_back('{al: al_code_t'(code), cce: CceW'(cce), a: AW'(a),
                          size_index: size_index[0]});
        end
      end
    end
  endfunction

  function automatic void candidate_hits(input srch_job_t job, input ref_cand_t cand,
                                         inout ref_hit_t hits[$]);
    int handle;
    int c_init;
    stop_set_t threshold;
    c_init = srch_c_init(int'(job.meta.cfg.n_rnti), int'(job.meta.cfg.n_id));
    threshold = stop_expected(int'(job.desc.slot), cand.al, cand.a);
    handle = srch_decode(
        int'(job.desc.slot[0]),
        int'(cand.al),
        int'(cand.cce),
        int'(cand.a),
        c_init,
        int'(threshold[0]),
        int'(threshold[1]),
        int'(threshold[2])
    );
    if (handle < 0) begin
      $display("ERROR reference decode failed");
      errors++;
      return;
    end
    for (int index = 0; index < RntiNum; index++) begin
      int best;
      int best_metric;
      if (!job.meta.cfg.rnti_valid[index]) continue;
      best = -1;
      best_metric = 0;
      for (int path = 0; path < ListSize; path++) begin
        int syndrome;
        int metric;
        syndrome = srch_res_syndrome(handle, path);
        metric   = srch_res_metric(handle, path);
        if (srch_res_failed(handle, path) != 0) continue;
        if ((syndrome >> 16) != 0 || (syndrome & 32'hFFFF) != int'(job.meta.cfg.rnti[index]))
          continue;
        if (best < 0 || metric < best_metric) begin
          best = path;
          best_metric = metric;
        end
      end
      if (best >= 0) begin
        ref_hit_t hit;
        logic [KMax-1:0] bits;
        for (int word = 0; word < (KMax + 31) / 32; word++) begin
          logic [31:0] value;
          value = srch_res_bits(handle, best, word);
          for (int bit_index = 0; bit_index < 32; bit_index++) begin
            if (32 * word + bit_index < KMax) bits[32*word+bit_index] = value[bit_index];
          end
        end
        hit.rnti = job.meta.cfg.rnti[index];
        hit.al = cand.al;
        hit.cce = cand.cce;
        hit.a = cand.a;
        hit.size_index = cand.size_index;
        hit.metric = PmBaseW'(best_metric);
        hit.cycles = CycleW'(srch_res_cycles(handle));
        hit.payload = '0;
        for (int position = 0; position < int'(cand.a); position++) begin
          hit.payload[int'(cand.a)-1-position] = bits[position];
        end
        hits.push_back(hit);
      end
    end
  endfunction

  // Decode table occupancy for the table-full case, valid while no entry is freed.
  int table_keys[string];

  function automatic void expected_job(input srch_job_t job, output rpt_flags_t flags,
                                       output ref_hit_t hits[$]);
    ref_cand_t cands[$];
    bit skipped;
    int c_init;
    enumerate(job, cands, skipped);
    flags = '0;
    flags.skipped = skipped;
    hits = {};
    c_init = srch_c_init(int'(job.meta.cfg.n_rnti), int'(job.meta.cfg.n_id));
    foreach (cands[i]) begin
      if (table_model) begin
        string text;
        text = key_text(job.desc.slot, cands[i].al, cands[i].cce, cands[i].a, CinitW'(c_init));
        if (!table_keys.exists(text)) begin
          if (table_keys.size() == DecEntries) begin
            flags.table_full = 1;
            break;
          end
          table_keys[text] = 1;
        end
      end
      candidate_hits(job, cands[i], hits);
    end
  endfunction

  function automatic status_e expected_status(input job_rec_t rec);
    if (rec.job.meta.status != StOk) return rec.job.meta.status;
    foreach (kills[i]) begin
      if (kills[i].slot == rec.job.desc.slot && rec.accept_cycle <= kills[i].cycle
          && rec.header_cycle > kills[i].cycle) begin
        return kills[i].status;
      end
    end
    return StOk;
  endfunction

  // REPORT CHECK
  function automatic bit hit_matches(input ref_hit_t hit, input logic [RptW-1:0] beats[4]);
    rpt_hit_t first;
    logic [AMax-1:0] payload;
    first   = rpt_hit_t'(beats[0]);
    payload = {beats[3][27:0], beats[2], beats[1][63:16]};
    return first.reserved == '0 && first.rnti == hit.rnti && first.al == hit.al
        && first.cce == hit.cce && first.a == hit.a && first.size_index == hit.size_index
        && first.metric == hit.metric && beats[1][15:0] == hit.cycles && payload == hit.payload
        && beats[3][63:28] == '0;
  endfunction

  // UCI REPORT CHECK
  int uci_reports;
  int uci_recovered;
  int uci_failed_blocks;
  int uci_missing_blocks;

  function automatic bit uci_invalid(input srch_job_t job);
    return !job.meta.cfg.valid || srch_uci_check(
        int'(job.desc.a), int'(job.desc.e), int'(job.desc.llr_word)
    ) != 0;
  endfunction

  function automatic bit uci_two_blocks(input srch_job_t job);
    return job.desc.a >= UciAW'(UciASegLong)
        || (job.desc.a >= UciAW'(UciASegShort) && job.desc.e >= UciEW'(UciESeg));
  endfunction

  task automatic check_uci_packet(input job_rec_t rec);
    rpt_header_t header;
    status_e status;
    rpt_udec_t info;
    bit ok;
    ok = 1;
    header = rpt_header_t'(packet[0]);
    status = rec.job.meta.status;
    if (status == StOk && uci_invalid(rec.job)) status = StInvalid;
    if (status == StOk) status = expected_status(rec);
    checks++;
    uci_reports++;

    if (header.is_search != 1'b1 || header.kind != KindUci || header.seq != rec.job.meta.seq
        || header.slot != rec.job.desc.slot || header.ue != rec.job.desc.ue
        || header.epoch != rec.job.meta.epoch || header.status != status
        || header.hit_count != '0 || header.flags != '0 || header.reserved != '0
        || header.reserved_ue != 1'b0) begin
      $display("ERROR %s job %0d: UCI header %h, expected status %0d seq %0d slot %0d",
               phase_name, report_index, packet[0], status, rec.job.meta.seq, rec.job.desc.slot);
      ok = 0;
    end

    if (status != StOk) begin
      killed_seen += int'(status inside {StAborted, StOverrun});
      info = '0;
      if (packet.size() == 2) info = rpt_udec_t'(packet[1]);
      if (packet.size() != 2 || info.a != rec.job.desc.a || info.e != rec.job.desc.e
          || info.llr_word != rec.job.desc.llr_word || info.two_blocks != uci_two_blocks(rec.job)
          || info.pass0 || info.pass1 || info.missing0 || info.missing1
          || info.reserved != '0) begin
        $display("ERROR %s job %0d: UCI report with status %0d has %0d beats, beat 1 %h",
                 phase_name, report_index, status, packet.size(),
                 packet.size() > 1 ? packet[1] : '0);
        ok = 0;
      end
    end else begin
      int beats;
      beats = srch_uci_beats(rec.uci_handle);
      if (packet.size() != beats + 1) begin
        $display("ERROR %s job %0d: UCI report of %0d beats, expected %0d", phase_name,
                 report_index, packet.size(), beats + 1);
        ok = 0;
      end
      for (int n = 1; n <= beats && n < packet.size() && ok; n++) begin
        logic [RptW-1:0] expected;
        expected = RptW'(srch_uci_beat(rec.uci_handle, n));
        if (packet[n] !== expected) begin
          $display("ERROR %s job %0d (A %0d E %0d): UCI beat %0d is %h, expected %h", phase_name,
                   report_index, rec.job.desc.a, rec.job.desc.e, n, packet[n], expected);
          ok = 0;
        end
      end
      info = rpt_udec_t'(packet[1]);
      uci_recovered += srch_uci_recovered(rec.uci_handle);
      uci_failed_blocks += int'(!info.pass0) + int'(info.two_blocks && !info.pass1);
      uci_missing_blocks += int'(info.missing0) + int'(info.missing1);
    end

    if (ok) begin
      reports_ok++;
    end else begin
      errors++;
    end
  endtask

  // PBCH REPORT CHECK
  // With TABLE_FULL set, the hypotheses decoded are the first ones of the
  // mask in nu order, as many as the table took, so the report must match
  // one such prefix.
  int bch_reports;
  int bch_passed_jobs;
  int bch_recovered;
  int bch_table_full;
  int bch_missing_jobs;

  task automatic check_bch_packet(input job_rec_t rec);
    rpt_header_t header;
    status_e status;
    rpt_bdec_t info;
    bit ok;
    ok = 1;
    header = rpt_header_t'(packet[0]);
    status = rec.job.meta.status;
    if (status == StOk && srch_bch_check(rec.bch_handle) != 0) status = StInvalid;
    if (status == StOk) status = expected_status(rec);
    checks++;
    bch_reports++;

    if (header.is_search != 1'b1 || header.kind != KindPbch || header.seq != rec.job.meta.seq
        || header.slot != rec.job.desc.slot || header.ue != '0
        || header.epoch != rec.job.meta.epoch || header.status != status
        || header.hit_count != '0 || header.flags.skipped || header.flags.hits_dropped
        || header.flags.truncated || (status != StOk && header.flags.table_full)
        || header.reserved != '0 || header.reserved_ue != 1'b0) begin
      $display("ERROR %s job %0d: PBCH header %h, expected status %0d seq %0d slot %0d",
               phase_name, report_index, packet[0], status, rec.job.meta.seq, rec.job.desc.slot);
      ok = 0;
    end

    if (status != StOk) begin
      killed_seen += int'(status inside {StAborted, StOverrun});
      info = '0;
      if (packet.size() == 2) info = rpt_bdec_t'(packet[1]);
      if (packet.size() != 2 || info.cell_id != rec.job.desc.pbch.cell_id
          || info.lmax != rec.job.desc.pbch.lmax || info.mask != rec.job.desc.pbch.mask
          || info.llr_word != rec.job.desc.llr_word || info.pass || info.nu != '0
          || info.passed != '0 || info.missing || info.reserved != '0) begin
        $display("ERROR %s job %0d: PBCH report with status %0d has %0d beats, beat 1 %h",
                 phase_name, report_index, status, packet.size(),
                 packet.size() > 1 ? packet[1] : '0);
        ok = 0;
      end
    end else if (packet.size() != 3) begin
      $display("ERROR %s job %0d: PBCH report of %0d beats", phase_name, report_index,
               packet.size());
      ok = 0;
    end else begin
      stop_set_t threshold;
      int count;
      bit found;
      threshold = stop_expected(int'(rec.job.desc.slot), al_code_t'(PbchAlCode), AW'(PbchA));
      count = srch_bch_expect(rec.bch_handle, PbchNuNum, int'(threshold[0]), int'(threshold[1]),
                              int'(threshold[2]));
      found = 0;
      for (int tried = header.flags.table_full ? 0 : count; tried <= count && !found; tried++) begin
        if (header.flags.table_full && tried == count) break;
        void'(srch_bch_expect(rec.bch_handle, tried, int'(threshold[0]), int'(threshold[1]),
                              int'(threshold[2])));
        found = packet[1] === RptW'(srch_bch_beat(rec.bch_handle, 1))
            && packet[2] === RptW'(srch_bch_beat(rec.bch_handle, 2));
        if (found) recs[report_index].bch_tried = tried;
      end
      if (!found) begin
        void'(srch_bch_expect(rec.bch_handle, PbchNuNum, int'(threshold[0]), int'(threshold[1]),
                              int'(threshold[2])));
        $display("ERROR %s job %0d (mask %h): PBCH beats %h %h, expected %h %h%s", phase_name,
                 report_index, rec.job.desc.pbch.mask, packet[1], packet[2],
                 RptW'(srch_bch_beat(rec.bch_handle, 1)), RptW'(srch_bch_beat(rec.bch_handle, 2)),
                 header.flags.table_full ? " or a shorter prefix" : "");
        ok = 0;
      end
      info = rpt_bdec_t'(packet[1]);
      bch_passed_jobs += int'(info.pass);
      bch_recovered += int'(srch_bch_beat(rec.bch_handle, 0) != 0);
      bch_table_full += int'(header.flags.table_full);
      bch_missing_jobs += int'(info.missing);
    end

    if (ok) begin
      reports_ok++;
    end else begin
      errors++;
    end
  endtask

  int hits_full_total;
  int hits_full_dropped_jobs;

  task automatic check_packet();
    job_rec_t rec;
    rpt_header_t header;
    status_e status;
    rpt_flags_t flags;
    ref_hit_t hits[$];
    int count;
    bit ok;

    ok = 1;
    rec = recs[report_index];
    if (rec.job.desc.kind == KindUci) begin
      check_uci_packet(rec);
      return;
    end
    if (rec.job.desc.kind == KindPbch) begin
      check_bch_packet(rec);
      return;
    end
    header = rpt_header_t'(packet[0]);
    status = expected_status(rec);
    checks++;

    if (header.is_search != 1'b1 || header.seq != rec.job.meta.seq
        || header.slot != rec.job.desc.slot || header.ue != rec.job.desc.ue
        || header.epoch != rec.job.meta.epoch || header.status != status
        || header.reserved != '0 || header.reserved_ue != 1'b0 || header.kind != KindPdcch) begin
      $display("ERROR %s job %0d: header %h, expected status %0d seq %0d slot %0d", phase_name,
               report_index, packet[0], status, rec.job.meta.seq, rec.job.desc.slot);
      ok = 0;
    end

    if (status != StOk) begin
      killed_seen += int'(rec.job.meta.status == StOk);
      if (header.hit_count != '0 || header.flags != '0 || packet.size() != 1) begin
        $display("ERROR %s job %0d: a report with status %0d carries hits or flags", phase_name,
                 report_index, status);
        ok = 0;
      end
    end else begin
      expected_job(rec.job, flags, hits);
      count = int'(header.hit_count);
      if (packet.size() != 1 + 4 * count) begin
        $display("ERROR %s job %0d: %0d beats for %0d hits", phase_name, report_index,
                 packet.size(), count);
        ok = 0;
      end else if (hits_full_mode) begin
        int next;
        next = 0;
        hits_full_total += count;
        hits_full_dropped_jobs += int'(header.flags.hits_dropped);
        for (int index = 0; index < count && ok; index++) begin
          logic [RptW-1:0] beats[4];
          for (int beat = 0; beat < 4; beat++) beats[beat] = packet[1+4*index+beat];
          while (next < hits.size() && !hit_matches(hits[next], beats)) next++;
          if (next == hits.size()) begin
            $display("ERROR %s job %0d: hit %0d is not one of the expected hits", phase_name,
                     report_index, index);
            ok = 0;
          end
          next++;
        end
        if (header.flags.skipped != flags.skipped || header.flags.table_full
            || header.flags.hits_dropped != (count != hits.size())) begin
          $display("ERROR %s job %0d: flags %b with %0d of %0d hits", phase_name, report_index,
                   header.flags, count, hits.size());
          ok = 0;
        end
      end else if (table_relaxed && header.flags.table_full) begin
        // the hits are those of the candidates looked up before the table filled
        int boundary[$];
        ref_cand_t cands[$];
        ref_hit_t prefix[$];
        bit skipped;
        enumerate(rec.job, cands, skipped);
        boundary.push_back(0);
        foreach (cands[i]) begin
          candidate_hits(rec.job, cands[i], prefix);
          boundary.push_back(prefix.size());
        end
        if (!(count inside {boundary}) || header.flags.skipped != flags.skipped
            || header.flags.hits_dropped) begin
          $display("ERROR %s job %0d: %0d hits with the table full is no candidate prefix",
                   phase_name, report_index, count);
          ok = 0;
        end
        for (int index = 0; index < count && ok; index++) begin
          logic [RptW-1:0] beats[4];
          for (int beat = 0; beat < 4; beat++) beats[beat] = packet[1+4*index+beat];
          if (!hit_matches(hits[index], beats)) begin
            $display("ERROR %s job %0d: hit %0d differs with the table full", phase_name,
                     report_index, index);
            ok = 0;
          end
        end
        table_full_seen++;
      end else begin
        if (count != hits.size() || header.flags != flags) begin
          $display("ERROR %s job %0d: %0d hits flags %b, expected %0d hits flags %b", phase_name,
                   report_index, count, header.flags, hits.size(), flags);
          ok = 0;
        end
        for (int index = 0; index < count && index < hits.size() && ok; index++) begin
          logic [RptW-1:0] beats[4];
          for (int beat = 0; beat < 4; beat++) beats[beat] = packet[1+4*index+beat];
          if (!hit_matches(hits[index], beats)) begin
            $display(
                "ERROR %s job %0d: hit %0d is %h %h %h %h, expected RNTI %h AL %0d CCE %0d A %0d metric %0d",
                phase_name, report_index, index, beats[0], beats[1], beats[2], beats[3],
                hits[index].rnti, hits[index].al, hits[index].cce, hits[index].a,
                hits[index].metric);
            ok = 0;
          end
        end
      end
      hits_seen += count;
      skipped_seen += int'(header.flags.skipped);
    end

    if (ok) begin
      reports_ok++;
    end else begin
      errors++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && rpt.valid) begin
      if (packet.size() == 0 && report_index < recs.size() && !recs[report_index].header_seen) begin
        recs[report_index].header_seen  = 1;
        recs[report_index].header_cycle = cycle;
      end
      if (rpt.ready) begin
        packet.push_back(rpt.data);
        if (rpt.last) begin
          if (report_index >= recs.size()) begin
            $display("ERROR %s: a report with no job", phase_name);
            errors++;
          end else begin
            check_packet();
          end
          report_index++;
          packet = {};
        end
      end
    end
  end

  // TEST HELPERS
  ue_cfg_t ues[8];

  function automatic ue_cfg_t make_ue(
      input logic [RntiW-1:0] n_rnti, input int n_id, input logic [RntiNum-1:0] valid,
      input logic [RntiNum-1:0][RntiW-1:0] rnti, input int size0, input int size1);
    ue_cfg_t cfg;
    cfg = '0;
    cfg.valid = 1'b1;
    cfg.n_id = NidW'(n_id);
    cfg.n_rnti = n_rnti;
    cfg.rnti_valid = valid;
    cfg.rnti = rnti;
    cfg.size[0] = AW'(size0);
    cfg.size[1] = AW'(size1);
    return cfg;
  endfunction

  int seq_next;

  // Adds a job; starts[code] lists the CCE starts of AL code, count forced when given.
  task automatic add_job(input int slot, input int ue, input int starts[5][$],
                         input status_e status = StOk, input int force_count = -1);
    job_rec_t rec;
    rec = '{default: 0};
    rec.uci_handle = -1;
    rec.bch_handle = -1;
    rec.job = '0;
    rec.job.meta.seq = SeqW'(seq_next);
    rec.job.meta.epoch = epoch_of(slot);
    rec.job.meta.status = status;
    rec.job.meta.cfg = ues[ue];
    rec.job.desc.slot = SlotW'(slot);
    rec.job.desc.ue = UeW'(ue);
    for (int code = 0; code < AlNum; code++) begin
      rec.job.desc.count[code] = CandCountW'(starts[code].size());
      foreach (starts[code][i]) begin
        if (i < CandPerAl) rec.job.desc.cce[code][i] = CceW'(starts[code][i]);
      end
    end
    if (force_count >= 0) rec.job.desc.count[0] = CandCountW'(force_count);
    seq_next++;
    recs.push_back(rec);
  endtask

  // Adds a UCI decode job reading bank slot mod 2 at word w.
  task automatic add_uci_job(input int slot, input int ue, input int a, input int e, input int w,
                             input status_e status = StOk);
    job_rec_t rec;
    rec = '{default: 0};
    rec.job = '0;
    rec.job.meta.seq = SeqW'(seq_next);
    rec.job.meta.epoch = epoch_of(slot);
    rec.job.meta.status = status;
    rec.job.meta.cfg = ues[ue];
    rec.job.desc.slot = SlotW'(slot);
    rec.job.desc.ue = UeW'(ue);
    rec.job.desc.kind = KindUci;
    rec.job.desc.a = UciAW'(a);
    rec.job.desc.e = UciEW'(e);
    rec.job.desc.llr_word = WordAddrW'(w);
    // fields of the PDCCH form are ignored in a UCI job
    rec.job.desc.count[1] = CandCountW'(3);
    rec.job.desc.cce[1][0] = CceW'(5);
    rec.uci_handle = srch_uci_job(
        slot % 2, a, e, w, int'(ues[ue].uci_rnti), int'(ues[ue].uci_nid)
    );
    seq_next++;
    recs.push_back(rec);
  endtask

  // Adds a PBCH decode job reading bank slot mod 2 at word w. The UE field and
  // the PDCCH fields are set to show that they are ignored.
  task automatic add_bch_job(input int slot, input int cell_id, input int lmax_code, input int mask,
                             input int w, input status_e status = StOk);
    job_rec_t rec;
    rec = '{default: 0};
    rec.uci_handle = -1;
    rec.job = '0;
    rec.job.meta.seq = SeqW'(seq_next);
    rec.job.meta.epoch = epoch_of(slot);
    rec.job.meta.status = status;
    rec.job.desc.slot = SlotW'(slot);
    rec.job.desc.kind = KindPbch;
    rec.job.desc.llr_word = WordAddrW'(w);
    rec.job.desc.pbch.cell_id = PbchCellW'(cell_id);
    rec.job.desc.pbch.lmax = lmax_e'(lmax_code);
    rec.job.desc.pbch.mask = PbchNuNum'(mask);
    rec.job.desc.count[2] = CandCountW'(2);
    rec.job.desc.cce[2][0] = CceW'(8);
    rec.bch_handle = srch_bch_job(slot % 2, cell_id, lmax_code, mask, w);
    seq_next++;
    recs.push_back(rec);
  endtask

  // Places a PBCH block with SSB index ssb for the last PBCH job added.
  function automatic void bch_place(input int ssb, input int flips = 0);
    if (srch_bch_place(recs[$].bch_handle, $urandom, ssb, flips) != 0) begin
      $display("ERROR %s: PBCH placement failed", phase_name);
      errors++;
    end
  endfunction

  function automatic void bch_plan(input int nu, input int pass, input int metric);
    srch_bch_plan(recs[$].bch_handle, nu, pass, metric);
  endfunction

  function automatic void bch_missing(input int nu);
    srch_bch_set_missing(recs[$].bch_handle, nu);
  endfunction

  // Marks block r of the last UCI job added as read with a word not valid.
  function automatic void uci_missing(input int block);
    srch_uci_set_missing(recs[$].uci_handle, block);
  endfunction

  // Encodes a payload for the last UCI job added.
  function automatic void uci_place(input int flips = 0);
    if (srch_uci_place(recs[$].uci_handle, $urandom, flips) != 0) begin
      $display("ERROR %s: UCI placement failed", phase_name);
      errors++;
    end
  endfunction

  function automatic void set_uci(input int ue, input logic [RntiW-1:0] rnti, input int n_id);
    ues[ue].uci_rnti = rnti;
    ues[ue].uci_nid  = NidW'(n_id);
  endfunction

  function automatic int place(input int b, input int al_code, input int cce, input int a,
                               input int rnti, input int ue, input int flips = 0);
    return srch_bank_place(
        b,
        al_code,
        cce,
        a,
        rnti,
        int'(ues[ue].n_rnti),
        int'(ues[ue].n_id),
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        flips
    );
  endfunction

  task automatic kill_slot(input int slot, input status_e status);
    @(posedge clk);
    kill_drive <= '{
        valid: 1'b1,
        status: status,
        gen_en: 1'b0,
        gen_slot: '0,
        srch_en: 1'b1,
        srch_slot: SlotW'(slot)
    };
    @(posedge clk);
    kill_drive <= '0;
  endtask

  task automatic wait_reports(input int cycles_max);
    longint start;
    start = cycle;
    while (report_index < recs.size() && cycle - start < cycles_max) @(posedge clk);
    if (report_index < recs.size()) begin
      $display("ERROR %s: %0d of %0d reports after %0d cycles", phase_name, report_index,
               recs.size(), cycles_max);
      errors++;
    end
  endtask

  task automatic wait_accepted(input int index);
    while (accept_index <= index) @(posedge clk);
  endtask

  // The table and the hit memory must be empty once every report has left.
  task automatic check_idle();
    repeat (8) @(posedge clk);
`ifndef HPS_GATE_LEVEL
    for (int entry = 0; entry < DecEntries; entry++) begin
      if (u_dut.u_table.state[entry] != hps_srch_pkg::EntFree) begin
        $display("ERROR %s: decode entry %0d still held", phase_name, entry);
        errors++;
        break;
      end
    end
    if (u_dut.u_hits.used != '0) begin
      $display("ERROR %s: hit records still held", phase_name);
      errors++;
    end
    if (u_dut.u_store.used != '0) begin
      $display("ERROR %s: UCI result store entries still held", phase_name);
      errors++;
    end
`endif
    if (result0.valid || result1.valid) begin
      $display("ERROR %s: a core result was never released", phase_name);
      errors++;
    end
  endtask

  int phases_passed;
  int phases_failed;
  int phase_errors;

  task automatic start_phase(input string name);
    phase_name   = name;
    phase_errors = errors + stub_errors;
    rst_n <= 1'b0;
    driver_clear <= 1'b1;
    kill_drive <= '0;
    recs   = {};
    kills  = {};
    packet = {};
    decode_count.delete();
    decode_order = {};
    table_keys.delete();
    push_index = 0;
    accept_index = 0;
    report_index = 0;
    table_model = 0;
    table_relaxed = 0;
    hits_full_mode = 0;
    slot_epoch.delete();
    srch_uci_clear();
    srch_bch_clear();
    load_stop_tables(100);
    cons_hold <= 1'b0;
    cons_delay_max = 8;
    rr_delay_max = 16;
    core_delay_min = 20;
    core_delay_max = 80;
    dec_ready_percent = 80;
    job_gap_max = 2;
    rpt_ready_percent = 70;
    rpt_hold <= 1'b0;
    repeat (2) @(posedge clk);
    driver_clear <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  int flushes_total;
  int all_failed_total;

  task automatic end_phase();
    int found;
    flushes_total += cons_flushes;
    all_failed_total += stub_all_failed;
    found = errors + stub_errors - phase_errors;
    if (found == 0) begin
      phases_passed++;
      $display("PASS %s (%0d reports)", phase_name, report_index);
    end else begin
      phases_failed++;
      $display("FAIL %s (%0d errors)", phase_name, found);
    end
  endtask

  function automatic int count_of(input string text);
    return decode_count.exists(text) ? decode_count[text] : 0;
  endfunction

  // PHASES
  task automatic phase_enum();
    int starts[5][$];
    int c_init;
    string order_expected[$];
    int expected_index[string];
    start_phase("enumeration");
    core_delay_min = 3000;
    core_delay_max = 3200;
    ues[0] = make_ue(16'h1234, 17, 4'b0011, {16'h0, 16'h0, 16'hFFFE, 16'h4E21}, 39, 57);
    ues[1] = make_ue(16'h1234, 17, 4'b0001, {16'h0, 16'h0, 16'h0, 16'h4E21}, 90, 0);
    ues[2] = make_ue(16'h1234, 17, 4'b0001, {16'h0, 16'h0, 16'h0, 16'h4E21}, 39, 39);
    srch_bank_noise(0, 1, 8);
    void'(place(0, 0, 30, 57, 16'h4E21, 0));
    void'(place(0, 1, 4, 39, 16'h4E21, 0));
    void'(place(0, 2, 16, 57, 16'hFFFE, 0));
    void'(place(0, 3, 40, 39, 16'h4E21, 0));
    void'(place(0, 4, 56, 57, 16'hFFFE, 0));

    starts = '{'{30, 74, 75}, '{4, 74}, '{16}, '{40}, '{56, 60}};
    add_job(300, 0, starts);
    starts = '{'{30}, '{4}, '{}, '{}, '{}};
    add_job(300, 1, starts);
    starts = '{'{}, '{4}, '{}, '{}, '{}};
    add_job(300, 2, starts);
    add_job(300, 0, starts, StLate);
    starts = '{'{30, 31, 32, 33, 34, 35, 36, 37}, '{}, '{}, '{}, '{}};
    add_job(300, 0, starts, StOk, 12);
    starts = '{'{}, '{}, '{}, '{}, '{}};
    add_job(300, 0, starts);
    add_job(300, 2, starts, StInvalid);

    // new keys in allocation order
    foreach (recs[j]) begin
      ref_cand_t cands[$];
      bit skipped;
      if (recs[j].job.meta.status != StOk) continue;
      enumerate(recs[j].job, cands, skipped);
      c_init = srch_c_init(int'(recs[j].job.meta.cfg.n_rnti), int'(recs[j].job.meta.cfg.n_id));
      foreach (cands[i]) begin
        string text;
        text =
            key_text(recs[j].job.desc.slot, cands[i].al, cands[i].cce, cands[i].a, CinitW'(c_init));
        if (!expected_index.exists(text)) begin
          expected_index[text] = order_expected.size();
          order_expected.push_back(text);
        end
      end
    end

    wait_reports(PhaseTimeout);
    if (decode_order.size() != order_expected.size()) begin
      $display("ERROR %s: %0d decodes, expected %0d", phase_name, decode_order.size(),
               order_expected.size());
      errors++;
    end else begin
      foreach (order_expected[i]) begin
        if (decode_order[i] != order_expected[i]) begin
          $display("ERROR %s: decode %0d is %s, expected %s", phase_name, i, decode_order[i],
                   order_expected[i]);
          errors++;
        end
      end
    end
    if (hits_seen == 0) begin
      $display("ERROR %s: no hit at all, the case proves nothing", phase_name);
      errors++;
    end
    check_idle();
    end_phase();
  endtask

  task automatic phase_shared();
    int starts[5][$];
    int c_init;
    int hits_before;
    start_phase("shared candidate");
    core_delay_min = 400;
    core_delay_max = 500;
    hits_before = hits_seen;
    ues[3] = make_ue(16'h0000, 500, 4'b0011, {16'h0, 16'h0, 16'h1111, 16'hFFFF}, 40, 60);
    ues[4] = make_ue(16'h0000, 500, 4'b0011, {16'h0, 16'h0, 16'hFFFF, 16'h2222}, 40, 40);
    srch_bank_noise(1, 2, 12);
    void'(place(1, 2, 8, 40, 16'hFFFF, 3));
    void'(place(1, 1, 20, 60, 16'h1111, 3));
    starts = '{'{}, '{20}, '{8}, '{}, '{}};
    add_job(301, 3, starts);
    add_job(301, 4, starts);
    wait_reports(PhaseTimeout);
    c_init = srch_c_init(0, 500);
    if (count_of(key_text(301, 2, 8, 40, CinitW'(c_init))) != 1) begin
      $display("ERROR %s: shared candidate decoded %0d times", phase_name, count_of(
               key_text(301, 2, 8, 40, CinitW'(c_init))));
      errors++;
    end
    if (hits_seen - hits_before != 3) begin
      $display("ERROR %s: %0d hits, expected 3", phase_name, hits_seen - hits_before);
      errors++;
    end
    check_idle();
    end_phase();
  endtask

  task automatic phase_rnti();
    int starts[5][$];
    int handle;
    bit valid_elsewhere;
    int hits_before;
    start_phase("unconfigured RNTI");
    hits_before = hits_seen;
    ues[5] = make_ue(16'h0505, 77, 4'b0101, {16'h0, 16'h5555, 16'h4444, 16'h3333}, 44, 44);
    srch_bank_noise(0, 3, 10);
    void'(place(0, 1, 10, 44, 16'h4444, 5));
    void'(place(0, 1, 12, 44, 16'h6666, 5));
    void'(place(0, 1, 14, 44, 16'h5555, 5));
    starts = '{'{}, '{10, 12, 14}, '{}, '{}, '{}};
    add_job(302, 5, starts);
    wait_reports(PhaseTimeout);
    // the CRC of the first two is valid under its own RNTI, so the case is meaningful
    foreach (recs[0].job.desc.cce[1][i]) begin
      if (i < 2) begin
        valid_elsewhere = 0;
        handle = srch_decode(
            0,
            1,
            int'(recs[0].job.desc.cce[1][i]),
            44,
            srch_c_init(
                16'h0505, 77
            ),
            int'(StopOff),
            int'(StopOff),
            int'(StopOff)
        );
        for (int path = 0; path < ListSize; path++) begin
          if (srch_res_failed(
                  handle, path
              ) == 0 && (srch_res_syndrome(
                  handle, path
              ) == 16'h4444 || srch_res_syndrome(
                  handle, path
              ) == 16'h6666)) begin
            valid_elsewhere = 1;
          end
        end
        if (!valid_elsewhere) begin
          $display("ERROR %s: candidate %0d does not decode under its own RNTI", phase_name, i);
          errors++;
        end
      end
    end
    if (hits_seen - hits_before != 1) begin
      $display("ERROR %s: %0d hits, expected only the configured RNTI", phase_name,
               hits_seen - hits_before);
      errors++;
    end
    check_idle();
    end_phase();
  endtask

  task automatic phase_table_full();
    int starts[5][$];
    int full_jobs;
    start_phase("table full");
    table_model = 1;
    cons_hold <= 1'b1;
    ues[6] = make_ue(16'h0101, 1, 4'b0001, {16'h0, 16'h0, 16'h0, 16'h7777}, 20, 30);
    ues[7] = make_ue(16'h0202, 2, 4'b0001, {16'h0, 16'h0, 16'h0, 16'h7777}, 20, 30);
    srch_bank_noise(1, 4, 16);
    void'(place(1, 0, 3, 20, 16'h7777, 6));
    void'(place(1, 1, 40, 30, 16'h7777, 7));
    void'(place(1, 4, 56, 20, 16'h7777, 7));
    starts = '{
        '{0, 1, 2, 3, 4, 5, 6, 7},
        '{8, 10, 12, 14, 16, 18, 20, 22},
        '{24, 28, 32, 36, 40, 44, 48, 52},
        '{0, 8, 16, 24, 32, 40, 48, 56},
        '{0, 8, 16, 24, 32, 40, 48, 56}
    };
    add_job(303, 6, starts);
    starts = '{
        '{0, 1, 2, 3, 4, 5, 6, 7},
        '{40, 10, 12, 14, 16, 18, 20, 22},
        '{24, 28, 32, 36, 40, 44, 48, 52},
        '{0, 8, 16, 24, 32, 40, 48, 56},
        '{0, 8, 16, 24, 32, 40, 48, 56}
    };
    add_job(303, 7, starts);
    starts = '{
        '{0, 1, 2, 3, 4, 5, 6, 7},
        '{8, 10, 12, 14, 16, 18, 20, 22},
        '{24, 28, 32, 36, 40, 44, 48, 52},
        '{0, 8, 16, 24, 32, 40, 48, 56},
        '{0, 8, 16, 24, 32, 40, 48, 57}
    };
    add_job(303, 6, starts);
    wait_accepted(2);
    repeat (300) @(posedge clk);
    cons_hold <= 1'b0;
    wait_reports(PhaseTimeout);
    full_jobs = 0;
    for (int job = 0; job < 3; job++) begin
      rpt_flags_t flags;
      ref_hit_t   hits  [$];
      // recomputed without the occupancy model only to count the flag
      table_model = 0;
      expected_job(recs[job].job, flags, hits);
    end
    check_idle();
    // a later job runs normally once the table has drained
    table_model = 0;
    starts = '{'{3}, '{}, '{}, '{}, '{}};
    add_job(303, 6, starts);
    wait_reports(PhaseTimeout);
    check_idle();
    end_phase();
  endtask

  task automatic phase_hits_full();
    int starts[5][$];
    longint start;
    start_phase("hit memory full");
    hits_full_mode = 1;
    rpt_hold <= 1'b1;
    hits_full_total = 0;
    hits_full_dropped_jobs = 0;
    core_delay_min = 5;
    core_delay_max = 20;
    ues[0] = make_ue(16'h0303, 3, 4'b1111, {16'h8888, 16'h8888, 16'h8888, 16'h8888}, 30, 30);
    srch_bank_noise(0, 5, 8);
    for (int cce = 0; cce < CceNum; cce++) begin
      void'(place(0, 0, cce, 30, 16'h8888, 0));
    end
    for (int job = 0; job < 10; job++) begin
      starts = '{'{}, '{}, '{}, '{}, '{}};
      for (int i = 0; i < CandPerAl; i++) starts[0].push_back(8 * job + i);
      add_job(304, 0, starts);
    end
    wait_accepted(9);
    start = cycle;
    while ((stub_results < stub_commands || stub_commands < CceNum) && cycle - start < PhaseTimeout) begin
      @(posedge clk);
    end
    repeat (200) @(posedge clk);
    rpt_hold <= 1'b0;
    wait_reports(PhaseTimeout);
    if (hits_full_total != HitRecords || hits_full_dropped_jobs == 0) begin
      $display("ERROR %s: %0d hits reported with %0d jobs flagged, expected %0d", phase_name,
               hits_full_total, hits_full_dropped_jobs, HitRecords);
      errors++;
    end
    check_idle();
    end_phase();
  endtask

  task automatic phase_kill_enum();
    int starts[5][$];
    int big[5][$];
    start_phase("kill during enumeration");
    ues[0] = make_ue(16'h1234, 17, 4'b0011, {16'h0, 16'h0, 16'hFFFE, 16'h4E21}, 39, 57);
    ues[6] = make_ue(16'h0101, 1, 4'b0001, {16'h0, 16'h0, 16'h0, 16'h7777}, 20, 30);
    srch_bank_noise(0, 6, 8);
    srch_bank_noise(1, 7, 8);
    void'(place(0, 1, 4, 39, 16'h4E21, 0));
    void'(place(1, 0, 3, 20, 16'h7777, 6));
    job_gap_max = 0;
    starts = '{'{}, '{4}, '{}, '{}, '{}};
    add_job(306, 0, starts);
    big = '{
        '{0, 1, 2, 3, 4, 5, 6, 7},
        '{8, 10, 12, 14, 16, 18, 20, 22},
        '{24, 28, 32, 36, 40, 44, 48, 52},
        '{0, 8, 16, 24, 32, 40, 48, 56},
        '{0, 8, 16, 24, 32, 40, 48, 56}
    };
    add_job(305, 6, big);
    add_job(306, 0, starts);
    wait_accepted(1);
    repeat (12) @(posedge clk);
    kill_slot(305, StAborted);
    starts = '{'{3}, '{}, '{}, '{}, '{}};
    add_job(305, 6, starts);
    wait_reports(PhaseTimeout);
    if (expected_status(recs[1]) != StAborted) begin
      $display("ERROR %s: the long job was not caught by the kill", phase_name);
      errors++;
    end
    check_idle();
    end_phase();
  endtask

  // A kill in the cycle that a job is taken marks the job, unless the queue
  // has already given it a status of its own.
  task automatic phase_kill_intake();
    int starts[5][$];
    status_e kill_status[2] = '{StAborted, StOverrun};
    status_e expected[2] = '{StAborted, StLate};
    start_phase("kill at intake");
    ues[0] = make_ue(16'h1234, 17, 4'b0011, {16'h0, 16'h0, 16'hFFFE, 16'h4E21}, 39, 57);
    srch_bank_noise(0, 6, 8);
    srch_bank_noise(1, 7, 8);
    void'(place(0, 1, 4, 39, 16'h4E21, 0));
    job_gap_max = 0;
    starts = '{'{}, '{4}, '{}, '{}, '{}};
    for (int job = 0; job < 2; job++) begin
      @(posedge clk iff job_in.ready);
      add_job(306 + job, 0, starts, job == 0 ? StOk : StLate);
      wait (push_index == job + 1);
      kill_drive <= '{
          valid: 1'b1,
          status: kill_status[job],
          gen_en: 1'b0,
          gen_slot: '0,
          srch_en: 1'b1,
          srch_slot: SlotW'(306 + job)
      };
      @(posedge clk);
      kill_drive <= '0;
      wait_accepted(job);
      if (recs[job].accept_cycle != kills[job].cycle) begin
        $display("ERROR %s: job %0d was not taken in the cycle of its kill", phase_name, job);
        errors++;
      end
    end
    wait_reports(PhaseTimeout);
    for (int job = 0; job < 2; job++) begin
      if (expected_status(recs[job]) != expected[job]) begin
        $display("ERROR %s: job %0d has model status %0d, expected %0d", phase_name, job,
                 expected_status(recs[job]), expected[job]);
        errors++;
      end
    end
    check_idle();
    end_phase();
  endtask

  task automatic phase_kill_cores();
    int starts[5][$];
    longint start;
    start_phase("kill with both cores busy");
    core_delay_min = 150;
    core_delay_max = 200;
    rr_delay_max = 2;
    ues[3] = make_ue(16'h0000, 500, 4'b0011, {16'h0, 16'h0, 16'h1111, 16'hFFFF}, 40, 60);
    ues[4] = make_ue(16'h0000, 500, 4'b0011, {16'h0, 16'h0, 16'hFFFF, 16'h2222}, 40, 40);
    ues[0] = make_ue(16'h1234, 17, 4'b0011, {16'h0, 16'h0, 16'hFFFE, 16'h4E21}, 39, 57);
    srch_bank_noise(1, 8, 12);
    srch_bank_noise(0, 9, 8);
    void'(place(1, 2, 8, 40, 16'hFFFF, 3));
    void'(place(1, 3, 16, 60, 16'h1111, 3));
    void'(place(0, 1, 4, 39, 16'h4E21, 0));
    starts = '{'{}, '{}, '{8, 12}, '{16, 24}, '{}};
    add_job(307, 3, starts);
    add_job(307, 4, starts);
    starts = '{'{}, '{4}, '{}, '{}, '{}};
    add_job(308, 0, starts);
    start = cycle;
    while (u_dec.core_busy != 2'b11 && cycle - start < 20000) @(posedge clk);
    if (u_dec.core_busy != 2'b11) begin
      $display("ERROR %s: the cores never held two candidates at once", phase_name);
      errors++;
    end
    repeat (20) @(posedge clk);
    kill_slot(307, StOverrun);
    starts = '{'{}, '{}, '{8}, '{}, '{}};
    add_job(307, 3, starts);
    wait_reports(PhaseTimeout);
    if (expected_status(recs[0]) != StOverrun || expected_status(recs[1]) != StOverrun) begin
      $display("ERROR %s: the overlapping jobs were not overrun", phase_name);
      errors++;
    end
    check_idle();
    end_phase();
  endtask

  // One job at a time: a kill while its dispatch waits for construction, then
  // kills 0 to 4 cycles after its first core result is offered.
  task automatic phase_kill_edges();
    int starts[5][$];
    int slot;
    int hits_before;
    longint start;
    start_phase("kill at dispatch and walk start");
    job_gap_max = 0;
    ues[2] = make_ue(16'h1234, 17, 4'b0001, {16'h0, 16'h0, 16'h0, 16'h4E21}, 39, 39);
    srch_bank_noise(0, 13, 8);
    void'(place(0, 1, 4, 39, 16'h4E21, 2));
    starts = '{'{}, '{4}, '{}, '{}, '{}};

    // Dispatch held in its construction request
    cons_hold <= 1'b1;
    add_job(330, 2, starts);
    start = cycle;
    while (!cons.req_valid && cycle - start < 2000) @(posedge clk);
    repeat (5) @(posedge clk);
    if (!cons.req_valid) begin
      $display("ERROR %s: no dispatch waited for construction", phase_name);
      errors++;
    end
    kill_slot(330, StAborted);
    repeat (4) @(posedge clk);
    cons_hold <= 1'b0;
    wait_reports(PhaseTimeout);
    if (expected_status(recs[0]) != StAborted) begin
      $display("ERROR %s: the waiting dispatch was not caught by the kill", phase_name);
      errors++;
    end

    // Walk start
    for (int delay = 0; delay < 5; delay++) begin
      slot = 332 + 2 * delay;
      add_job(slot, 2, starts);
      start = cycle;
      @(posedge clk);
      while (!(result0.valid || result1.valid) && cycle - start < PhaseTimeout) @(posedge clk);
      repeat (delay) @(posedge clk);
      kill_drive <= '{
          valid: 1'b1,
          status: delay % 2 == 0 ? StAborted : StOverrun,
          gen_en: 1'b0,
          gen_slot: '0,
          srch_en: 1'b1,
          srch_slot: SlotW'(slot)
      };
      @(posedge clk);
      kill_drive <= '0;
      wait_reports(PhaseTimeout);
      if (expected_status(recs[recs.size()-1]) == StOk) begin
        $display("ERROR %s: the kill %0d cycles after the result came after the report",
                 phase_name, delay);
        errors++;
      end
    end

    // A job of a later slot still hits
    hits_before = hits_seen;
    add_job(350, 2, starts);
    wait_reports(PhaseTimeout);
    if (hits_seen == hits_before) begin
      $display("ERROR %s: no hit after the kills", phase_name);
      errors++;
    end
    check_idle();
    end_phase();
  endtask

  // Synthetic results with ties, failed paths and unmasked syndrome bits test the
  // path ranking, which clean codewords seldom exercise.
  task automatic phase_ranking();
    int starts[5][$];
    int hits_before;
    start_phase("path ranking");
    hits_before = hits_seen;
    srch_synthetic(0, 1, 16'hA001, 16'hA002, 16'hA003, 16'hA004);
    ues[0] = make_ue(16'h0707, 7, 4'b1011, {16'hA004, 16'hA003, 16'hA002, 16'hA001}, 30, 50);
    ues[1] = make_ue(16'h0707, 7, 4'b1111, {16'hA001, 16'hA001, 16'hA004, 16'hA002}, 30, 30);
    ues[2] = make_ue(16'h0808, 8, 4'b0110, {16'hA002, 16'hA003, 16'hA004, 16'hBEEF}, 50, 70);
    // at most 120 lookups and about 200 hits, so neither the table nor the hit memory fills
    for (int job = 0; job < 6; job++) begin
      for (int code = 0; code < AlNum; code++) begin
        starts[code] = {};
        for (int i = 0; i < 2; i++) starts[code].push_back($urandom_range(CceNum - (1 << code)));
      end
      add_job(320, job % 3, starts);
    end
    wait_reports(PhaseTimeout);
    srch_synthetic(0, 0, 0, 0, 0, 0);
    if (hits_seen - hits_before < 40) begin
      $display("ERROR %s: only %0d hits", phase_name, hits_seen - hits_before);
      errors++;
    end
    $display("  %0d hits", hits_seen - hits_before);
    check_idle();
    end_phase();
  endtask

  // Tight thresholds on a noise bank end most decodes with every path failed,
  // between reports with hits and a token, so the early end is seen to leave
  // report order, statuses and hit fields alone.
  task automatic phase_early_end();
    int starts[5][$];
    int all_failed_before;
    int early_before;
    int hits_before;
    start_phase("early end");
    load_stop_tables(60);
    core_delay_min = 5;
    core_delay_max = 60;
    all_failed_before = stub_all_failed;
    early_before = stub_early_end;
    hits_before = hits_seen;
    ues[0] = make_ue(16'h1234, 17, 4'b0011, {16'h0, 16'h0, 16'hFFFE, 16'h4E21}, 39, 57);
    ues[3] = make_ue(16'h0000, 500, 4'b0011, {16'h0, 16'h0, 16'h1111, 16'hFFFF}, 40, 60);
    srch_bank_noise(0, 11, 31);
    srch_bank_noise(1, 12, 31);
    void'(place(0, 1, 4, 39, 16'h4E21, 0));
    void'(place(1, 2, 8, 40, 16'hFFFF, 3));
    starts = '{'{0, 1, 2, 3}, '{4, 6, 10}, '{8, 12}, '{16}, '{}};
    add_job(312, 0, starts);
    starts = '{'{20, 21, 22, 23}, '{24, 26}, '{8, 28}, '{32}, '{48}};
    add_job(313, 3, starts);
    add_job(312, 0, starts, StLate);
    starts = '{'{1, 2, 40, 41}, '{4, 42}, '{}, '{}, '{}};
    add_job(312, 0, starts);
    starts = '{'{50, 51, 52}, '{}, '{8}, '{}, '{}};
    add_job(313, 3, starts);
    wait_reports(PhaseTimeout);
    $display("  %0d results with every path failed, %0d of them short, %0d hits",
             stub_all_failed - all_failed_before, stub_early_end - early_before,
             hits_seen - hits_before);
    if (stub_early_end == early_before || hits_seen == hits_before) begin
      $display("ERROR %s: no decode ended early, or no hit beside them", phase_name);
      errors++;
    end
    check_idle();
    end_phase();
  endtask

  task automatic phase_reset();
    int starts[5][$];
    start_phase("reset in traffic");
    ues[0] = make_ue(16'h1234, 17, 4'b0011, {16'h0, 16'h0, 16'hFFFE, 16'h4E21}, 39, 57);
    srch_bank_noise(0, 10, 8);
    void'(place(0, 1, 4, 39, 16'h4E21, 0));
    starts = '{'{1, 2, 3}, '{4, 6}, '{8}, '{16}, '{}};
    for (int job = 0; job < 6; job++) add_job(310, 0, starts);
    wait_accepted(2);
    repeat (40) @(posedge clk);
    // jobs in flight at a reset produce no report
    rst_n <= 1'b0;
    driver_clear <= 1'b1;
    job_gap_max = 0;
    repeat (4) @(posedge clk);
    driver_clear <= 1'b0;
    recs = {};
    kills = {};
    packet = {};
    push_index = 0;
    accept_index = 0;
    report_index = 0;
    starts = '{'{}, '{4}, '{}, '{}, '{}};
    add_job(310, 0, starts);
    add_job(310, 0, starts);
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (!(job_in.valid && job_in.ready)) begin
      $display("ERROR %s: job offered after reset not taken at once", phase_name);
      errors++;
    end
    wait_reports(PhaseTimeout);
    check_idle();
    end_phase();
  endtask

  // UCI DECODE JOBS
  // UE 1 scrambles UCI with fields of its own, unlike its PDCCH ones.
  task automatic uci_ues();
    ues[1] = make_ue(16'h0000, 301, 4'b0001, {16'h0, 16'h0, 16'h0, 16'h4E21}, 40, 0);
    set_uci(1, 16'h4E21, 301);
    ues[2] = make_ue(16'h1234, 17, 4'b0011, {16'h0, 16'h0, 16'hFFFE, 16'h4E21}, 39, 57);
    set_uci(2, 16'hC0DE, 1000);
  endtask

  task automatic uci_summary(input int reports_before, input int recovered_before,
                             input int min_recovered);
    $display("  %0d UCI reports, %0d recovered the payload placed", uci_reports - reports_before,
             uci_recovered - recovered_before);
    if (uci_recovered - recovered_before < min_recovered) begin
      $display("ERROR %s: %0d UCI jobs recovered their payload, expected at least %0d",
               phase_name, uci_recovered - recovered_before, min_recovered);
      errors++;
    end
  endtask

  task automatic phase_uci_single();
    int reports_before;
    int recovered_before;
    start_phase("UCI one block");
    reports_before = uci_reports;
    recovered_before = uci_recovered;
    uci_ues();
    srch_bank_noise(0, 20, 6);
    // parity-check bits, n_PC^wm on both sides, repetition, the longest block
    add_uci_job(520, 1, 12, 36, 0);
    uci_place();
    add_uci_job(520, 1, 19, 64, 10);
    uci_place();
    add_uci_job(520, 2, 13, 208, 30);
    uci_place();
    add_uci_job(520, 1, 12, 208, 90);
    uci_place();
    add_uci_job(520, 2, 200, 1728, 150);
    uci_place();
    add_uci_job(520, 1, 1012, 1086, 600);
    uci_place();
    add_uci_job(520, 2, 359, 1088, 880);
    uci_place();
    // too many errors to pass its CRC
    add_uci_job(520, 1, 100, 200, 1160);
    uci_place(2);
    // block payloads that fill whole words, one and two blocks
    add_uci_job(520, 2, 64, 128, 1220);
    uci_place();
    add_uci_job(520, 1, 1024, 2300, 1260);
    uci_place();
    wait_reports(PhaseTimeout);
    uci_summary(reports_before, recovered_before, 9);
    check_idle();
    end_phase();
  endtask

  task automatic phase_uci_two();
    int reports_before;
    int recovered_before;
    start_phase("UCI two blocks");
    reports_before = uci_reports;
    recovered_before = uci_recovered;
    uci_ues();
    srch_bank_noise(1, 21, 6);
    add_uci_job(521, 1, 360, 1088, 0);
    uci_place();
    // odd A and odd E_r
    add_uci_job(521, 2, 361, 1090, 272);
    uci_place();
    add_uci_job(521, 1, 1013, 2200, 545);
    uci_place();
    // the largest payload, ending at the last LLR of the bank
    add_uci_job(521, 2, 1706, 3808, 1096);
    uci_place();
    wait_reports(PhaseTimeout);
    uci_summary(reports_before, recovered_before, 4);
    check_idle();
    end_phase();
  endtask

  // Blocks that rate recovery flags for a word not valid: clean payloads whose
  // decode passes, so the report must clear PASS only for the flag. One
  // block, two blocks with either or both flagged, and clean jobs between.
  task automatic phase_uci_missing();
    int reports_before;
    int recovered_before;
    int missing_before;
    start_phase("UCI LLRs missing");
    reports_before = uci_reports;
    recovered_before = uci_recovered;
    missing_before = uci_missing_blocks;
    uci_ues();
    srch_bank_noise(0, 26, 6);
    add_uci_job(530, 1, 200, 1728, 0);
    uci_place();
    uci_missing(0);
    add_uci_job(530, 2, 19, 64, 440);
    uci_place();
    add_uci_job(530, 1, 360, 1088, 460);
    uci_place();
    uci_missing(1);
    add_uci_job(530, 2, 1013, 2200, 740);
    uci_place();
    uci_missing(0);
    uci_missing(1);
    add_uci_job(530, 1, 400, 1090, 1300);
    uci_place();
    uci_missing(0);
    add_uci_job(530, 2, 12, 36, 1600);
    uci_place();
    wait_reports(PhaseTimeout);
    // only the two clean jobs recover their payload
    uci_summary(reports_before, recovered_before, 2);
    if (uci_recovered - recovered_before != 2 || uci_missing_blocks - missing_before != 5) begin
      $display("ERROR %s: %0d jobs recovered and %0d blocks flagged, expected 2 and 5",
               phase_name, uci_recovered - recovered_before, uci_missing_blocks - missing_before);
      errors++;
    end
    check_idle();
    end_phase();
  endtask

  task automatic phase_uci_invalid();
    int reports_before;
    start_phase("UCI INVALID");
    reports_before = uci_reports;
    uci_ues();
    ues[5] = ues[1];
    ues[5].valid = 1'b0;
    srch_bank_noise(0, 22, 6);
    add_uci_job(522, 1, 40, 200, 0);
    uci_place();
    add_uci_job(522, 1, 11, 200, 100);
    add_uci_job(522, 1, 1707, 4000, 100);
    add_uci_job(522, 1, 40, 201, 100);
    add_uci_job(522, 1, 40, 16, 100);
    add_uci_job(522, 1, 40, 8194, 0);
    add_uci_job(522, 1, 40, 400, 1949);
    add_uci_job(522, 1, 12, 20, 100);
    add_uci_job(522, 5, 40, 200, 0);
    add_uci_job(522, 1, 20, 30, 100);
    // the edges that are still valid
    add_uci_job(522, 1, 12, 22, 200);
    uci_place();
    add_uci_job(522, 1, 40, 392, 1950);
    uci_place();

    // E_r at K_r and K_r + 2 with the 11-bit CRC, which has no parity-check bits
    add_uci_job(522, 1, 20, 32, 300);
    uci_place();
    add_uci_job(522, 1, 21, 32, 400);
    uci_place();
    add_uci_job(522, 1, 21, 34, 500);
    uci_place();
    add_uci_job(522, 1, 1013, 1036, 600);
    uci_place();
    wait_reports(PhaseTimeout);
    for (int job = 1; job < 10; job++) begin
      if (!uci_invalid(recs[job].job)) begin
        $display("ERROR %s: job %0d is valid in the model", phase_name, job);
        errors++;
      end
    end
    check_idle();
    end_phase();
  endtask

  // Six UCI jobs with slow cores: the fifth waits for a store entry, and the
  // PDCCH job behind it waits in queue order.
  task automatic phase_uci_store_full();
    int starts[5][$];
    int reports_before;
    int recovered_before;
    bit waited;
    start_phase("UCI store full");
    reports_before = uci_reports;
    recovered_before = uci_recovered;
    core_delay_min = 300;
    core_delay_max = 400;
    uci_ues();
    srch_bank_noise(0, 23, 6);
    void'(place(0, 1, 4, 39, 16'h4E21, 2));
    for (int job = 0; job < 6; job++) begin
      add_uci_job(524, job % 2 + 1, 20 + 30 * job, 400, 200 + 110 * job);
      uci_place();
    end
    starts = '{'{}, '{4}, '{}, '{}, '{}};
    add_job(524, 2, starts);
    wait_reports(PhaseTimeout);
    // The sixth job is taken only after the fifth has left its wait, which
    // needs the entry of the first job, freed after that job's report.
    waited = recs[5].accepted && recs[0].header_seen && recs[5].accept_cycle > recs[0].header_cycle;
    if (!waited) begin
      $display("ERROR %s: no job waited for a store entry", phase_name);
      errors++;
    end
    uci_summary(reports_before, recovered_before, 6);
    check_idle();
    end_phase();
  endtask

  // UCI and PDCCH jobs of one window; the PDCCH candidates sit below LLR 1,728.
  task automatic phase_uci_mixed();
    int starts[5][$];
    int reports_before;
    int recovered_before;
    int hits_before;
    start_phase("UCI and PDCCH in one window");
    reports_before = uci_reports;
    recovered_before = uci_recovered;
    hits_before = hits_seen;
    uci_ues();
    ues[3] = make_ue(16'h0000, 500, 4'b0011, {16'h0, 16'h0, 16'h1111, 16'hFFFF}, 40, 60);
    set_uci(3, 16'h0042, 7);
    srch_bank_noise(0, 24, 8);
    void'(place(0, 2, 8, 40, 16'hFFFF, 3));
    void'(place(0, 1, 4, 39, 16'h4E21, 2));
    starts = '{'{}, '{4}, '{8}, '{}, '{}};
    add_job(526, 3, starts);
    add_uci_job(526, 1, 500, 1500, 500);
    uci_place();
    add_job(526, 2, starts);
    add_uci_job(526, 3, 30, 120, 900);
    uci_place();
    add_uci_job(526, 2, 1100, 2400, 1000);
    uci_place();
    add_job(526, 3, starts);
    wait_reports(PhaseTimeout);
    if (hits_seen - hits_before < 2) begin
      $display("ERROR %s: %0d PDCCH hits beside the UCI jobs", phase_name, hits_seen - hits_before);
      errors++;
    end
    uci_summary(reports_before, recovered_before, 3);
    check_idle();
    end_phase();
  endtask

  // An abort while both blocks of one job are in the two cores.
  task automatic phase_uci_abort();
    int reports_before;
    longint start;
    bit both;
    start_phase("UCI abort with both blocks in the cores");
    reports_before = uci_reports;
    core_delay_min = 400;
    core_delay_max = 500;
    rr_delay_max = 2;
    uci_ues();
    srch_bank_noise(0, 25, 6);
    add_uci_job(528, 1, 1013, 2200, 0);
    uci_place();
    add_uci_job(528, 2, 60, 300, 600);
    uci_place();
    start = cycle;
    both = 0;
    while (!both && cycle - start < 20000) begin
      @(posedge clk);
      both = u_dec.core_busy == 2'b11 && u_dec.core_cmd[0].kind == KindUci
          && u_dec.core_cmd[1].kind == KindUci && u_dec.core_cmd[0].uci.llr_start
          != u_dec.core_cmd[1].uci.llr_start && u_dec.core_cmd[0].uci.e == 1100
          && u_dec.core_cmd[1].uci.e == 1100;
    end
    if (!both) begin
      $display("ERROR %s: the two blocks were never in the cores at once", phase_name);
      errors++;
    end
    kill_slot(528, StAborted);
    // a job after the abort takes a store entry again
    add_uci_job(528, 1, 1013, 2200, 0);
    wait_reports(PhaseTimeout);
    if (expected_status(recs[0]) != StAborted || expected_status(recs[1]) != StAborted) begin
      $display("ERROR %s: the jobs in flight were not aborted", phase_name);
      errors++;
    end
    if (expected_status(recs[2]) != StOk) begin
      $display("ERROR %s: the job after the abort was caught", phase_name);
      errors++;
    end
    check_idle();
    end_phase();
  endtask

  // An overrun at a random time over UCI and PDCCH jobs of two windows.
  task automatic phase_uci_overrun();
    int starts[5][$];
    start_phase("UCI overrun");
    core_delay_min = 50;
    core_delay_max = 300;
    uci_ues();
    srch_bank_noise(0, 26, 8);
    srch_bank_noise(1, 27, 8);
    void'(place(0, 1, 4, 39, 16'h4E21, 2));
    starts = '{'{}, '{4}, '{}, '{}, '{}};
    for (int job = 0; job < 10; job++) begin
      int slot;
      slot = 530 + job % 2;
      if (job % 3 == 2) begin
        add_job(slot, 2, starts);
      end else begin
        add_uci_job(slot, job % 2 + 1, job < 5 ? 200 : 1200, 2400, 1000 + 10 * job);
        if (job < 2) uci_place();
      end
    end
    fork
      begin
        repeat (200 + $urandom_range(1500)) @(posedge clk);
        kill_slot(530, StOverrun);
      end
      wait_reports(PhaseTimeout);
    join
    check_idle();
    end_phase();
  endtask

  // A reset while a UCI block is in a core, then a job offered in the first
  // cycle after the reset.
  task automatic phase_uci_reset();
    longint start;
    start_phase("UCI reset in mid-decode");
    uci_ues();
    srch_bank_noise(0, 28, 6);
    add_uci_job(532, 1, 400, 1200, 0);
    uci_place();
    add_uci_job(532, 2, 1500, 3000, 400);
    uci_place();
    start = cycle;
    while (!(u_dec.core_busy != '0 && (u_dec.core_cmd[0].kind == KindUci
        || u_dec.core_cmd[1].kind == KindUci)) && cycle - start < 20000) @(posedge clk);
    if (u_dec.core_busy == '0) begin
      $display("ERROR %s: no UCI block reached a core", phase_name);
      errors++;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b0;
    driver_clear <= 1'b1;
    job_gap_max = 0;
    repeat (4) @(posedge clk);
    driver_clear <= 1'b0;
    recs = {};
    kills = {};
    packet = {};
    push_index = 0;
    accept_index = 0;
    report_index = 0;
    add_uci_job(532, 1, 400, 1200, 0);
    add_uci_job(532, 2, 1500, 3000, 400);
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (!(job_in.valid && job_in.ready)) begin
      $display("ERROR %s: job offered after reset not taken at once", phase_name);
      errors++;
    end
    wait_reports(PhaseTimeout);
    check_idle();
    end_phase();
  endtask

  // PBCH PHASES
  function automatic int random_mask(input int size, input int lmax_code);
    int mask;
    int width;
    width = lmax_code == 0 ? 4 : 8;
    mask = 0;
    while ($countones(mask) < size) mask |= 1 << $urandom_range(width - 1);
    return mask;
  endfunction

  task automatic bch_summary(input int passed_before, input int recovered_before,
                             input int min_recovered);
    $display("  %0d PBCH jobs passed, %0d recovered the block placed",
             bch_passed_jobs - passed_before, bch_recovered - recovered_before);
    if (bch_recovered - recovered_before < min_recovered) begin
      $display("ERROR %s: %0d PBCH jobs recovered their block, expected at least %0d",
               phase_name, bch_recovered - recovered_before, min_recovered);
      errors++;
    end
  endtask

  // Hypotheses of one job decoded, from the decode log.
  function automatic int bch_decoded(input job_rec_t rec);
    int count;
    count = 0;
    for (int nu = 0; nu < PbchNuNum; nu++) begin
      count += count_of($sformatf("bch/%0d/%0d/%0d/%0d", rec.job.desc.slot,
                                  4 * int'(rec.job.desc.llr_word), rec.job.desc.pbch.cell_id, nu));
    end
    return count;
  endfunction

  // Every mask size from one to eight on real blocks, L_max 4, 8 and 64, the
  // true nu inside and outside the mask, a range with no block, and the
  // range that ends at the bank's last LLR.
  task automatic phase_bch_masks();
    int passed_before;
    int recovered_before;
    int expected;
    start_phase("PBCH every mask size");
    passed_before = bch_passed_jobs;
    recovered_before = bch_recovered;
    srch_bank_noise(0, 40, 6);
    srch_bank_noise(1, 41, 6);
    expected = 0;
    for (int size = 1; size <= PbchNuNum; size++) begin
      int lmax_code;
      int mask;
      int nu;
      int slot;
      int w;
      int ssb;
      lmax_code = size <= 4 && size % 2 == 1 ? 0 : (size % 3 == 0 ? 2 : 1);
      mask = random_mask(size, lmax_code);
      slot = 540 + size % 2;
      w = 216 * (size / 2) + 4;
      do nu = $urandom_range(lmax_code == 0 ? 3 : 7); while (!mask[nu]);
      ssb = lmax_code == 2 ? 8 * $urandom_range(7) + nu : nu;
      add_bch_job(slot, 7 * size + 100, lmax_code, mask, w);
      bch_place(ssb);
      expected++;
    end
    // the true nu outside the mask, and a range with noise alone
    add_bch_job(540, 77, 1, 8'h0F, 1100);
    bch_place(6);
    add_bch_job(541, 78, 1, 8'hFF, 1300);
    // the last range of the bank, with L_max 64 and SSB index 63
    add_bch_job(541, 1007, 2, 8'hFF, 1832);
    bch_place(63);
    expected++;
    wait_reports(PhaseTimeout);
    bch_summary(passed_before, recovered_before, expected);
    if (bch_passed_jobs - passed_before > expected + 1) begin
      $display("ERROR %s: %0d PBCH jobs passed with %0d blocks placed in their masks", phase_name,
               bch_passed_jobs - passed_before, expected);
      errors++;
    end
    check_idle();
    end_phase();
  endtask

  // Planned results: winners by metric, by the nu tie rule, no pass, and
  // hypotheses flagged for missing LLRs, under three core timings so that
  // hypotheses finish out of nu order.
  task automatic phase_bch_winners();
    int passed_before;
    start_phase("PBCH winners");
    passed_before = bch_passed_jobs;
    core_delay_min = 5;
    core_delay_max = 300;
    for (int round = 0; round < 3; round++) begin
      int slot;
      slot = 550 + round;
      // the least metric wins
      add_bch_job(slot, 10 + round, 1, 8'hFF, 0);
      bch_plan(2, 1, 300);
      bch_plan(5, 1, 200);
      bch_plan(6, 1, 250);
      // equal metrics, the lowest nu wins
      add_bch_job(slot, 20 + round, 1, 8'hFF, 216);
      bch_plan(7, 1, 200);
      bch_plan(3, 1, 200);
      bch_plan(1, 1, 200);
      bch_plan(4, 1, 201);
      add_bch_job(slot, 30 + round, 2, 8'h81, 432);
      bch_plan(0, 1, 90);
      bch_plan(7, 1, 90);
      // no hypothesis passes
      add_bch_job(slot, 40 + round, 0, 8'h0F, 648);
      bch_plan(0, 0, 10);
      // flagged hypotheses never pass, whatever their metric
      add_bch_job(slot, 50 + round, 1, 8'hFF, 864);
      for (int nu = 0; nu < PbchNuNum; nu++) bch_plan(nu, 1, 400 - 30 * nu);
      bch_missing(7);
      bch_missing(6);
      bch_missing(2);
      add_bch_job(slot, 60 + round, 1, 8'h3C, 1080);
      for (int nu = 2; nu < 6; nu++) begin
        bch_plan(nu, 1, 100);
        bch_missing(nu);
      end
      // one hypothesis
      add_bch_job(slot, 70 + round, 2, 8'h10, 1296);
      bch_plan(4, 1, 1);
      core_delay_max = round == 0 ? 40 : 600;
    end
    wait_reports(PhaseTimeout);
    if (bch_passed_jobs - passed_before != 15 || bch_missing_jobs == 0) begin
      $display("ERROR %s: %0d PBCH jobs passed, expected 15", phase_name,
               bch_passed_jobs - passed_before);
      errors++;
    end
    check_idle();
    end_phase();
  endtask

  // Each INVALID rule once, the valid jobs at the edges of the rules, and a
  // job that arrives LATE.
  task automatic phase_bch_invalid();
    start_phase("PBCH invalid");
    add_bch_job(560, 1007, 1, 8'h01, 0);
    bch_plan(0, 1, 5);
    add_bch_job(560, 1008, 1, 8'h01, 0);
    add_bch_job(560, 5, 3, 8'h01, 0);
    add_bch_job(560, 5, 1, 8'h00, 0);
    add_bch_job(560, 6, 0, 8'h10, 0);
    add_bch_job(560, 7, 0, 8'h0F, 216);
    bch_plan(3, 1, 5);
    add_bch_job(560, 8, 1, 8'h80, 1832);
    bch_plan(7, 1, 5);
    add_bch_job(560, 9, 1, 8'h80, 1833);
    add_bch_job(560, 9, 2, 8'hFF, 2047);
    add_bch_job(560, 11, 1, 8'hFF, 400, StLate);
    add_bch_job(560, 12, 2, 8'hF0, 600);
    bch_plan(5, 1, 5);
    wait_reports(PhaseTimeout);
    for (int job = 0; job < recs.size(); job++) begin
      if (bch_decoded(recs[job]) != 0 && (srch_bch_check(recs[job].bch_handle) != 0
          || recs[job].job.meta.status != StOk)) begin
        $display("ERROR %s: job %0d that does not run was decoded", phase_name, job);
        errors++;
      end
    end
    check_idle();
    end_phase();
  endtask

  // The table fills part way through a mask: a PDCCH job of 80 candidates
  // and PBCH jobs take it while construction is held. Metrics fall with nu,
  // so each prefix of the mask gives its own report, which must be the one
  // of the hypotheses decoded.
  task automatic phase_bch_table_full();
    int starts[5][$];
    int partial;
    start_phase("PBCH table full");
    cons_hold <= 1'b1;
    ues[6] = make_ue(16'h0101, 1, 4'b0001, {16'h0, 16'h0, 16'h0, 16'h7777}, 20, 30);
    srch_bank_noise(1, 42, 16);
    starts = '{
        '{0, 1, 2, 3, 4, 5, 6, 7},
        '{8, 10, 12, 14, 16, 18, 20, 22},
        '{24, 28, 32, 36, 40, 44, 48, 52},
        '{0, 8, 16, 24, 32, 40, 48, 56},
        '{0, 8, 16, 24, 32, 40, 48, 56}
    };
    add_job(571, 6, starts);
    for (int job = 0; job < 8; job++) begin
      add_bch_job(571, 200 + job, 1, job == 5 ? 8'h0F : job == 7 ? 8'h40 : 8'hFF, 216 * job);
      for (int nu = 0; nu < PbchNuNum; nu++) bch_plan(nu, 1, 500 - 20 * nu - job);
    end
    wait_accepted(recs.size() - 1);
    repeat (300) @(posedge clk);
    cons_hold <= 1'b0;
    wait_reports(PhaseTimeout);
    partial = 0;
    for (int job = 1; job < recs.size(); job++) begin
      int decoded;
      int size;
      decoded = bch_decoded(recs[job]);
      size = $countones(recs[job].job.desc.pbch.mask);
      if (decoded > 0 && decoded < size) partial++;
      if (decoded != recs[job].bch_tried) begin
        $display("ERROR %s: job %0d decoded %0d hypotheses and reports on %0d", phase_name, job,
                 decoded, recs[job].bch_tried);
        errors++;
      end
    end
    if (partial == 0 || bch_table_full < 2) begin
      $display("ERROR %s: %0d jobs full part way, %0d with TABLE_FULL", phase_name, partial,
               bch_table_full);
      errors++;
    end
    check_idle();
    // a later job runs whole once the table has drained
    add_bch_job(571, 300, 1, 8'hFF, 0);
    for (int nu = 0; nu < PbchNuNum; nu++) bch_plan(nu, 1, 100 + nu);
    wait_reports(PhaseTimeout);
    if (bch_decoded(recs[$]) != PbchNuNum) begin
      $display("ERROR %s: the job after the drain decoded %0d hypotheses", phase_name,
               bch_decoded(recs[$]));
      errors++;
    end
    check_idle();
    end_phase();
  endtask

  // An abort while both cores hold hypotheses of one job, a job of another
  // window around it, and a later job of the aborted slot.
  task automatic phase_bch_abort();
    longint start;
    bit both;
    start_phase("PBCH abort with hypotheses in both cores");
    core_delay_min = 400;
    core_delay_max = 500;
    rr_delay_max = 2;
    add_bch_job(581, 33, 1, 8'hFF, 0);
    for (int nu = 0; nu < PbchNuNum; nu++) bch_plan(nu, nu % 2, 100 + nu);
    add_bch_job(580, 34, 1, 8'hFF, 216);
    for (int nu = 0; nu < PbchNuNum; nu++) bch_plan(nu, 1, 300 - nu);
    add_bch_job(581, 35, 1, 8'hF0, 432);
    for (int nu = 4; nu < PbchNuNum; nu++) bch_plan(nu, 1, 50);
    start = cycle;
    both = 0;
    while (!both && cycle - start < 20000) begin
      @(posedge clk);
      both = u_dec.core_busy == 2'b11 && u_dec.core_cmd[0].kind == KindPbch
          && u_dec.core_cmd[1].kind == KindPbch && u_dec.core_cmd[0].slot == 580
          && u_dec.core_cmd[1].slot == 580;
    end
    if (!both) begin
      $display("ERROR %s: the hypotheses were never in both cores at once", phase_name);
      errors++;
    end
    kill_slot(580, StAborted);
    add_bch_job(580, 36, 1, 8'h03, 648);
    bch_plan(1, 1, 7);
    wait_reports(PhaseTimeout);
    if (expected_status(recs[0]) != StOk || expected_status(recs[1]) != StAborted
        || expected_status(recs[2]) != StOk || expected_status(recs[3]) != StOk) begin
      $display("ERROR %s: the abort did not end exactly the job in flight", phase_name);
      errors++;
    end
    check_idle();
    end_phase();
  endtask

  // An overrun at a random time over PBCH, UCI and PDCCH jobs of two windows.
  task automatic phase_bch_overrun();
    int starts[5][$];
    start_phase("PBCH overrun");
    core_delay_min = 50;
    core_delay_max = 300;
    uci_ues();
    srch_bank_noise(0, 43, 8);
    srch_bank_noise(1, 44, 8);
    void'(place(0, 1, 4, 39, 16'h4E21, 2));
    starts = '{'{}, '{4}, '{}, '{}, '{}};
    for (int job = 0; job < 12; job++) begin
      int slot;
      slot = 590 + job % 2;
      if (job % 4 == 3) begin
        add_job(slot, 2, starts);
      end else if (job % 4 == 1) begin
        add_uci_job(slot, 2, 200, 2400, 1000 + 10 * job);
      end else begin
        add_bch_job(slot, 90 + job, 1, 8'hFF, 216 * (job / 4));
        for (int nu = 0; nu < PbchNuNum; nu++) bch_plan(nu, int'(nu == job % 8), 60 + nu);
      end
    end
    fork
      begin
        repeat (200 + $urandom_range(2500)) @(posedge clk);
        kill_slot(590, StOverrun);
      end
      wait_reports(PhaseTimeout);
    join
    check_idle();
    end_phase();
  endtask

  // PBCH, UCI and PDCCH jobs in one window on real blocks, and two PBCH jobs
  // on one range with different cells, of which only the placed one passes.
  task automatic phase_bch_mixed();
    int starts[5][$];
    int passed_before;
    int recovered_before;
    int hits_before;
    start_phase("PBCH, UCI and PDCCH in one window");
    passed_before = bch_passed_jobs;
    recovered_before = bch_recovered;
    hits_before = hits_seen;
    uci_ues();
    ues[3] = make_ue(16'h0000, 500, 4'b0011, {16'h0, 16'h0, 16'h1111, 16'hFFFF}, 40, 60);
    srch_bank_noise(0, 45, 8);
    void'(place(0, 2, 8, 40, 16'hFFFF, 3));
    void'(place(0, 1, 4, 39, 16'h4E21, 2));
    starts = '{'{}, '{4}, '{8}, '{}, '{}};
    add_job(600, 3, starts);
    add_bch_job(600, 301, 1, 8'hFF, 1024);
    bch_place(5);
    add_uci_job(600, 1, 60, 300, 500);
    uci_place();
    add_bch_job(600, 302, 1, 8'hFF, 1024);
    add_job(600, 2, starts);
    add_bch_job(600, 303, 0, 8'h0F, 1300);
    bch_place(2, 40);
    add_job(600, 3, starts);
    wait_reports(PhaseTimeout);
    if (hits_seen - hits_before < 2) begin
      $display("ERROR %s: %0d PDCCH hits beside the PBCH jobs", phase_name, hits_seen - hits_before);
      errors++;
    end
    bch_summary(passed_before, recovered_before, 2);
    check_idle();
    end_phase();
  endtask

  task automatic phase_random(input int seed, input bit heavy);
    int placements;
    int slots[2];
    int jobs;
    int kill_count;
    int starts[5][$];
    int al_code;
    int cce;
    int taken[2][CceNum];
    int placed_al[2][$];
    int placed_cce[2][$];
    int placed_ue[2][$];
    int rnti_index;
    int hits_before;
    start_phase($sformatf("random seed %0d%s", seed, heavy ? " heavy" : ""));
    table_relaxed = heavy;
    void'($urandom(seed));
    slots[0] = 400 + 2 * (seed % 50);
    slots[1] = slots[0] + 1;
    core_delay_min = 10;
    core_delay_max = 200;
    cons_delay_max = 20;
    dec_ready_percent = 60;
    rpt_ready_percent = 50;
    job_gap_max = 6;

    for (int ue = 0; ue < 8; ue++) begin
      int sizes[4];
      logic [RntiNum-1:0][RntiW-1:0] rnti;
      logic [RntiW-1:0] pool[4];
      sizes = '{24, 40, 57, 70};
      pool  = '{16'hFFFF, 16'h4E21, 16'h1234, 16'hC0DE};
      for (int i = 0; i < RntiNum; i++) rnti[i] = pool[$urandom_range(3)];
      ues[ue] = make_ue(
          ue < 3 ? 16'h0000 : RntiW'(16'h0100 + ue % 5),
          ue < 3 ? 99 : 200 + ue % 5,
          RntiNum'($urandom_range(
              15
          )),
          rnti,
          sizes[$urandom_range(
              3
          )],
          $urandom_range(
              4
          ) == 0 ? 0 : sizes[$urandom_range(
              3)]
      );
    end

    for (int b = 0; b < 2; b++) begin
      srch_bank_noise(b, seed * 2 + b, 31);
      for (int i = 0; i < CceNum; i++) taken[b][i] = 0;
      placements = 0;
      for (int attempt = 0; attempt < 40 && placements < 10; attempt++) begin
        int ue;
        int size_index;
        bit clear;
        ue = $urandom_range(7);
        al_code = $urandom_range(3);
        cce = $urandom_range(CceNum - (1 << al_code));
        size_index = $urandom_range(1);
        clear = 1;
        for (int i = cce; i < cce + (1 << al_code); i++) clear = clear && taken[b][i] == 0;
        if (!clear || ues[ue].size[size_index] == 0
            || int'(ues[ue].size[size_index]) + CrcW > LlrPerCce * (1 << al_code))
          continue;
        for (int i = cce; i < cce + (1 << al_code); i++) taken[b][i] = 1;
        // mostly an RNTI the UE has enabled, sometimes one it has not
        rnti_index = $urandom_range(3);
        for (int i = 0; i < RntiNum && $urandom_range(7) != 0; i++) begin
          if (!ues[ue].rnti_valid[rnti_index]) rnti_index = (rnti_index + 1) % RntiNum;
        end
        void'(place(
            b,
            al_code,
            cce,
            int'(ues[ue].size[size_index]),
            int'(ues[ue].rnti[rnti_index]),
            ue,
            $urandom_range(
                1) ? 40 : 0
        ));
        placed_al[b].push_back(al_code);
        placed_cce[b].push_back(cce);
        placed_ue[b].push_back(ue);
        placements++;
      end
    end

    // a light run stays under 128 lookups, so the table can never fill
    jobs = heavy ? 24 + $urandom_range(16) : 8 + $urandom_range(4);
    for (int job = 0; job < jobs; job++) begin
      int b;
      int ue;
      status_e status;
      b  = $urandom_range(1);
      ue = $urandom_range(7);
      for (int code = 0; code < AlNum; code++) begin
        starts[code] = {};
        for (int i = $urandom_range(heavy ? 3 : 1); i > 0; i--) begin
          int pick;
          pick = -1;
          // prefer a placement of this UE, or of the common search space
          foreach (placed_al[b][p]) begin
            if (placed_al[b][p] == code && (placed_ue[b][p] == ue || (placed_ue[b][p] < 3 && ue < 3))
                && $urandom_range(
                    2
                ) != 0) begin
              pick = p;
            end
          end
          if (pick >= 0) begin
            starts[code].push_back(placed_cce[b][pick]);
          end else begin
            starts[code].push_back($urandom_range(CceNum));
          end
        end
      end
      status = StOk;
      if ($urandom_range(15) == 0) status = status_e'(3 + $urandom_range(1));
      add_job(slots[b], ue, starts, status, heavy && $urandom_range(20) == 0 ? 9 + $urandom_range(6
              ) : -1);
    end
    hits_before = hits_seen;

    kill_count  = $urandom_range(3);
    fork
      begin
        for (int i = 0; i < kill_count; i++) begin
          repeat ($urandom_range(3000)) @(posedge clk);
          kill_slot(slots[$urandom_range(1)], $urandom_range(1) ? StAborted : StOverrun);
        end
      end
      wait_reports(PhaseTimeout * 4);
    join
    $display("  %0d hits, %0d results with every path failed", hits_seen - hits_before,
             stub_all_failed);
    check_idle();
    end_phase();
  endtask

  // SEQUENCE
  int seed;
  string only;

  initial begin
    rst_n = 1'b0;
    driver_clear = 1'b1;
    kill_drive = '0;
    cycle = 0;
    errors = 0;
    checks = 0;
    seq_next = 0;
    phases_passed = 0;
    phases_failed = 0;
    rpt_ready_percent = 100;
    rpt_hold <= 1'b0;
    job_gap_max = 1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", only)) only = "all";
    // a name that is not one of the cases below runs them all
    if (!(only inside {"enum", "shared", "rnti", "table_full", "hits_full", "kill_enum",
                       "kill_intake", "kill_cores", "kill_edges", "ranking", "early_end",
                       "reset", "random", "uci_single", "uci_two", "uci_invalid",
                       "uci_store_full", "uci_mixed", "uci_abort", "uci_overrun",
                       "uci_reset", "uci_missing", "bch_masks", "bch_winners", "bch_invalid",
                       "bch_table_full", "bch_abort", "bch_overrun", "bch_mixed"})) begin
      only = "all";
    end

    if (only == "all" || only == "enum") phase_enum();
    if (only == "all" || only == "shared") phase_shared();
    if (only == "all" || only == "rnti") phase_rnti();
    if (only == "all" || only == "table_full") phase_table_full();
    if (only == "all" || only == "hits_full") phase_hits_full();
    if (only == "all" || only == "kill_enum") phase_kill_enum();
    if (only == "all" || only == "kill_intake") phase_kill_intake();
    if (only == "all" || only == "kill_cores") phase_kill_cores();
    if (only == "all" || only == "kill_edges") phase_kill_edges();
    if (only == "all" || only == "ranking") phase_ranking();
    if (only == "all" || only == "early_end") phase_early_end();
    if (only == "all" || only == "reset") phase_reset();
    if (only == "all" || only == "uci_single") phase_uci_single();
    if (only == "all" || only == "uci_two") phase_uci_two();
    if (only == "all" || only == "uci_missing") phase_uci_missing();
    if (only == "all" || only == "uci_invalid") phase_uci_invalid();
    if (only == "all" || only == "uci_store_full") phase_uci_store_full();
    if (only == "all" || only == "uci_mixed") phase_uci_mixed();
    if (only == "all" || only == "uci_abort") phase_uci_abort();
    if (only == "all" || only == "uci_overrun") phase_uci_overrun();
    if (only == "all" || only == "uci_reset") phase_uci_reset();
    if (only == "all" || only == "bch_masks") phase_bch_masks();
    if (only == "all" || only == "bch_winners") phase_bch_winners();
    if (only == "all" || only == "bch_invalid") phase_bch_invalid();
    if (only == "all" || only == "bch_table_full") phase_bch_table_full();
    if (only == "all" || only == "bch_abort") phase_bch_abort();
    if (only == "all" || only == "bch_overrun") phase_bch_overrun();
    if (only == "all" || only == "bch_mixed") phase_bch_mixed();
    if (only == "all" || only == "random") begin
      phase_random(seed, 1);
      phase_random(seed + 1, 1);
      phase_random(seed + 2, 0);
      phase_random(seed + 3, 0);
    end

    $display(
        "reports checked %0d, hits %0d, skipped flags %0d, killed jobs %0d, table full %0d, construction flushes %0d, all paths failed %0d",
        checks, hits_seen, skipped_seen, killed_seen, table_full_seen, flushes_total,
        all_failed_total);
    $display("UCI reports %0d, payloads recovered %0d, blocks failed %0d", uci_reports,
             uci_recovered, uci_failed_blocks);
    $display("PBCH reports %0d, passed %0d, blocks recovered %0d, table full %0d", bch_reports,
             bch_passed_jobs, bch_recovered, bch_table_full);
    $display("%0d passed, %0d failed", phases_passed, phases_failed);
    if (phases_failed != 0 || phases_passed == 0) begin
      $error("search controller testbench failed");
    end
    $finish;
  end

endmodule

// The netlist has no inner signals to bind to
`ifndef HPS_GATE_LEVEL
bind hps_srch hps_srch_formal_chk #(
    .Jobs    (Jobs),
    .Entries (Entries),
    .Records (Records),
    .OrdinalW(OrdinalW)
) u_formal_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .kill             (kill),
    .job_valid        (job_in.valid),
    .job_ready        (job_in.ready),
    .job              (job_in.job),
    .dec_valid        (dec_cmd.valid),
    .dec_ready        (dec_cmd.ready),
    .dec_cmd          (dec_cmd.cmd),
    .rpt_valid        (rpt.valid),
    .rpt_ready        (rpt.ready),
    .rpt_data         (rpt.data),
    .rpt_last         (rpt.last),
    .ent_state        (ent_state),
    .ent_generation   (ent_generation),
    .ent_key          (u_table.key),
    .ent_head         (u_table.head),
    .ent_tail         (u_table.tail),
    .walk_begin       (walk_begin),
    .walk_end         (walk_end),
    .walk_entry       (walk_entry),
    .tail_index       (u_jobs.tail),
    .look_valid       (look_valid),
    .look_end         (look_end),
    .look_job         (look_job),
    .s1_valid         (u_table.s1_valid),
    .s1_end           (u_table.s1_end),
    .s1_job           (u_table.s1_job),
    .s2_valid         (u_table.s2_valid),
    .s2_end           (u_table.s2_end),
    .s2_job           (u_table.s2_job),
    .walk_state       (u_walk.state),
    .walk_node        (u_walk.node),
    .rec_used         (u_hits.used),
    .rec_owner        (u_hits.owner),
    .job_occupied     (u_jobs.occupied),
    .job_enum_done    (u_jobs.enum_done),
    .job_status       (u_jobs.status),
    .job_slot         (u_jobs.slot),
    .job_created      (u_jobs.created),
    .job_walked       (u_jobs.walked),
    .head_index       (u_jobs.head),
    .walk_held        (walk_held),
    .rpt_state        (u_rpt.state),
    .store_take       (store_take),
    .store_index      (store_free),
    .store_job        (store_job),
    .store_release    (store_release),
    .store_release_index(store_release_index),
    .store_used_now   (u_store.used),
    .release_valid    (release_valid),
    .enum_run         (u_enum.state != 3'd0),
    .enum_first       (u_enum.first_pending),
    .enum_job         (u_enum.job),
    .enum_slot        (u_enum.job_slot),
    .cand_valid       (u_enum.cand_valid),
    .cand_end         (u_enum.cand_end),
    .cand_first       (u_enum.cand_first),
    .cand_job         (u_enum.cand_job),
    .cand_key         (u_enum.cand_key),
    .look_key         (look_key),
    .look_ord         (look_ord),
    .ord_next         (u_enum.ord_next),
    .s1_key           (u_table.s1_key),
    .s1_ord           (u_table.s1_ord),
    .s1_equal         (u_table.s1_equal),
    .changed          (u_table.changed),
    .s2_key           (u_table.s2_key),
    .s2_ord           (u_table.s2_ord),
    .s2_match         (u_table.s2_match),
    .s2_entry         (u_table.s2_entry),
    .last_alloc_valid (u_table.last_alloc_valid),
    .last_alloc_entry (u_table.last_alloc_entry),
    .last_alloc_key   (u_table.last_alloc_key),
    .commit_alloc     (u_table.commit_alloc),
    .commit_append    (u_table.commit_append),
    .alloc_entry      (u_table.alloc_entry),
    .commit_entry     (u_table.commit_entry),
    .commit_node      (u_table.commit_node),
    .ent_state_next   (u_table.state_next),
    .link_write       (u_table.link_write),
    .link_write_node  (u_table.link_write_node),
    .link_write_next  (u_table.link_write_next),
    .link_mem         (u_table.u_links.mem),
    .link_rdata       (u_table.u_links.rdata),
    .walk_job         (u_walk.job),
    .walk_tail        (u_walk.tail),
    .link_pending     (u_walk.link_pending),
    .link_capture     (u_walk.link_capture),
    .link_have        (u_walk.link_have),
    .next_node        (u_walk.next_node),
    .bch_valid        (bch_valid),
    .bch_job          (bch_job),
    .bch_nu           (bch_hypothesis.nu),
    .job_kind         (u_jobs.kind),
    .job_pbch         (u_jobs.pbch)
);
`endif
