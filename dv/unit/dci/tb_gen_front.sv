// Generate front testbench: hps_dci, hps_cons, hps_enc and hps_rm against the reference model.
module tb;
  import hps_pkg::*;

  import "DPI-C" function int tb_gen_encode(
    input int a,
    input int al,
    input int rnti,
    input int n_rnti,
    input int n_id,
    input int word0,
    input int word1,
    input int word2,
    input int word3,
    input int word4
  );
  import "DPI-C" function int tb_gen_n_log2();
  import "DPI-C" function int tb_gen_mode();
  import "DPI-C" function int tb_gen_info(input int position);
  import "DPI-C" function int tb_gen_c_il(input int index);
  import "DPI-C" function int tb_gen_d(input int index);
  import "DPI-C" function int tb_gen_f(input int index);

  localparam int unsigned SweepStride = 1;
  localparam int unsigned RandomJobs = 400;
  localparam int unsigned TimeoutCycles = 2000000;
  localparam int unsigned OverheadLimit = 100;

  // JOB RECORDS
  typedef struct {
    gen_job_t job;  // as first offered, status included
    logic valid_desc;  // descriptor passes the checks
    int e;
    int k;
    int n_log2;
    int mode;
    logic [EMax-1:0] f;
    logic [KMax-1:0] c_il;
    logic [NMax-1:0] d;
    logic [NMax-1:0] info;
    status_e offered;  // status when dispatched
    int kill_cycle;
    status_e kill_status;
    logic held_at_kill;
    logic held_last_at_kill;
    int pairs;
    int pairs_after_kill;
    int dispatch_cycle;
  } job_rec_t;

  job_rec_t recs[int];
  int pending[$];
  int inflight[$];
  int at_cbits[$];  // dispatched, not yet past hps_dci
  int at_codeword[$];  // past hps_dci, not yet past hps_enc

  logic clk;
  logic rst_n;
  int cycle;
  int errors;
  int completed;
  int cut_by_reset;
  int killed_jobs;
  int cut_packets;
  int token_jobs;
  int invalid_jobs;
  logic random_ready;
  logic random_gaps;
  logic random_kills;
  int kill_due[$];  // scheduled kills: cycle
  logic [SlotW-1:0] kill_due_slot[$];
  int kill_offset;  // kill of the next offered job, cycles after its offer
  int last_beat_cycle;
  logic hold_last;

  // DUT
  hps_slot_if slot_bus ();
  hps_gen_job_if gen_job ();
  hps_gen_cons_if cons_gen ();
  hps_pay_if pay ();

  // PDCCH jobs never read the payload memory, which the checker holds
  assign pay.rd_data = '0;
  hps_cons_if cons_srch ();
  hps_cbits_if cbits ();
  hps_cw_if codeword ();
  hps_sym_if sym ();

  hps_dci u_dci (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot_bus(slot_bus.sink),
      .job_in  (gen_job.sink),
      .pay     (pay.reader),
      .cons    (cons_gen.client),
      .cbits   (cbits.source)
  );

  hps_cons u_cons (
      .clk      (clk),
      .rst_n    (rst_n),
      .gen_port (cons_gen.server),
      .srch_port(cons_srch.server)
  );

  hps_enc u_enc (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot_bus(slot_bus.sink),
      .cbits   (cbits.sink),
      .codeword(codeword.source)
  );

  hps_rm u_rm (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot_bus(slot_bus.sink),
      .codeword(codeword.sink),
      .sym     (sym.source)
  );

  // Search-side construction traffic on the second client port
  int   srch_checked;
  int   srch_errors;
  int   srch_flushes;
  int   srch_resets;
  logic srch_done;

  cons_client #(
      .Client (3),
      .Clients(8)
  ) u_srch_client (
      .clk    (clk),
      .rst_n  (rst_n),
      .port   (cons_srch.client),
      .checked(srch_checked),
      .errors (srch_errors),
      .flushes(srch_flushes),
      .resets (srch_resets),
      .done   (srch_done)
  );

  // CLOCK
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // JOB CREATION
  function automatic int create_job(input int id, input int a, input int al, input int cce,
                                    input logic [SlotW-1:0] slot, input status_e status);
    job_rec_t rec;
    gen_job_t job;
    int status_code;
    job.desc.payload = AMax'({$urandom, $urandom, $urandom, $urandom, $urandom});
    job.desc.slot = slot;
    job.desc.kind = KindPdcch;
    job.desc.a = UciAW'(a);
    job.desc.e = '0;
    job.desc.llr_word = '0;
    job.desc.pay_entry = '0;
    job.desc.rnti = RntiW'($urandom);
    job.desc.ue = UeW'($urandom);
    job.desc.al = al_code_t'(al);
    job.desc.cce = CceW'(cce);
    job.desc.snr = SnrW'($urandom);
    job.desc.noise_off = 1'($urandom);
    job.desc.loopback = 1'($urandom);
    job.desc.sym_out = 1'($urandom);
    job.meta.seq = SeqW'(id);
    job.meta.epoch = EpochW'($urandom);
    job.meta.status = status;
    job.meta.cfg = $bits(ue_cfg_t)'({$urandom, $urandom, $urandom, $urandom, $urandom});
    job.meta.cfg.n_id = NidW'($urandom);
    job.meta.cfg.n_rnti = RntiW'($urandom);

    rec.job = job;
    rec.offered = status;
    rec.kill_cycle = -1;
    rec.kill_status = StOk;
    rec.held_at_kill = 1'b0;
    rec.held_last_at_kill = 1'b0;
    rec.pairs = 0;
    rec.pairs_after_kill = 0;
    rec.dispatch_cycle = -1;
    rec.k = a + 24;
    rec.e = al <= 4 ? 108 << al : 0;
    rec.valid_desc = a >= 12 && a <= 140 && al <= 4 && rec.k <= rec.e && cce + (1 << al) <= 75;
    rec.f = '0;
    rec.c_il = '0;
    rec.d = '0;
    rec.info = '0;
    rec.n_log2 = 0;
    rec.mode = 0;
    if (rec.valid_desc) begin
      status_code = tb_gen_encode(
          a,
          1 << al,
          int'(job.desc.rnti),
          int'(job.meta.cfg.n_rnti),
          int'(job.meta.cfg.n_id),
          int'(job.desc.payload[31:0]),
          int'(job.desc.payload[63:32]),
          int'(job.desc.payload[95:64]),
          int'(job.desc.payload[127:96]),
          int'({
            20'd0, job.desc.payload[139:128]
          })
      );
      if (status_code != 0) begin
        $display("gen: model refused A=%0d AL=%0d", a, 1 << al);
        errors++;
      end
      rec.n_log2 = tb_gen_n_log2();
      rec.mode   = tb_gen_mode();
      for (int index = 0; index < rec.e; index++) begin
        rec.f[index] = 1'(tb_gen_f(index));
      end
      for (int index = 0; index < rec.k; index++) begin
        rec.c_il[index] = 1'(tb_gen_c_il(index));
      end
      for (int index = 0; index < (1 << rec.n_log2); index++) begin
        rec.d[index] = 1'(tb_gen_d(index));
        rec.info[index] = 1'(tb_gen_info(index));
      end
    end
    recs[id] = rec;
    return id;
  endfunction

  function automatic gen_job_t without_status(input gen_job_t job);
    gen_job_t plain = job;
    plain.meta.status = StOk;
    return plain;
  endfunction

  // SCOREBOARD
  // One call a cycle, at the clock edge that ends it: beats, then dispatch, then kill.
  int next_id;
  logic [SlotW-1:0] slot_next;

  task automatic check_beat();
    int id;
    job_rec_t rec;
    int pair;
    if (inflight.size() == 0) begin
      $display("gen: beat with no job in flight at cycle %0d", cycle);
      errors++;
      return;
    end
    id  = inflight[0];
    rec = recs[id];
    if (without_status(sym.beat.job) != without_status(rec.job)) begin
      $display("gen: job %0d beat carries another job at cycle %0d", id, cycle);
      errors++;
    end
    if (sym.beat.has_symbol) begin
      pair = rec.pairs;
      if (sym.beat.job.meta.status != StOk || rec.offered != StOk || !rec.valid_desc) begin
        $display("gen: job %0d pair on a job that must not send pairs", id);
        errors++;
      end else if (2 * pair + 1 >= rec.e) begin
        $display("gen: job %0d pair %0d beyond E", id, pair);
        errors++;
      end else if (sym.beat.bits != {rec.f[2*pair], rec.f[2*pair+1]}) begin
        $display("gen: job %0d A=%0d AL code %0d pair %0d is %b, expected %b", id, rec.job.desc.a,
                 rec.job.desc.al, pair, sym.beat.bits, {rec.f[2*pair], rec.f[2*pair+1]});
        errors++;
      end
      rec.pairs++;
      if (rec.kill_cycle >= 0) begin
        rec.pairs_after_kill++;
        if (!rec.held_at_kill || rec.pairs_after_kill > 1) begin
          $display("gen: job %0d pair sent after its kill at cycle %0d", id, rec.kill_cycle);
          errors++;
        end
      end
      if (sym.beat.last != (2 * rec.pairs == rec.e)) begin
        $display("gen: job %0d last flag wrong at pair %0d", id, pair);
        errors++;
      end
    end else begin
      if (!sym.beat.last) begin
        $display("gen: job %0d closing beat without last", id);
        errors++;
      end
      if (rec.offered != StOk) begin
        token_jobs++;
        if (sym.beat.job.meta.status != rec.offered) begin
          $display("gen: token %0d status %0d, expected %0d", id, sym.beat.job.meta.status,
                   rec.offered);
          errors++;
        end
      end else if (!rec.valid_desc) begin
        invalid_jobs++;
        if (!(sym.beat.job.meta.status == StInvalid ||
              (rec.kill_cycle >= 0 && sym.beat.job.meta.status == rec.kill_status))) begin
          $display("gen: invalid job %0d status %0d", id, sym.beat.job.meta.status);
          errors++;
        end
      end else begin
        cut_packets++;
        if (rec.kill_cycle < 0 || sym.beat.job.meta.status != rec.kill_status) begin
          $display("gen: job %0d closed without a kill, status %0d", id, sym.beat.job.meta.status);
          errors++;
        end
        if (rec.held_last_at_kill) begin
          $display("gen: job %0d closed after its final pair", id);
          errors++;
        end
      end
    end
    recs[id] = rec;
    if (sym.beat.last) begin
      void'(inflight.pop_front());
      completed++;
      last_beat_cycle = cycle;
    end
  endtask

  task automatic apply_kill(input kill_t kill);
    int   id;
    logic presented_hit;
    if (!(kill.valid && kill.gen_en)) begin
      return;
    end
    foreach (inflight[index]) begin
      id = inflight[index];
      if (recs[id].job.desc.slot == kill.gen_slot && recs[id].offered == StOk &&
          recs[id].kill_cycle < 0) begin
        recs[id].kill_cycle = cycle;
        recs[id].kill_status = kill.status;
        recs[id].held_at_kill = sym.valid && !sym.ready && index == 0;
        recs[id].held_last_at_kill = recs[id].held_at_kill && sym.beat.last && sym.beat.has_symbol;
        killed_jobs++;
      end
    end
    // The dispatch register and the queue are marked as hps_slot would
    presented_hit = gen_job.valid && !gen_job.ready && gen_job.job.desc.slot == kill.gen_slot &&
        gen_job.job.meta.status == StOk;
    if (presented_hit) begin
      gen_job.job.meta.status <= kill.status;
    end
    foreach (pending[index]) begin
      id = pending[index];
      if (recs[id].job.desc.slot == kill.gen_slot && recs[id].job.meta.status == StOk) begin
        recs[id].job.meta.status = kill.status;
      end
    end
  endtask

  // Intermediate results of jobs still OK at each hand-off
  task automatic check_cbits();
    int id;
    if (at_cbits.size() == 0 || recs[at_cbits[0]].job.meta.seq != cbits.job.meta.seq) begin
      $display("gen: unexpected job on cbits at cycle %0d", cycle);
      errors++;
      return;
    end
    id = at_cbits.pop_front();
    at_codeword.push_back(id);
    if (cbits.job.meta.status != StOk || !recs[id].valid_desc) begin
      return;
    end
    if (cbits.cbits != recs[id].c_il) begin
      $display("gen: job %0d c' mismatch", id);
      errors++;
    end
    if (int'(cbits.cons.n_log2) != recs[id].n_log2 || int'(cbits.cons.mode) != recs[id].mode ||
        cbits.cons.info != recs[id].info) begin
      $display("gen: job %0d construction mismatch", id);
      errors++;
    end
  endtask

  task automatic check_codeword();
    int id;
    if (at_codeword.size() == 0 || recs[at_codeword[0]].job.meta.seq != codeword.job.meta.seq) begin
      $display("gen: unexpected job on codeword at cycle %0d", cycle);
      errors++;
      return;
    end
    id = at_codeword.pop_front();
    if (codeword.job.meta.status != StOk || !recs[id].valid_desc) begin
      return;
    end
    if (codeword.codeword != recs[id].d) begin
      $display("gen: job %0d codeword mismatch", id);
      errors++;
    end
  endtask

  // CYCLE PROCESS
  int   gap;
  int   last_done_cycle;
  int   overhead_max;
  int   overhead_sum;
  int   overhead_count;
  logic measure;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    slot_bus.kill <= '0;
    if (!rst_n) begin
      // Jobs in flight vanish with the reset and report nothing
      cut_by_reset += inflight.size();
      inflight.delete();
      at_cbits.delete();
      at_codeword.delete();
      kill_due.delete();
      kill_due_slot.delete();
      last_done_cycle <= -1;
    end else begin
      if (sym.valid && sym.ready) begin
        if (measure && sym.beat.last && inflight.size() > 0) begin
          if (last_done_cycle >= 0 && recs[inflight[0]].valid_desc) begin
            overhead_sum += cycle - last_done_cycle - recs[inflight[0]].e / 2;
            overhead_count++;
            if (cycle - last_done_cycle - recs[inflight[0]].e / 2 > overhead_max) begin
              overhead_max = cycle - last_done_cycle - recs[inflight[0]].e / 2;
            end
          end
          last_done_cycle <= cycle;
        end
        check_beat();
      end
      if (cbits.valid && cbits.ready) begin
        check_cbits();
      end
      if (codeword.valid && codeword.ready) begin
        check_codeword();
      end
      if (gen_job.valid && gen_job.ready) begin
        inflight.push_back(pending[0]);
        at_cbits.push_back(pending[0]);
        recs[pending[0]].offered = gen_job.job.meta.status;
        recs[pending[0]].dispatch_cycle = cycle;
        // Some jobs get a kill while they cross hps_dci, hps_cons and hps_enc
        if (random_kills && $urandom_range(19, 0) == 0) begin
          kill_due.push_back(cycle + int'($urandom_range(150, 0)));
          kill_due_slot.push_back(gen_job.job.desc.slot);
        end
        if (without_status(gen_job.job) != without_status(recs[pending[0]].job)) begin
          $display("gen: testbench dispatch mismatch");
          errors++;
        end
        void'(pending.pop_front());
      end
      if (slot_bus.kill.valid) begin
        apply_kill(slot_bus.kill);
      end
    end

    // Job offer, kept up through reset as a source that is not reset would
    if (gen_job.valid && !gen_job.ready) begin
      gen_job.valid <= 1'b1;
    end else if (gap > 0) begin
      gen_job.valid <= 1'b0;
      gap <= gap - 1;
    end else if (pending.size() > 0) begin
      gen_job.valid <= 1'b1;
      gen_job.job <= recs[pending[0]].job;
      gap <= random_gaps ? int'($urandom_range(6, 0)) : 0;
      if (kill_offset >= 0) begin
        kill_due.push_back(cycle + kill_offset);
        kill_due_slot.push_back(recs[pending[0]].job.desc.slot);
        kill_offset = -1;
      end
    end else begin
      gen_job.valid <= 1'b0;
    end

    // A kill may meet a final pair that waits in the output register
    hold_last = rst_n && random_kills && sym.valid && !sym.ready && sym.beat.has_symbol &&
        sym.beat.last && $urandom_range(3, 0) == 0;
    sym.ready <= hold_last ? 1'b0 : random_ready ? $urandom_range(3, 0) != 0 : 1'b1;

    // Kills by slot: scheduled, at a held final pair, or drawn at random
    if (rst_n && (random_kills || kill_due.size() > 0)) begin
      kill_t kill;
      kill = '0;
      kill.status = $urandom_range(1, 0) != 0 ? StAborted : StOverrun;
      kill.gen_en = 1'b1;
      kill.srch_en = 1'($urandom);
      kill.srch_slot = SlotW'($urandom);
      if (kill_due.size() > 0 && kill_due[0] <= cycle) begin
        kill.valid = 1'b1;
        kill.gen_slot = kill_due_slot[0];
        void'(kill_due.pop_front());
        void'(kill_due_slot.pop_front());
      end else if (hold_last) begin
        kill.valid = 1'b1;
        kill.gen_slot = sym.beat.job.desc.slot;
      end else if (random_kills && $urandom_range(999, 0) < 4) begin
        kill.valid  = 1'b1;
        kill.gen_en = $urandom_range(9, 0) != 0;
        if (inflight.size() > 0 && $urandom_range(3, 0) != 0) begin
          kill.gen_slot = recs[inflight[$urandom_range(inflight.size()-1, 0)]].job.desc.slot;
        end else if (pending.size() > 0) begin
          kill.gen_slot = recs[pending[$urandom_range(pending.size()-1, 0)]].job.desc.slot;
        end else begin
          kill.gen_slot = SlotW'($urandom);
        end
      end
      slot_bus.kill <= kill;
    end
  end

  // Jobs of one slot come in runs of one to four
  task automatic add_job(input int a, input int al, input int cce, input status_e status);
    int id;
    id = create_job(next_id, a, al, cce, slot_next, status);
    pending.push_back(id);
    next_id++;
    if ($urandom_range(3, 0) == 0) begin
      slot_next++;
    end
  endtask

  task automatic wait_idle();
    while (pending.size() != 0 || inflight.size() != 0) begin
      @(posedge clk);
      if (cycle > TimeoutCycles) begin
        $fatal(1, "gen: FAIL, timeout with %0d pending and %0d in flight", pending.size(),
               inflight.size());
      end
    end
  endtask

  // STIMULUS
  initial begin
    int unsigned assertion_failures;
    int al;
    int a;
    int cce;
    int draw;
    int sweep_a;
    int sweep_trip;
    int sweep_killed;
    status_e status;
    cycle = 0;
    errors = 0;
    completed = 0;
    cut_by_reset = 0;
    killed_jobs = 0;
    cut_packets = 0;
    token_jobs = 0;
    invalid_jobs = 0;
    next_id = 0;
    gap = 0;
    kill_offset = -1;
    last_beat_cycle = -1;
    slot_next = SlotW'($urandom);
    overhead_max = 0;
    last_done_cycle = -1;
    overhead_sum = 0;
    overhead_count = 0;
    measure = 1'b0;
    random_ready = 1'b0;
    random_gaps = 1'b0;
    random_kills = 1'b0;
    gen_job.valid = 1'b0;
    gen_job.job = '0;
    sym.ready = 1'b0;
    slot_bus.kill = '0;
    slot_bus.slot_start = 1'b0;
    slot_bus.slot_loaded = 1'b1;
    slot_bus.slot = '0;
    slot_bus.fill_bank = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Sweep of A at every AL, back to back with a ready sink
    measure = 1'b1;
    for (al = 0; al < 5; al++) begin
      for (a = AMin; a <= AMax; a += SweepStride) begin
        if (a + 24 <= (108 << al)) begin
          add_job(a, al, $urandom_range(75 - (1 << al), 0), StOk);
        end
      end
    end
    wait_idle();
    measure = 1'b0;
    $display("gen: sweep done at cycle %0d, per-job overhead mean %0d max %0d cycles over %0d jobs",
             cycle, overhead_count > 0 ? overhead_sum / overhead_count : 0, overhead_max,
             overhead_count);
    if (overhead_max >= int'(OverheadLimit)) begin
      $display("gen: per-job overhead %0d reaches the limit of %0d", overhead_max, OverheadLimit);
      errors++;
    end

    // Random jobs with tokens, bad descriptors, kills, gaps and backpressure
    random_ready = 1'b1;
    random_gaps  = 1'b1;
    random_kills = 1'b1;
    for (int job = 0; job < int'(RandomJobs); job++) begin
      draw = $urandom_range(99, 0);
      al = $urandom_range(4, 0);
      a = $urandom_range(AMax, AMin);
      cce = $urandom_range(75 - (1 << al), 0);
      status = StOk;
      if (draw < 4) begin
        a = $urandom_range(1, 0) != 0 ? $urandom_range(AMin - 1, 0) : $urandom_range(255, AMax + 1);
      end else if (draw < 8) begin
        al = $urandom_range(7, 5);
      end else if (draw < 12) begin
        cce = $urandom_range(1, 0) != 0 ? 76 - (1 << al) : $urandom_range(127, 76 - (1 << al));
      end else if (draw < 16) begin
        cce = 75 - (1 << al);
      end else if (draw < 22) begin
        status = status_e'($urandom_range(4, 1));
      end
      add_job(a, al, cce, status);

      // A reset lands in mid-traffic twice
      if (job == RandomJobs / 3 || job == 2 * RandomJobs / 3) begin
        repeat ($urandom_range(400, 50)) @(posedge clk);
        rst_n <= 1'b0;
        repeat ($urandom_range(5, 3)) @(posedge clk);
        rst_n <= 1'b1;
      end
    end
    wait_idle();

    // One job at a time, killed at every offset from its offer to its last beat,
    // so that a kill meets a job in the cycle it enters and leaves each unit
    random_ready = 1'b0;
    random_gaps  = 1'b0;
    random_kills = 1'b0;
    repeat (200) @(posedge clk);
    kill_due.delete();
    kill_due_slot.delete();
    sweep_a = $urandom_range(108 - 24, AMin);
    add_job(sweep_a, 0, 0, StOk);
    wait_idle();
    sweep_trip   = last_beat_cycle - recs[next_id-1].dispatch_cycle + 2;
    sweep_killed = killed_jobs;
    for (int offset = 0; offset <= sweep_trip; offset++) begin
      kill_offset = offset;
      slot_next++;
      add_job(sweep_a, 0, $urandom_range(74, 0), StOk);
      wait_idle();
    end
    sweep_killed = killed_jobs - sweep_killed;
    $display("gen: kill sweep of A=%0d AL 1 over %0d offsets, %0d jobs killed", sweep_a,
             sweep_trip + 1, sweep_killed);
    if (sweep_killed < sweep_trip - 2) begin
      $display("gen: kill sweep hit only %0d of %0d jobs", sweep_killed, sweep_trip + 1);
      errors++;
    end

    wait (srch_done || cycle > TimeoutCycles);

    $display(
        "gen: %0d jobs reported, %0d dropped by reset, %0d killed, %0d cut packets, %0d tokens, %0d invalid",
        completed, cut_by_reset, killed_jobs, cut_packets, token_jobs, invalid_jobs);
    $display("gen: search client %0d constructions checked, %0d flushes", srch_checked,
             srch_flushes);
    if (!srch_done) begin
      $fatal(1, "gen: FAIL, search client timeout");
    end
    assertion_failures = u_dci.u_dci_chk.failures + u_cons.u_cons_chk.failures +
        u_enc.u_enc_chk.failures + u_rm.u_rm_chk.failures;
    if (errors != 0 || srch_errors != 0 || assertion_failures != 0) begin
      $fatal(1, "gen: FAIL, %0d errors, %0d search client errors, %0d assertion failures", errors,
             srch_errors, assertion_failures);
    end
    if (completed + cut_by_reset != next_id) begin
      $fatal(1, "gen: FAIL, %0d jobs created, %0d accounted", next_id, completed + cut_by_reset);
    end
    $display("gen: PASS");
    $finish;
  end

endmodule

bind hps_dci hps_dci_chk u_dci_chk (.*);
bind hps_cons hps_cons_chk u_cons_chk (.*);
bind hps_enc hps_enc_chk u_enc_chk (.*);
bind hps_rm hps_rm_chk u_rm_chk (.*);
