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
  import "DPI-C" function void tb_front_uci_word(
    input int index,
    input int value
  );
  import "DPI-C" function int tb_front_uci_encode(
    input int a,
    input int e,
    input int w,
    input int n_rnti,
    input int n_id
  );
  import "DPI-C" function int tb_front_uci_blocks();
  import "DPI-C" function int tb_front_uci_filler();
  import "DPI-C" function int tb_front_uci_crc_length();
  import "DPI-C" function int tb_front_uci_k();
  import "DPI-C" function int tb_front_uci_e_r();
  import "DPI-C" function int tb_front_uci_n_log2();
  import "DPI-C" function int tb_front_uci_mode();
  import "DPI-C" function int tb_front_uci_info(input int position);
  import "DPI-C" function int tb_front_uci_pc(input int position);
  import "DPI-C" function int tb_front_uci_c(
    input int block,
    input int index
  );
  import "DPI-C" function int tb_front_uci_d(
    input int block,
    input int index
  );
  import "DPI-C" function int tb_front_uci_g(input int index);
  import "DPI-C" function int tb_front_uci_f(input int index);
  import "DPI-C" function int tb_front_bch_encode(
    input int mib,
    input int sfn4,
    input int hrf,
    input int ssb,
    input int kssb,
    input int lmax_code,
    input int cell_id
  );
  import "DPI-C" function int tb_front_bch_nu();
  import "DPI-C" function int tb_front_bch_n_log2();
  import "DPI-C" function int tb_front_bch_mode();
  import "DPI-C" function int tb_front_bch_info(input int position);
  import "DPI-C" function int tb_front_bch_c_il(input int index);
  import "DPI-C" function int tb_front_bch_d(input int index);
  import "DPI-C" function int tb_front_bch_f(input int index);

  localparam int unsigned SweepStride = 1;
  localparam int unsigned RandomJobs = 400;
  localparam int unsigned UciShare = 25;  // percent of the random jobs
  localparam int unsigned UciRandomJobs = 150;
  localparam int unsigned PbchShare = 15;  // percent of the random jobs
  localparam int unsigned TimeoutCycles = 2000000;
  localparam int unsigned OverheadLimit = 100;

  // JOB RECORDS
  typedef logic [UciPayloadWords-1:0][UciPayloadWordW-1:0] uci_payload_t;

  typedef struct {
    gen_job_t job;  // as first offered, status included
    logic uci;
    logic pbch;
    int nu;
    logic valid_desc;  // descriptor passes the checks
    int e;
    int k;  // K, or K_r
    int n_log2;
    int mode;
    int blocks;
    uci_blk_t blk;
    uci_payload_t payload;  // UCI staging number
    logic [UciEMax-1:0] f;
    logic [UciEMax-1:0] g;
    logic [1:0][UciKMax-1:0] c;  // c' of each block
    logic [1:0][UciNMax-1:0] d;
    logic [UciNMax-1:0] info;
    logic [UciNMax-1:0] pc;
    int cbits_block;  // next block due on cbits
    int codeword_block;
    int releases;
    int entry;  // payload entry, -1 until bound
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
  int uci_pairs;
  int uci_blocks;
  int uci_completed;
  int pc_checked;
  int pbch_completed;
  int pbch_pairs;
  logic [PbchNuNum-1:0] pbch_nu_seen[3];  // by L_max code, jobs sent whole
  int rm_accept_cycle;
  int rm_first_max[2];  // codeword accept to first pair in hps_rm: PDCCH, PBCH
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

  // UCI PAYLOAD STORE, as the slot sequencer holds it
  logic [UciPayloadWordW-1:0] pay_mem[UciPayloadEntries][UciPayloadWords];
  logic [UciPayloadEntries-1:0] pay_held;
  int pay_owner[UciPayloadEntries];
  logic [UciPayloadWordW-1:0] pay_read_q;
  logic [UciPayloadWordW-1:0] pay_data_q;
  int pay_reads;
  int pay_releases;

  assign pay.rd_data = pay_data_q;

  always @(posedge clk) begin
    pay_read_q <= pay.rd_en ? pay_mem[pay.rd_entry][pay.rd_word] : 'x;
    pay_data_q <= pay_read_q;
  end

  function automatic int free_entry();
    for (int entry = 0; entry < int'(UciPayloadEntries); entry++) begin
      if (!pay_held[entry]) return entry;
    end
    return -1;
  endfunction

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
    job = '0;
    job.desc.payload = AMax'({$urandom, $urandom, $urandom, $urandom, $urandom});
    job.desc.slot = slot;
    job.desc.kind = KindPdcch;
    job.desc.e = '0;
    job.desc.llr_word = '0;
    job.desc.pay_entry = '0;
    job.desc.a = UciAW'(a);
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

    rec.held_at_kill = 1'b0;
    rec.held_last_at_kill = 1'b0;
    rec.pairs = 0;
    rec.pairs_after_kill = 0;
    rec.f = '0;
    rec.g = '0;
    rec.c = '0;
    rec.d = '0;
    rec.info = '0;
    rec.pc = '0;
    rec.blk = '0;
    rec.payload = '0;
    rec.cbits_block = 0;
    rec.codeword_block = 0;
    rec.releases = 0;
    rec.entry = -1;
    rec.job = job;
    rec.uci = 1'b0;
    rec.pbch = 1'b0;
    rec.nu = -1;
    rec.offered = status;
    rec.blocks = 1;
    rec.kill_cycle = -1;
    rec.kill_status = StOk;
    rec.dispatch_cycle = -1;
    rec.k = a + 24;
    rec.e = al <= 4 ? 108 << al : 0;
    rec.valid_desc = a >= 12 && a <= 140 && al <= 4 && rec.k <= rec.e && cce + (1 << al) <= 75;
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
        rec.c[0][index] = 1'(tb_gen_c_il(index));
      end
      for (int index = 0; index < (1 << rec.n_log2); index++) begin
        rec.d[0][index] = 1'(tb_gen_d(index));
        rec.info[index] = 1'(tb_gen_info(index));
      end
    end
    recs[id] = rec;
    return id;
  endfunction

  // UCI job of A payload bits and E coded bits from word W
  function automatic int create_uci_job(input int id, input int a, input int e, input int w,
                                        input logic [SlotW-1:0] slot, input status_e status);
    job_rec_t rec;
    gen_job_t job;
    int status_code;
    job = '0;
    job.desc.payload = AMax'({$urandom, $urandom, $urandom, $urandom, $urandom});
    job.desc.slot = slot;
    job.desc.kind = KindUci;
    job.desc.a = UciAW'(a);
    job.desc.e = UciEW'(e);
    job.desc.llr_word = WordAddrW'(w);
    job.desc.pay_entry = '0;
    job.desc.rnti = RntiW'($urandom);
    job.desc.ue = UeW'($urandom);
    job.desc.al = al_code_t'($urandom);
    job.desc.cce = CceW'($urandom);
    job.desc.snr = SnrW'($urandom);
    job.desc.noise_off = 1'($urandom);
    job.desc.loopback = 1'($urandom);
    job.desc.sym_out = 1'($urandom);
    job.meta.seq = SeqW'(id);
    job.meta.epoch = EpochW'($urandom);
    job.meta.status = status;
    job.meta.cfg = $bits(ue_cfg_t)'({$urandom, $urandom, $urandom, $urandom, $urandom});
    job.meta.cfg.uci_rnti = RntiW'($urandom);
    job.meta.cfg.uci_nid = NidW'($urandom);

    rec.held_at_kill = 1'b0;
    rec.held_last_at_kill = 1'b0;
    rec.pairs = 0;
    rec.pairs_after_kill = 0;
    rec.f = '0;
    rec.g = '0;
    rec.c = '0;
    rec.d = '0;
    rec.info = '0;
    rec.pc = '0;
    rec.blk = '0;
    rec.payload = '0;
    rec.cbits_block = 0;
    rec.codeword_block = 0;
    rec.releases = 0;
    rec.entry = -1;
    rec.job = job;
    rec.uci = 1'b1;
    rec.pbch = 1'b0;
    rec.nu = -1;
    rec.offered = status;
    rec.kill_cycle = -1;
    rec.kill_status = StOk;
    rec.dispatch_cycle = -1;
    rec.e = e;
    for (int word = 0; word < int'(UciPayloadWords); word++) begin
      rec.payload[word] = {$urandom, $urandom};
    end
    // With A 19 two parity-check bits share a residue, and a_3 and a_6 are made to differ
    if (a == 19) begin
      rec.payload[0][a-1-3] = 1'b1;
      rec.payload[0][a-1-6] = 1'b0;
    end
    for (int word = 0; word < 2 * int'(UciPayloadWords); word++) begin
      tb_front_uci_word(word, int'(rec.payload[word/2][32*(word%2)+:32]));
    end
    status_code = tb_front_uci_encode(a, e, w, int'(job.meta.cfg.uci_rnti), int'(job.meta.cfg.uci_nid));
    rec.valid_desc = status_code == 0;
    if (rec.valid_desc) begin
      rec.blocks = tb_front_uci_blocks();
      rec.k = tb_front_uci_k();
      rec.n_log2 = tb_front_uci_n_log2();
      rec.mode = tb_front_uci_mode();
      rec.blk.two_blocks = rec.blocks == 2;
      rec.blk.filler = 1'(tb_front_uci_filler());
      rec.blk.long_crc = tb_front_uci_crc_length() == int'(UciCrcLongW);
      rec.blk.k = UciKW'(rec.k);
      rec.blk.e = UciEW'(tb_front_uci_e_r());
      for (int index = 0; index < e; index++) begin
        rec.f[index] = 1'(tb_front_uci_f(index));
        rec.g[index] = 1'(tb_front_uci_g(index));
      end
      for (int block = 0; block < rec.blocks; block++) begin
        for (int index = 0; index < rec.k; index++) begin
          rec.c[block][index] = 1'(tb_front_uci_c(block, index));
        end
        for (int index = 0; index < (1 << rec.n_log2); index++) begin
          rec.d[block][index] = 1'(tb_front_uci_d(block, index));
        end
      end
      for (int index = 0; index < (1 << rec.n_log2); index++) begin
        rec.info[index] = 1'(tb_front_uci_info(index));
        rec.pc[index] = 1'(tb_front_uci_pc(index));
      end
    end
    recs[id] = rec;
    return id;
  endfunction

  // PBCH job as hps_slot passes it on: a valid descriptor with no UE, a zero
  // snapshot and the fields of the other kinds zero
  function automatic int create_pbch_job(input int id, input int lmax_code, input int ssb,
                                         input int cell_id, input logic [SlotW-1:0] slot,
                                         input status_e status);
    job_rec_t rec;
    gen_job_t job;
    int status_code;
    job = '0;
    job.desc.slot = slot;
    job.desc.kind = KindPbch;
    job.desc.pbch.mib = PbchMibW'($urandom);
    job.desc.pbch.sfn4 = PbchSfn4W'($urandom);
    job.desc.pbch.hrf = 1'($urandom);
    job.desc.pbch.ssb = PbchSsbW'(ssb);
    job.desc.pbch.kssb = lmax_code == 2 ? 1'b0 : 1'($urandom);
    job.desc.pbch.lmax = lmax_e'(lmax_code);
    job.desc.pbch.cell_id = PbchCellW'(cell_id);
    job.desc.llr_word = WordAddrW'($urandom_range((BankLlrs - PbchE) / 4, 0));
    job.desc.snr = SnrW'($urandom);
    job.desc.noise_off = 1'($urandom);
    job.desc.loopback = 1'($urandom);
    job.desc.sym_out = 1'($urandom);
    job.meta.seq = SeqW'(id);
    job.meta.epoch = EpochW'($urandom);
    job.meta.status = status;

    rec.held_at_kill = 1'b0;
    rec.held_last_at_kill = 1'b0;
    rec.pairs = 0;
    rec.pairs_after_kill = 0;
    rec.f = '0;
    rec.g = '0;
    rec.c = '0;
    rec.d = '0;
    rec.info = '0;
    rec.pc = '0;
    rec.blk = '0;
    rec.payload = '0;
    rec.cbits_block = 0;
    rec.codeword_block = 0;
    rec.releases = 0;
    rec.entry = -1;
    rec.job = job;
    rec.uci = 1'b0;
    rec.pbch = 1'b1;
    rec.offered = status;
    rec.blocks = 1;
    rec.kill_cycle = -1;
    rec.kill_status = StOk;
    rec.dispatch_cycle = -1;
    rec.k = PbchK;
    rec.e = PbchE;
    rec.valid_desc = 1'b1;
    status_code = tb_front_bch_encode(
        int'(job.desc.pbch.mib),
        int'(job.desc.pbch.sfn4),
        int'(job.desc.pbch.hrf),
        ssb,
        int'(job.desc.pbch.kssb),
        lmax_code,
        cell_id
    );
    if (status_code != 0) begin
      $display("gen: model refused PBCH L_max code %0d SSB %0d cell %0d", lmax_code, ssb, cell_id);
      errors++;
    end
    rec.nu = tb_front_bch_nu();
    rec.n_log2 = tb_front_bch_n_log2();
    rec.mode = tb_front_bch_mode();
    for (int index = 0; index < rec.e; index++) begin
      rec.f[index] = 1'(tb_front_bch_f(index));
    end
    for (int index = 0; index < rec.k; index++) begin
      rec.c[0][index] = 1'(tb_front_bch_c_il(index));
    end
    for (int index = 0; index < (1 << rec.n_log2); index++) begin
      rec.d[0][index] = 1'(tb_front_bch_d(index));
      rec.info[index] = 1'(tb_front_bch_info(index));
    end
    recs[id] = rec;
    return id;
  endfunction

  // u = d G_N, since G_N is its own inverse
  function automatic logic [UciNMax-1:0] polar_transform(input logic [UciNMax-1:0] d);
    logic [UciNMax-1:0] u = d;
    for (int half = 1; half < int'(UciNMax); half *= 2) begin
      for (int index = 0; index < int'(UciNMax); index++) begin
        if ((index & half) == 0) u[index] ^= u[index+half];
      end
    end
    return u;
  endfunction

  function automatic gen_job_t without_status(input gen_job_t job);
    gen_job_t plain = job;
    plain.meta.status = StOk;
    return plain;
  endfunction

  // A PBCH job leaves hps_dci as the job of A 32 at AL 8 with no RNTI, and its
  // payload field then carries the scrambled payload, which c' checks
  function automatic gen_job_t past_dci(input gen_job_t job);
    gen_job_t plain = without_status(job);
    if (plain.desc.kind == KindPbch) begin
      plain.desc.a = UciAW'(PbchA);
      plain.desc.al = al_code_t'(PbchAlCode);
      plain.desc.rnti = '0;
      plain.desc.payload = '0;
    end
    return plain;
  endfunction

  function automatic gen_job_t seen_past_dci(input gen_job_t job);
    gen_job_t plain = without_status(job);
    if (plain.desc.kind == KindPbch) plain.desc.payload = '0;
    return plain;
  endfunction

  // SCOREBOARD
  // One call a cycle, at the clock edge that ends it: beats, then dispatch, then kill.
  int next_id;
  logic [SlotW-1:0] slot_next;

  task automatic check_beat();
    int id;
    int pair;
    logic [1:0] expected;
    if (inflight.size() == 0) begin
      $display("gen: beat with no job in flight at cycle %0d", cycle);
      errors++;
      return;
    end
    id = inflight[0];
    if (seen_past_dci(sym.beat.job) != past_dci(recs[id].job)) begin
      $display("gen: job %0d beat carries another job at cycle %0d", id, cycle);
      errors++;
    end
    if (sym.beat.has_symbol) begin
      pair = recs[id].pairs;
      if (sym.beat.job.meta.status != StOk || recs[id].offered != StOk || !recs[id].valid_desc) begin
        $display("gen: job %0d pair on a job that must not send pairs", id);
        errors++;
      end else if (2 * pair + 1 >= recs[id].e) begin
        $display("gen: job %0d pair %0d beyond E", id, pair);
        errors++;
      end else begin
        expected = {recs[id].f[2*pair], recs[id].f[2*pair+1]};
        if (sym.beat.bits != expected) begin
          $display("gen: job %0d %s A=%0d E=%0d AL code %0d pair %0d is %b, expected %b%s", id,
                   recs[id].uci ? "UCI" : recs[id].pbch ? "PBCH" : "PDCCH", recs[id].job.desc.a,
                   recs[id].e,
                   recs[id].job.desc.al, pair, sym.beat.bits, expected,
                   recs[id].uci && sym.beat.bits == {recs[id].g[2*pair], recs[id].g[2*pair+1]} ?
                   " (the unscrambled g)" : "");
          errors++;
        end
        if (recs[id].uci) uci_pairs++;
        if (recs[id].pbch) pbch_pairs++;
      end
      recs[id].pairs++;
      if (recs[id].kill_cycle >= 0) begin
        recs[id].pairs_after_kill++;
        if (!recs[id].held_at_kill || recs[id].pairs_after_kill > 1) begin
          $display("gen: job %0d pair sent after its kill at cycle %0d", id, recs[id].kill_cycle);
          errors++;
        end
      end
      if (sym.beat.last != (2 * recs[id].pairs == recs[id].e)) begin
        $display("gen: job %0d last flag wrong at pair %0d", id, pair);
        errors++;
      end
    end else begin
      if (!sym.beat.last) begin
        $display("gen: job %0d closing beat without last", id);
        errors++;
      end
      if (recs[id].offered != StOk) begin
        token_jobs++;
        if (sym.beat.job.meta.status != recs[id].offered) begin
          $display("gen: token %0d status %0d, expected %0d", id, sym.beat.job.meta.status,
                   recs[id].offered);
          errors++;
        end
      end else if (!recs[id].valid_desc) begin
        invalid_jobs++;
        if (!(sym.beat.job.meta.status == StInvalid ||
              (recs[id].kill_cycle >= 0 && sym.beat.job.meta.status == recs[id].kill_status))) begin
          $display("gen: invalid job %0d status %0d", id, sym.beat.job.meta.status);
          errors++;
        end
      end else begin
        cut_packets++;
        if (recs[id].kill_cycle < 0 || sym.beat.job.meta.status != recs[id].kill_status) begin
          $display("gen: job %0d closed without a kill, status %0d", id, sym.beat.job.meta.status);
          errors++;
        end
        if (recs[id].held_last_at_kill) begin
          $display("gen: job %0d closed after its final pair", id);
          errors++;
        end
      end
    end
    if (sym.beat.last) begin
      if (recs[id].uci && recs[id].releases != 1) begin
        $display("gen: UCI job %0d ended with %0d payload releases", id, recs[id].releases);
        errors++;
      end
      if (recs[id].uci && sym.beat.has_symbol) uci_completed++;
      if (recs[id].pbch && sym.beat.has_symbol) begin
        pbch_completed++;
        pbch_nu_seen[recs[id].job.desc.pbch.lmax][recs[id].nu] = 1'b1;
      end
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

  // Intermediate results of jobs still OK at each hand-off, one beat per block
  task automatic check_cbits();
    int id;
    int block;
    if (at_cbits.size() == 0 || recs[at_cbits[0]].job.meta.seq != cbits.job.meta.seq) begin
      $display("gen: unexpected job on cbits at cycle %0d", cycle);
      errors++;
      return;
    end
    id = at_cbits[0];
    block = recs[id].cbits_block;
    recs[id].cbits_block++;
    // Block 0 can leave hps_enc before block 1 has left hps_dci
    if (block == 0) begin
      at_codeword.push_back(id);
    end
    if (cbits.last) begin
      void'(at_cbits.pop_front());
    end
    if (cbits.job.meta.status != StOk || !recs[id].valid_desc) begin
      return;
    end
    if (int'(cbits.block) != block || cbits.last != (block == recs[id].blocks - 1)) begin
      $display("gen: job %0d block %0d of %0d arrives as block %0d, last %0d", id, block,
               recs[id].blocks, cbits.block, cbits.last);
      errors++;
    end
    if (cbits.blk != recs[id].blk) begin
      $display("gen: job %0d block sizes %p, expected %p", id, cbits.blk, recs[id].blk);
      errors++;
    end
    for (int index = 0; index < recs[id].k; index++) begin
      if (cbits.cbits[index] != recs[id].c[block%2][index]) begin
        $display("gen: job %0d block %0d c' mismatch at %0d", id, block, index);
        errors++;
        break;
      end
    end
    if (int'(cbits.cons.n_log2) != recs[id].n_log2 || int'(cbits.cons.mode) != recs[id].mode ||
        cbits.cons.info != recs[id].info || cbits.cons.pc != recs[id].pc) begin
      $display("gen: job %0d construction mismatch", id);
      errors++;
    end
  endtask

  // Parity-check bits of u, recomputed from the RTL codeword: u_n at a parity-check
  // position is the XOR of the earlier information bits u_m with m = n mod 5
  task automatic check_parity(input int id, input logic [UciNMax-1:0] codeword_bits);
    logic [UciNMax-1:0] u;
    logic [4:0] register;
    u = polar_transform(codeword_bits);
    register = '0;
    for (int position = 0; position < (1 << recs[id].n_log2); position++) begin
      if (recs[id].pc[position]) begin
        pc_checked++;
        if (u[position] != register[position%5]) begin
          $display("gen: job %0d u_%0d is %0d, the information bits give %0d", id, position,
                   u[position], register[position%5]);
          errors++;
        end
      end else if (recs[id].info[position]) begin
        register[position%5] ^= u[position];
      end else if (u[position]) begin
        $display("gen: job %0d frozen u_%0d is set", id, position);
        errors++;
      end
    end
  endtask

  task automatic check_codeword();
    int id;
    int block;
    if (at_codeword.size() == 0 || recs[at_codeword[0]].job.meta.seq != codeword.job.meta.seq) begin
      $display("gen: unexpected job on codeword at cycle %0d", cycle);
      errors++;
      return;
    end
    id = at_codeword[0];
    block = recs[id].codeword_block;
    recs[id].codeword_block++;
    if (codeword.last) begin
      void'(at_codeword.pop_front());
    end
    if (codeword.job.meta.status != StOk || !recs[id].valid_desc) begin
      return;
    end
    if (int'(codeword.block) != block || codeword.last != (block == recs[id].blocks - 1) ||
        codeword.blk != recs[id].blk) begin
      $display("gen: job %0d codeword block %0d carries block %0d, last %0d", id, block,
               codeword.block, codeword.last);
      errors++;
    end
    if (codeword.codeword != recs[id].d[block%2]) begin
      $display("gen: job %0d block %0d codeword mismatch", id, block);
      errors++;
    end
    if (recs[id].uci) begin
      uci_blocks++;
      check_parity(id, codeword.codeword);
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
      // A reset frees the payload entries of dispatched jobs. Jobs not yet
      // dispatched stay queued here over the reset, and keep theirs.
      for (int entry = 0; entry < int'(UciPayloadEntries); entry++) begin
        if (pay_held[entry] && !(pay_owner[entry] inside {pending})) begin
          pay_held[entry] = 1'b0;
        end
      end
    end else begin
      if (pay.rd_en && (!pay_held[pay.rd_entry] || pay.rd_word >= UciPayloadWordIdxW'(UciPayloadWords)))
          begin
        $display("gen: payload read of entry %0d word %0d, which is not held", pay.rd_entry,
                 pay.rd_word);
        errors++;
      end
      if (pay.rd_en) pay_reads++;
      if (pay.release_valid) begin
        if (!pay_held[pay.release_entry]) begin
          $display("gen: release of free payload entry %0d at cycle %0d", pay.release_entry, cycle);
          errors++;
        end else begin
          pay_held[pay.release_entry] = 1'b0;
          pay_releases++;
          recs[pay_owner[pay.release_entry]].releases++;
        end
      end
      // Codeword accept to first pair in hps_rm, with a ready sink
      if (codeword.valid && codeword.ready && codeword.block == 1'b0) begin
        rm_accept_cycle = cycle;
      end
      if (measure && sym.valid && sym.beat.has_symbol && inflight.size() > 0 &&
          recs[inflight[0]].pairs == 0 && rm_accept_cycle >= 0) begin
        if (cycle - rm_accept_cycle > rm_first_max[recs[inflight[0]].pbch]) begin
          rm_first_max[recs[inflight[0]].pbch] = cycle - rm_accept_cycle;
        end
        rm_accept_cycle = -1;
      end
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
    end else if (pending.size() > 0 && recs[pending[0]].uci && recs[pending[0]].entry < 0 &&
                 free_entry() < 0) begin
      gen_job.valid <= 1'b0;
    end else if (pending.size() > 0) begin
      // A UCI job takes a payload entry when it is first offered, as a push would
      if (recs[pending[0]].uci && recs[pending[0]].entry < 0) begin
        int entry;
        entry = free_entry();
        recs[pending[0]].entry = entry;
        recs[pending[0]].job.desc.pay_entry = UciPayloadIdxW'(entry);
        pay_held[entry] = 1'b1;
        pay_owner[entry] = pending[0];
        for (int word = 0; word < int'(UciPayloadWords); word++) begin
          pay_mem[entry][word] = recs[pending[0]].payload[word];
        end
      end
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

  task automatic add_pbch_job(input int lmax_code, input int ssb, input int cell_id,
                             input status_e status);
    int id;
    id = create_pbch_job(next_id, lmax_code, ssb, cell_id, slot_next, status);
    pending.push_back(id);
    next_id++;
    if ($urandom_range(3, 0) == 0) begin
      slot_next++;
    end
  endtask

  task automatic add_random_pbch_job(input status_e status);
    int lmax_code;
    lmax_code = $urandom_range(2, 0);
    add_pbch_job(lmax_code, $urandom_range(lmax_code == 0 ? 3 : lmax_code == 1 ? 7 : 63, 0),
                 $urandom_range(PbchCellMax, 0), status);
  endtask

  task automatic add_uci_job(input int a, input int e, input int w, input status_e status);
    int id;
    id = create_uci_job(next_id, a, e, w, slot_next, status);
    pending.push_back(id);
    next_id++;
    if ($urandom_range(3, 0) == 0) begin
      slot_next++;
    end
  endtask

  // Mostly short jobs, some long ones, W anywhere the job fits
  task automatic add_random_uci_job(input status_e status);
    int a;
    int e;
    int w;
    int draw;
    draw = $urandom_range(99, 0);
    a = $urandom_range(1, 0) != 0 ? $urandom_range(40, 12) : $urandom_range(UciAMax, 12);
    e = 2 * $urandom_range(400, 9);
    if (draw < 10) e = 2 * $urandom_range(UciEMax / 2, 9);
    if (a > e - 30) e = 2 * ((a + 40) / 2 + $urandom_range(200, 0));
    if (e > int'(UciEMax)) e = UciEMax;
    w = $urandom_range((UciEMax - e) / 4, 0);
    if (draw >= 95) begin
      // broken descriptors: E odd, E too small, W too far or K_r above E_r
      unique case ($urandom_range(3, 0))
        0: e = e - 1;
        1: e = $urandom_range(17, 0);
        2: w = (UciEMax - e) / 4 + $urandom_range(8, 1);
        default: e = 2 * $urandom_range(a / 2, 9);
      endcase
    end
    add_uci_job(a, e, w, status);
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
    uci_pairs = 0;
    uci_blocks = 0;
    uci_completed = 0;
    pc_checked = 0;
    pbch_completed = 0;
    pbch_pairs = 0;
    pbch_nu_seen = '{default: '0};
    rm_accept_cycle = -1;
    rm_first_max = '{0, 0};
    pay_held = '0;
    pay_reads = 0;
    pay_releases = 0;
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

    // PBCH jobs back to back: every nu of L_max 4, 8 and 64, each with cell 0,
    // cell 1,007 and a random cell, then SSB 63 at L_max 64
    overhead_max = 0;
    overhead_sum = 0;
    overhead_count = 0;
    last_done_cycle = -1;
    measure = 1'b1;
    for (int lmax_code = 0; lmax_code < 3; lmax_code++) begin
      for (int nu = 0; nu < (lmax_code == 0 ? 4 : 8); nu++) begin
        automatic int ssb = lmax_code == 2 ? 8 * $urandom_range(7, 0) + nu : nu;
        add_pbch_job(lmax_code, ssb, 0, StOk);
        add_pbch_job(lmax_code, ssb, PbchCellMax, StOk);
        add_pbch_job(lmax_code, ssb, $urandom_range(PbchCellMax - 1, 1), StOk);
      end
    end
    add_pbch_job(2, 63, PbchCellMax, StOk);
    wait_idle();
    measure = 1'b0;
    $display("gen: PBCH sweep done at cycle %0d, per-job overhead mean %0d max %0d cycles over %0d jobs",
             cycle, overhead_count > 0 ? overhead_sum / overhead_count : 0, overhead_max,
             overhead_count);
    $display("gen: codeword accept to first pair in hps_rm, most cycles: PDCCH %0d, PBCH %0d",
             rm_first_max[0], rm_first_max[1]);
    if (overhead_max >= int'(OverheadLimit) || rm_first_max[1] > rm_first_max[0] ||
        rm_first_max[1] == 0) begin
      $display("gen: PBCH jobs take longer to prepare than PDCCH jobs");
      errors++;
    end

    // UCI jobs: one block and two, E / 2 odd, parity-check bits, the N = 1,024
    // puncturing and shortening boundary and the most repetition
    random_ready = 1'b1;
    begin
      automatic int uci_cases[21][3] = '{
          '{19, 64, 0}, '{19, 64, 100}, '{12, 208, 3}, '{13, 208, 5}, '{12, 36, 9},
          '{359, 1088, 0}, '{360, 1088, 17}, '{360, 1086, 0}, '{360, 1090, 40},
          '{1012, 2000, 0}, '{1013, 2000, 0}, '{1013, 2002, 12}, '{1013, 2050, 1},
          '{426, 1000, 0}, '{427, 1000, 7}, '{12, 8192, 0}, '{1706, 8192, 0},
          '{1705, 4094, 1024}, '{20, 18, 0}, '{12, 24, 2042}, '{200, 1728, 512}
      };
      int whole_before;
      whole_before = uci_completed;
      foreach (uci_cases[index]) begin
        add_uci_job(uci_cases[index][0], uci_cases[index][1], uci_cases[index][2], StOk);
      end
      wait_idle();
      $display("gen: %0d directed UCI jobs done at cycle %0d", uci_completed - whole_before, cycle);
      if (uci_completed - whole_before != $size(uci_cases) - 1) begin
        $display("gen: directed UCI jobs ended early");
        errors++;
      end
    end

    // Random UCI jobs with gaps and backpressure and no kills, so that most run whole
    random_gaps = 1'b1;
    begin
      int whole_before;
      whole_before = uci_completed;
      for (int job = 0; job < int'(UciRandomJobs); job++) begin
        if ($urandom_range(2, 0) == 0) begin
          add_uci_job($urandom_range(19, 12), 2 * $urandom_range(200, 14), $urandom_range(100, 0),
                      StOk);
        end else begin
          add_random_uci_job(StOk);
        end
      end
      wait_idle();
      $display("gen: %0d of %0d random UCI jobs whole", uci_completed - whole_before,
               UciRandomJobs);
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
      if (draw >= 16 && draw < 22) begin
        status = status_e'($urandom_range(4, 1));
      end
      if ($urandom_range(99, 0) < UciShare) begin
        add_random_uci_job(status);
      end else if ($urandom_range(99, 0) < PbchShare) begin
        add_random_pbch_job(status);
      end else begin
        if (draw < 4) begin
          a = $urandom_range(1, 0) != 0 ? $urandom_range(AMin - 1, 0) :
              $urandom_range(255, AMax + 1);
        end else if (draw < 8) begin
          al = $urandom_range(7, 5);
        end else if (draw < 12) begin
          cce = $urandom_range(1, 0) != 0 ? 76 - (1 << al) : $urandom_range(127, 76 - (1 << al));
        end else if (draw < 16) begin
          cce = 75 - (1 << al);
        end
        add_job(a, al, cce, status);
      end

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
    $display("gen: UCI %0d jobs whole, %0d blocks, %0d pairs, %0d parity-check bits checked",
             uci_completed, uci_blocks, uci_pairs, pc_checked);
    $display("gen: %0d payload reads, %0d releases, entries held at the end %b", pay_reads,
             pay_releases, pay_held);
    $display("gen: PBCH %0d jobs whole, %0d pairs, nu sent by L_max 4 / 8 / 64: %b %b %b",
             pbch_completed, pbch_pairs, pbch_nu_seen[0], pbch_nu_seen[1], pbch_nu_seen[2]);
    if (pbch_nu_seen[0] != 8'h0F || pbch_nu_seen[1] != 8'hFF || pbch_nu_seen[2] != 8'hFF) begin
      $display("gen: not every nu of every L_max was sent whole");
      errors++;
    end
    if (pay_held != '0 || uci_completed == 0 || pc_checked == 0) begin
      $display("gen: payload entries leak or UCI checks not reached");
      errors++;
    end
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
