// DCI, PBCH and UCI preparation testbench: hps_dci with hps_cons against the reference model.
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
  import "DPI-C" function void tb_uci_stage(
    input int word,
    input int value
  );
  import "DPI-C" function int tb_uci_encode(
    input int a,
    input int e,
    input int w
  );
  import "DPI-C" function int tb_uci_blocks();
  import "DPI-C" function int tb_uci_filler();
  import "DPI-C" function int tb_uci_crc_length();
  import "DPI-C" function int tb_uci_k();
  import "DPI-C" function int tb_uci_e_r();
  import "DPI-C" function int tb_uci_n_log2();
  import "DPI-C" function int tb_uci_mode();
  import "DPI-C" function int tb_uci_c(
    input int block,
    input int index
  );
  import "DPI-C" function int tb_uci_info(input int position);
  import "DPI-C" function int tb_uci_pc(input int position);
  import "DPI-C" function void tb_bch_cprime(
    input int mib,
    input int sfn4,
    input int hrf,
    input int ssb,
    input int kssb,
    input int lmax_code,
    input int cell_id
  );
  import "DPI-C" function int tb_bch_c(input int index);

  localparam int unsigned RandomJobs = 700;
  localparam int unsigned TimeoutCycles = 1000000;
  localparam int unsigned StagingWords = UciPayloadBits / 32;
  localparam int unsigned StuckCycles = 3000;

  typedef logic [UciPayloadWords-1:0][UciPayloadWordW-1:0] payload_t;

  // JOB RECORDS
  typedef struct {
    gen_job_t job;
    status_e offered;
    logic valid_desc;
    int blocks;
    uci_blk_t blk;
    logic [1:0][UciKMax-1:0] c;
    gen_cons_rsp_t cons;
    payload_t payload;
    int beats;
    int releases;
    logic killed;
    status_e kill_status;
    int accepted;
  } job_rec_t;

  job_rec_t recs[int];
  int inflight[$];
  int plan_a[$];
  int plan_e[$];
  int plan_w[$];
  kind_e plan_kind[$];
  pbch_gen_t plan_pbch[$];

  logic clk;
  logic rst_n;
  int cycle;
  int errors;
  int completed;
  int uci_beats;
  int pdcch_beats;
  int pbch_beats;
  int invalid_jobs;
  int killed_jobs;
  int killed_beats;
  int checked_beats;
  int token_jobs;
  int cut_by_reset;
  int releases;
  int kill_due[$];
  logic [SlotW-1:0] kill_due_slot[$];
  int next_plan;
  int next_id;
  int stall;

  // DUT
  hps_slot_if slot_bus ();
  hps_gen_job_if gen_job ();
  hps_pay_if pay ();
  hps_gen_cons_if cons_gen ();
  hps_cons_if cons_srch ();
  hps_cbits_if cbits ();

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

  // Search-side construction traffic on the second client port
  int   srch_checked;
  int   srch_errors;
  int   srch_flushes;
  int   srch_resets;
  logic srch_done;

  cons_client #(
      .Client (5),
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

  // PAYLOAD MEMORY
  // Eight entries, read data two cycles after the read
  payload_t memory[UciPayloadEntries];
  logic [UciPayloadEntries-1:0] entry_busy;
  int entry_job[UciPayloadEntries];
  logic [UciPayloadWordW-1:0] read_data_q[2];

  always @(posedge clk) begin
    read_data_q[0] <= pay.rd_en ? memory[pay.rd_entry][pay.rd_word] : UciPayloadWordW'({$urandom, $urandom});
    read_data_q[1] <= read_data_q[0];
  end

  assign pay.rd_data = read_data_q[1];

  function automatic int free_entry();
    for (int entry = 0; entry < int'(UciPayloadEntries); entry++) begin
      if (!entry_busy[entry]) begin
        return entry;
      end
    end
    return -1;
  endfunction

  // PLAN
  // Directed sizes first: parity-check bits with and without the weighted one,
  // the segmentation boundaries, odd A, E/2 odd, the largest job, a job ending
  // at the last LLR of the bank and every INVALID rule; then a random mix
  function automatic void plan(input kind_e kind, input int a, input int e, input int w);
    plan_kind.push_back(kind);
    plan_a.push_back(a);
    plan_e.push_back(e);
    plan_w.push_back(w);
    plan_pbch.push_back(random_pbch(int'($urandom_range(2, 0))));
  endfunction

  // A PBCH job as hps_slot passes it on: L_max coded 0 to 2, the SSB index
  // below L_max, kssb clear at L_max 64, and MIB SFN bits never all zero
  function automatic pbch_gen_t random_pbch(input int lmax_code);
    pbch_gen_t pbch;
    pbch.mib = PbchMibW'($urandom);
    pbch.mib[PbchMibW-2-:6] = 6'($urandom_range(63, 1));
    pbch.sfn4 = PbchSfn4W'($urandom);
    pbch.hrf = 1'($urandom);
    pbch.lmax = lmax_e'(lmax_code);
    pbch.ssb = PbchSsbW'($urandom_range(lmax_code == 0 ? 3 : lmax_code == 1 ? 7 : 63, 0));
    pbch.kssb = lmax_code == 2 ? 1'b0 : 1'($urandom);
    pbch.cell_id = PbchCellW'($urandom_range(PbchCellMax, 0));
    return pbch;
  endfunction

  // Every L_max, v and half-frame bit, with both kssb values below L_max 64,
  // the SSB index 63 at L_max 64 and cells 0 and 1,007
  function automatic void plan_pbch_corners();
    pbch_gen_t pbch;
    for (int lmax_code = 0; lmax_code < 3; lmax_code++) begin
      for (int v = 0; v < 4; v++) begin
        for (int hrf = 0; hrf < 2; hrf++) begin
          plan(KindPbch, 0, 0, 0);
          pbch = random_pbch(lmax_code);
          pbch.sfn4[2:1] = 2'(v);
          pbch.hrf = 1'(hrf);
          if (lmax_code == 2) begin
            pbch.ssb = v == 3 ? 6'd63 : pbch.ssb;
          end else begin
            pbch.kssb = 1'(v + hrf);
          end
          pbch.cell_id = v == 0 ? '0 : v == 1 ? PbchCellW'(PbchCellMax) : pbch.cell_id;
          plan_pbch[plan_pbch.size()-1] = pbch;
        end
      end
    end
  endfunction

  initial begin
    int a;
    int e;
    plan(KindUci, 12, 36, 0);
    plan(KindUci, 19, 64, 3);
    plan(KindUci, 13, 208, 9);
    plan(KindUci, 12, 208, 9);
    plan(KindUci, 12, 8192, 0);
    plan(KindUci, 20, 40, 0);
    plan(KindUci, 359, 1088, 100);
    plan(KindUci, 360, 1088, 100);
    plan(KindUci, 361, 1088, 100);
    plan(KindUci, 360, 1086, 100);
    plan(KindUci, 1012, 2048, 0);
    plan(KindUci, 1013, 2048, 0);
    plan(KindUci, 400, 1090, 7);
    plan(KindUci, 1706, 8192, 0);
    plan(KindUci, 1705, 8192, 0);
    plan(KindUci, 1012, 1024, 1792);
    plan(KindUci, 64, 128, 2016);
    plan(KindUci, 11, 100, 0);
    plan(KindUci, 1707, 8192, 0);
    plan(KindUci, 100, 301, 0);
    plan(KindUci, 100, 16, 0);
    plan(KindUci, 100, 8194, 0);
    plan(KindUci, 100, 1000, 1799);
    plan(KindUci, 100, 110, 0);
    plan(KindUci, 12, 20, 0);
    plan(KindUci, 12, 22, 0);
    plan(KindPdcch, 140, 0, 0);
    plan_pbch_corners();
    for (int index = 0; index < int'(RandomJobs); index++) begin
      if ($urandom_range(99, 0) < 35) begin
        plan(KindPdcch, int'($urandom_range(150, 8)), 0, 0);
      end else if ($urandom_range(99, 0) < 20) begin
        plan(KindPbch, 0, 0, 0);
      end else begin
        unique case ($urandom_range(3, 0))
          0: a = int'($urandom_range(19, 12));
          1: a = int'($urandom_range(400, 20));
          2: a = int'($urandom_range(1706, 360));
          default: a = int'($urandom_range(1720, 8));
        endcase
        e = 2 * int'($urandom_range(99, 0) < 50 ? $urandom_range(a / 2 + 300, a / 2) :
                                                  $urandom_range(4096, 9));
        if ($urandom_range(99, 0) < 3) begin
          e = e + 1;
        end
        plan(KindUci, a, e, int'($urandom_range(99, 0) < 90 ? $urandom_range((8192 - e) / 4, 0) :
                                   $urandom_range(2047, 0)));
      end
    end
  end

  // JOB CREATION
  function automatic int create_job(input int id, input kind_e kind, input int a, input int e,
                                    input int w, input int entry, input status_e status,
                                    input pbch_gen_t pbch);
    job_rec_t rec;
    gen_job_t job;
    int al;
    int cce;
    int code;
    job = $bits(gen_job_t)'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                             $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
    job.desc.payload = AMax'({$urandom, $urandom, $urandom, $urandom, $urandom});
    job.desc.slot = SlotW'(id);
    job.desc.kind = kind;
    job.desc.a = UciAW'(a);
    job.meta.seq = SeqW'(id);
    job.meta.status = status;
    rec.offered = status;
    rec.blocks = 1;
    rec.blk = '0;
    rec.c = '0;
    rec.cons = '0;
    rec.payload = '0;
    rec.beats = 0;
    rec.releases = 0;
    rec.killed = 1'b0;
    rec.kill_status = StOk;
    rec.accepted = 0;
    if (kind == KindPbch) begin
      job.desc.pbch = pbch;
      rec.valid_desc = 1'b1;
      tb_bch_cprime(int'(pbch.mib), int'(pbch.sfn4), int'(pbch.hrf), int'(pbch.ssb), int'(pbch.kssb),
                    int'(pbch.lmax), int'(pbch.cell_id));
      for (int index = 0; index < int'(PbchK); index++) begin
        rec.c[0][index] = 1'(tb_bch_c(index));
      end
      // The construction of A 32 at AL 8
      code = tb_gen_encode(PbchA, 8, 0, 0, 0, 0, 0, 0, 0, 0);
      if (code != 0) begin
        $display("dci: model refused A=32 AL=8");
        errors++;
      end
      rec.cons.n_log2 = NLog2W'(tb_gen_n_log2());
      rec.cons.mode = rm_mode_e'(tb_gen_mode());
      for (int position = 0; position < (1 << rec.cons.n_log2); position++) begin
        rec.cons.info[position] = 1'(tb_gen_info(position));
      end
    end else if (kind == KindPdcch) begin
      al  = int'($urandom_range(5, 0));
      cce = int'($urandom_range(76, 0));
      job.desc.al = al_code_t'(al);
      job.desc.cce = CceW'(cce);
      rec.valid_desc = a >= 12 && a <= 140 && al <= 4 && cce + (1 << al) <= 75 &&
          a + 24 <= (108 << al);
      if (rec.valid_desc) begin
        code = tb_gen_encode(
            a, 1 << al, int'(job.desc.rnti), 0, 0, int'(job.desc.payload[31:0]),
            int'(job.desc.payload[63:32]), int'(job.desc.payload[95:64]),
            int'(job.desc.payload[127:96]), int'({20'd0, job.desc.payload[139:128]}));
        if (code != 0) begin
          $display("dci: model refused PDCCH A=%0d AL=%0d", a, 1 << al);
          errors++;
        end
        rec.cons.n_log2 = NLog2W'(tb_gen_n_log2());
        rec.cons.mode = rm_mode_e'(tb_gen_mode());
        for (int index = 0; index < a + 24; index++) begin
          rec.c[0][index] = 1'(tb_gen_c_il(index));
        end
        for (int position = 0; position < (1 << rec.cons.n_log2); position++) begin
          rec.cons.info[position] = 1'(tb_gen_info(position));
        end
      end
    end else begin
      job.desc.e = UciEW'(e);
      job.desc.llr_word = WordAddrW'(w);
      job.desc.pay_entry = UciPayloadIdxW'(entry);
      // Bits above A hold junk that must never reach c
      for (int word = 0; word < int'(UciPayloadWords); word++) begin
        rec.payload[word] = {$urandom, $urandom};
      end
      for (int word = 0; word < int'(StagingWords); word++) begin
        tb_uci_stage(word, int'(rec.payload[word/2][32*(word%2)+:32]));
      end
      code = tb_uci_encode(a, e, w);
      rec.valid_desc = code == 0;
      if (rec.valid_desc) begin
        rec.blocks = tb_uci_blocks();
        rec.blk.two_blocks = rec.blocks == 2;
        rec.blk.filler = tb_uci_filler() != 0;
        rec.blk.long_crc = tb_uci_crc_length() == 11;
        rec.blk.k = UciKW'(tb_uci_k());
        rec.blk.e = UciEW'(tb_uci_e_r());
        rec.cons.n_log2 = NLog2W'(tb_uci_n_log2());
        rec.cons.mode = rm_mode_e'(tb_uci_mode());
        for (int block = 0; block < rec.blocks; block++) begin
          for (int index = 0; index < int'(rec.blk.k); index++) begin
            rec.c[block][index] = 1'(tb_uci_c(block, index));
          end
        end
        for (int position = 0; position < (1 << rec.cons.n_log2); position++) begin
          rec.cons.info[position] = 1'(tb_uci_info(position));
          rec.cons.pc[position] = 1'(tb_uci_pc(position));
        end
      end
    end
    rec.job = job;
    recs[id] = rec;
    return id;
  endfunction

  // SCOREBOARD
  task automatic check_beat();
    int id;
    job_rec_t rec;
    logic expect_last;
    if (inflight.size() == 0) begin
      $display("dci: beat with no job in flight at cycle %0d", cycle);
      errors++;
      return;
    end
    id  = inflight[0];
    rec = recs[id];
    if (cbits.job.meta.seq != rec.job.meta.seq || cbits.job.desc.slot != rec.job.desc.slot) begin
      $display("dci: job %0d beat carries another job at cycle %0d", id, cycle);
      errors++;
    end
    if (cbits.block != (rec.beats == 1)) begin
      $display("dci: job %0d beat %0d has block %0d", id, rec.beats, cbits.block);
      errors++;
    end
    if (rec.job.desc.kind == KindUci) begin
      uci_beats++;
    end else if (rec.job.desc.kind == KindPbch) begin
      pbch_beats++;
    end else begin
      pdcch_beats++;
    end
    // A PBCH job leaves as the PDCCH job of A 32 at AL 8 with RNTI 0
    if (rec.job.desc.kind == KindPbch && (cbits.job.desc.a != UciAW'(PbchA) ||
        cbits.job.desc.al != al_code_t'(PbchAlCode) || cbits.job.desc.rnti != '0 ||
        cbits.job.desc.pbch != rec.job.desc.pbch)) begin
      $display("dci: PBCH job %0d leaves with A %0d, AL code %0d, RNTI %0h", id, cbits.job.desc.a,
               cbits.job.desc.al, cbits.job.desc.rnti);
      errors++;
    end
    if (rec.offered != StOk) begin
      if (cbits.job.meta.status != rec.offered || !cbits.last) begin
        $display("dci: token %0d status %0d last %0d", id, cbits.job.meta.status, cbits.last);
        errors++;
      end
    end else if (rec.killed && cbits.job.meta.status == rec.kill_status) begin
      killed_beats++;
    end else if (!rec.valid_desc) begin
      if (cbits.job.meta.status != StInvalid || !cbits.last) begin
        $display("dci: invalid job %0d A=%0d E=%0d status %0d", id, rec.job.desc.a,
                 rec.job.desc.e, cbits.job.meta.status);
        errors++;
      end
    end else begin
      expect_last = rec.beats == rec.blocks - 1;
      if (cbits.job.meta.status != StOk || cbits.last != expect_last) begin
        $display("dci: job %0d status %0d last %0d, expected OK and %0d", id,
                 cbits.job.meta.status, cbits.last, expect_last);
        errors++;
      end
      checked_beats++;
      if (cbits.cbits != rec.c[rec.beats]) begin
        $display("dci: job %0d %s A=%0d E=%0d block %0d bits mismatch", id,
                 rec.job.desc.kind.name(), rec.job.desc.a, rec.job.desc.e, rec.beats);
        for (int index = 0; index < int'(UciKMax); index++) begin
          if (cbits.cbits[index] != rec.c[rec.beats][index]) begin
            $display("dci:   first difference at c_%0d", index);
            break;
          end
        end
        errors++;
      end
      if (cbits.blk != rec.blk) begin
        $display("dci: job %0d block sizes %p, expected %p", id, cbits.blk, rec.blk);
        errors++;
      end
      if (cbits.cons != rec.cons) begin
        $display("dci: job %0d construction mismatch", id);
        errors++;
      end
    end
    rec.beats++;
    if (rec.offered == StOk && rec.killed && cbits.job.meta.status != StOk &&
        cbits.job.meta.status != rec.kill_status && cbits.job.meta.status != StInvalid) begin
      $display("dci: killed job %0d status %0d", id, cbits.job.meta.status);
      errors++;
    end
    if (rec.offered == StOk && !rec.killed && rec.valid_desc && cbits.job.meta.status != StOk) begin
      $display("dci: job %0d lost its status", id);
      errors++;
    end
    if (rec.killed && cbits.job.meta.status == StOk) begin
      $display("dci: job %0d left OK after its kill", id);
      errors++;
    end
    recs[id] = rec;
    if (cbits.last) begin
      void'(inflight.pop_front());
      completed++;
    end
  endtask

  task automatic take_release();
    int entry;
    int id;
    entry = int'(pay.release_entry);
    if (!entry_busy[entry]) begin
      $display("dci: release of free entry %0d at cycle %0d", entry, cycle);
      errors++;
      return;
    end
    id = entry_job[entry];
    recs[id].releases++;
    releases++;
    if (recs[id].releases != 1 || recs[id].job.desc.kind != KindUci) begin
      $display("dci: job %0d released %0d times", id, recs[id].releases);
      errors++;
    end
    entry_busy[entry] = 1'b0;
  endtask

  // Kills name the slot of a job in hps_dci or on offer; every job has a slot
  // of its own. The offered job that is not taken is marked as hps_slot would.
  task automatic apply_kill(input logic [SlotW-1:0] slot, input status_e status);
    if (gen_job.valid && !gen_job.ready && gen_job.job.desc.slot == slot &&
        gen_job.job.meta.status == StOk) begin
      gen_job.job.meta.status <= status;
      recs[next_id-1].killed = 1'b1;
      recs[next_id-1].kill_status = status;
      killed_jobs++;
    end
    foreach (inflight[index]) begin
      int id;
      id = inflight[index];
      if (recs[id].job.desc.slot == slot && recs[id].offered == StOk && !recs[id].killed) begin
        recs[id].killed = 1'b1;
        recs[id].kill_status = status;
        killed_jobs++;
      end
    end
  endtask

  // DRIVER

  always @(posedge clk) begin
    cycle <= cycle + 1;
    slot_bus.kill <= '0;
    if (!rst_n) begin
      gen_job.valid <= 1'b0;
      cbits.ready <= 1'b0;
    end else begin
      if (cbits.valid && cbits.ready) begin
        check_beat();
      end
      if (pay.release_valid) begin
        take_release();
      end
      if (gen_job.valid && gen_job.ready) begin
        inflight.push_back(next_id - 1);
        recs[next_id-1].accepted = cycle;
        gen_job.valid <= 1'b0;
        if ($urandom_range(99, 0) < 20) begin
          kill_due.push_back(cycle + int'($urandom_range(120, 0)));
          kill_due_slot.push_back(recs[next_id-1].job.desc.slot);
        end
      end
      if (slot_bus.kill.valid) begin
        apply_kill(slot_bus.kill.gen_slot, slot_bus.kill.status);
      end
      // Short gaps and now and then a long stall of hps_enc
      if (stall > 0) begin
        stall <= stall - 1;
        cbits.ready <= 1'b0;
      end else if ($urandom_range(99, 0) < 2) begin
        stall <= int'($urandom_range(60, 10));
        cbits.ready <= 1'b0;
      end else begin
        cbits.ready <= $urandom_range(99, 0) < 70;
      end

      // Next job, when its entry can be had
      if ((!gen_job.valid || gen_job.ready) && next_plan < plan_a.size() &&
          $urandom_range(99, 0) < 30) begin
        int entry;
        status_e status;
        entry = plan_kind[next_plan] == KindUci ? free_entry() : 0;
        if (entry >= 0) begin
          status = $urandom_range(99, 0) < 5 ? ($urandom_range(1, 0) != 0 ? StLate : StInvalid) : StOk;
          void'(create_job(next_id, plan_kind[next_plan], plan_a[next_plan], plan_e[next_plan],
                           plan_w[next_plan], entry, status, plan_pbch[next_plan]));
          if (plan_kind[next_plan] == KindUci) begin
            entry_busy[entry] = 1'b1;
            entry_job[entry] = next_id;
            memory[entry] = recs[next_id].payload;
          end
          if (status != StOk) begin
            token_jobs++;
          end
          gen_job.job <= recs[next_id].job;
          gen_job.valid <= 1'b1;
          // A few kills meet the job while it is offered or as it is accepted
          if ($urandom_range(99, 0) < 4) begin
            kill_due.push_back(cycle + int'($urandom_range(2, 0)));
            kill_due_slot.push_back(recs[next_id].job.desc.slot);
          end
          next_id++;
          next_plan++;
        end
      end

      // Some jobs get a kill within their time in hps_dci
      foreach (kill_due[index]) begin
        if (kill_due[index] <= cycle) begin
          slot_bus.kill.valid <= 1'b1;
          slot_bus.kill.gen_en <= 1'b1;
          slot_bus.kill.status <= $urandom_range(1, 0) != 0 ? StAborted : StOverrun;
          slot_bus.kill.gen_slot <= kill_due_slot[index];
          kill_due.delete(index);
          kill_due_slot.delete(index);
          break;
        end
      end

      // A job that neither ends nor gets a kill is stuck
      if (inflight.size() > 0 && cycle - recs[inflight[0]].accepted > int'(StuckCycles)) begin
        $fatal(1, "dci: FAIL, job %0d (%s A=%0d E=%0d) stuck for %0d cycles", inflight[0],
               recs[inflight[0]].job.desc.kind.name(), recs[inflight[0]].job.desc.a,
               recs[inflight[0]].job.desc.e, StuckCycles);
      end
    end
  end

  // RESETS
  // Two resets land in mid-traffic. Jobs in flight are lost and every entry is free.
  initial begin
    cycle = 0;
    errors = 0;
    completed = 0;
    uci_beats = 0;
    pdcch_beats = 0;
    pbch_beats = 0;
    invalid_jobs = 0;
    killed_jobs = 0;
    killed_beats = 0;
    checked_beats = 0;
    token_jobs = 0;
    cut_by_reset = 0;
    releases = 0;
    next_plan = 0;
    next_id = 1;
    stall = 0;
    entry_busy = '0;
    gen_job.valid = 1'b0;
    gen_job.job = '0;
    cbits.ready = 1'b0;
    slot_bus.kill = '0;
    slot_bus.slot_start = 1'b0;
    slot_bus.slot_loaded = 1'b1;
    slot_bus.slot = '0;
    slot_bus.fill_bank = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int index = 1; index <= 2; index++) begin
      wait (next_plan == index * plan_a.size() / 3);
      repeat ($urandom_range(60, 0)) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      cut_by_reset += inflight.size();
      foreach (inflight[position]) begin
        recs[inflight[position]].releases = -1;
      end
      if (gen_job.valid) begin
        recs[next_id-1].releases = -1;
        cut_by_reset++;
      end
      inflight.delete();
      kill_due.delete();
      kill_due_slot.delete();
      entry_busy = '0;
      repeat (3 + $urandom_range(3, 0)) @(posedge clk);
      rst_n <= 1'b1;
    end
  end

  // END OF TEST
  initial begin
    int missing;
    int assertion_failures;
    // Checked between edges, where the driver's updates have all landed
    do begin
      @(negedge clk);
    end while (!(next_plan == plan_a.size() && inflight.size() == 0 && !gen_job.valid && srch_done) &&
               cycle < TimeoutCycles);
    repeat (4) @(posedge clk);
    missing = 0;
    foreach (recs[id]) begin
      if (recs[id].job.desc.kind == KindUci && recs[id].releases == 0) begin
        $display("dci: job %0d never released entry %0d", id, recs[id].job.desc.pay_entry);
        missing++;
      end
    end
    assertion_failures = u_dci.u_dci_chk.failures + u_cons.u_cons_chk.failures;
    $display("dci: %0d jobs, %0d UCI, %0d PBCH and %0d PDCCH beats, %0d releases, %0d tokens, %0d killed jobs with %0d killed beats",
             completed, uci_beats, pbch_beats, pdcch_beats, releases, token_jobs, killed_jobs,
             killed_beats);
    $display("dci: %0d beats checked, %0d jobs cut by reset, %0d search constructions checked, %0d cycles",
             checked_beats, cut_by_reset, srch_checked, cycle);
    if (cycle >= TimeoutCycles) begin
      $fatal(1, "dci: FAIL, timeout with %0d of %0d jobs offered", next_plan, plan_a.size());
    end
    if (errors != 0 || missing != 0 || srch_errors != 0 || assertion_failures != 0 ||
        completed + cut_by_reset != next_id - 1) begin
      $fatal(1, "dci: FAIL, %0d mismatches, %0d missing releases, %0d search errors, %0d assertion failures",
             errors, missing, srch_errors, assertion_failures);
    end
    $display("dci: PASS");
    $finish;
  end

endmodule

bind hps_dci hps_dci_chk u_dci_chk (.*);
bind hps_cons hps_cons_chk u_cons_chk (.*);
