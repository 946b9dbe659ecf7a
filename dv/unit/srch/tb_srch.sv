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
  hps_rpt_if rpt ();
  hps_stop_if stop_rd ();

  // DUT
  hps_srch u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot_bus(slot_bus.sink),
      .job_in  (job_in.sink),
      .cons    (cons.client),
      .dec_cmd (dec_cmd.source),
      .stop_rd (stop_rd.reader),
      .result0 (result0.sink),
      .result1 (result1.sink),
      .rpt     (rpt.source)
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
      if (decode_count.exists(text)) begin
        decode_count[text] = decode_count[text] + 1;
      end else begin
        decode_count[text] = 1;
      end
      decode_order.push_back(text);
      check_stop(dec_cmd.cmd);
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
    header = rpt_header_t'(packet[0]);
    status = expected_status(rec);
    checks++;

    if (header.is_search != 1'b1 || header.seq != rec.job.meta.seq
        || header.slot != rec.job.desc.slot || header.ue != rec.job.desc.ue
        || header.epoch != rec.job.meta.epoch || header.status != status
        || header.reserved != '0 || header.reserved_ue != 1'b0) begin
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
                       "reset", "random"})) begin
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
    .enum_run         (u_enum.state == 1'b1),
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
    .next_node        (u_walk.next_node)
);
`endif
