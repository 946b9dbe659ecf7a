// Unit testbench of hps_slot with hps_regs, against a queue model written from the Interface note.
module tb;
  import hps_pkg::*;
  import regs_tb_pkg::*;
  import slot_tb_pkg::*;

  localparam int unsigned StrobeGap = 64;
  localparam int unsigned DispatchBound = 12;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;
  logic slot_strobe;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [ApbDataW/8-1:0] pstrb;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  hps_slot_if slot_bus ();
  hps_host_if host ();
  hps_cfg_if cfg_gen ();
  hps_cfg_if cfg_srch ();
  hps_stop_if stop_bus ();
  hps_csr_if csr ();
  hps_gen_job_if gen_job ();
  hps_srch_job_if srch_job ();
  hps_rpt_if gen_rpt ();
  hps_rpt_if srch_rpt ();
  hps_rpt_if rpt_out ();
  hps_pay_if pay ();

  hps_regs u_regs (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot_strobe(slot_strobe),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (3'b000),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .irq        (irq),
      .slot_bus   (slot_bus.sink),
      .host       (host.regs),
      .cfg_gen    (cfg_gen.bank),
      .cfg_srch   (cfg_srch.bank),
      .stop_bank  (stop_bus.bank),
      .csr        (csr.regs)
  );

  // the threshold read belongs to the search side and is idle here
  assign stop_bus.parity = 1'b0;
  assign stop_bus.al = '0;
  assign stop_bus.k_bin = '0;

  hps_slot u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot_strobe(slot_strobe),
      .host       (host.slot),
      .cfg_gen    (cfg_gen.reader),
      .cfg_srch   (cfg_srch.reader),
      .pay        (pay.store),
      .slot_bus   (slot_bus.source),
      .gen_job    (gen_job.source),
      .srch_job   (srch_job.source),
      .gen_rpt    (gen_rpt.sink),
      .srch_rpt   (srch_rpt.sink),
      .rpt_out    (rpt_out.source)
  );

  assign csr.llr_drop = 1'b0;

  // TESTBENCH STATE
  slot_model model = new();
  int unsigned errors = 0;
  int unsigned checks = 0;
  longint unsigned last_done = 0;
  logic last_err = 1'b0;
  logic [ApbDataW-1:0] last_rdata = '0;
  int unsigned sink_ready_pct[2] = '{100, 100};
  int unsigned out_ready_pct = 100;
  int unsigned report_delay_max = 20;
  logic gen_ready;
  logic srch_ready;
  logic out_ready;

  assign gen_job.ready  = gen_ready;
  assign srch_job.ready = srch_ready;
  assign rpt_out.ready  = out_ready;

  function automatic void fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic void expect_eq(input string what, input logic [1023:0] seen,
                                    input logic [1023:0] want);
    checks++;
    if (seen !== want) begin
      fail($sformatf("%s: seen 0x%0h, expected 0x%0h", what, seen, want));
    end
  endfunction

  // PAYLOAD READER STUB
  // Reads the entry of every dispatched UCI job with OK status word by word,
  // as hps_dci does, and releases the entry of every UCI job or token.
  typedef struct {
    logic [UciPayloadIdxW-1:0] entry;
    logic read;
  } pay_job_t;

  typedef struct {
    longint unsigned due;
    logic [UciPayloadIdxW-1:0] entry;
    logic [UciPayloadWordIdxW-1:0] word;
  } pay_read_t;

  pay_job_t pay_jobs[$];
  pay_read_t pay_reads[$];
  logic [UciPayloadBits-1:0] entry_payload[UciPayloadEntries];
  int unsigned pay_next_word;
  int unsigned pay_ready_pct = 70;
  int unsigned uci_pushed = 0;
  int unsigned uci_refused = 0;
  int unsigned pay_words_checked = 0;
  int unsigned pay_releases = 0;
  int unsigned copy_waits = 0;

  always @(negedge clk) begin
    pay.rd_en = 1'b0;
    pay.rd_entry = 'x;
    pay.rd_word = 'x;
    pay.release_valid = 1'b0;
    pay.release_entry = 'x;
    if (!rst_n) begin
      pay_jobs.delete();
      pay_next_word = 0;
    end else if (pay_jobs.size() != 0 && $urandom_range(1, 100) <= pay_ready_pct) begin
      if (pay_jobs[0].read && pay_next_word < UciPayloadWords) begin
        pay.rd_en = 1'b1;
        pay.rd_entry = pay_jobs[0].entry;
        pay.rd_word = UciPayloadWordIdxW'(pay_next_word);
        pay_next_word++;
      end else begin
        pay.release_valid = 1'b1;
        pay.release_entry = pay_jobs[0].entry;
        void'(pay_jobs.pop_front());
        pay_next_word = 0;
      end
    end
  end

  // DOWNSTREAM STUB
  // Holds each dispatched job like a pipeline stage, applies kills to it until
  // its report header is offered, and then sends the report.
  typedef struct {
    status_e status;
    logic [SlotW-1:0] tag;
    job_meta_t meta;
    logic [UeW-1:0] ue;
    longint unsigned due;
  } held_t;

  typedef logic [RptW:0] beat_t;  // last, data
  typedef beat_t packet_t[$];

  held_t held[2][$];
  beat_t src_beats[2][$];
  packet_t sent[2][$];
  packet_t out_packet;
  logic src_valid[2];
  beat_t src_beat[2];
  int unsigned reports_out[2];
  int unsigned overrun_reports;
  int unsigned dispatched[2];
  logic in_packet[2];
  int last_served;
  int unsigned eligible_wait[2];
  int unsigned status_seen[2][8];
  int unsigned pbch_seen[8];
  int unsigned kept_in_ring[2];  // ended jobs still in the ring when their slot begins

  assign gen_rpt.valid  = src_valid[0];
  assign gen_rpt.data   = src_beat[0][RptW-1:0];
  assign gen_rpt.last   = src_beat[0][RptW];
  assign srch_rpt.valid = src_valid[1];
  assign srch_rpt.data  = src_beat[1][RptW-1:0];
  assign srch_rpt.last  = src_beat[1][RptW];

  function automatic status_e with_kill(input status_e status, input int unsigned queue,
                                        input logic [SlotW-1:0] tag);
    kill_t kill;
    kill = slot_bus.kill;
    if (!kill.valid || status != StOk) return status;
    if (queue == 0 && kill.gen_en && kill.gen_slot == tag) return kill.status;
    if (queue == 1 && kill.srch_en && kill.srch_slot == tag) return kill.status;
    return status;
  endfunction

  function automatic packet_t build_report(input int unsigned queue, input held_t job);
    packet_t packet;
    rpt_header_t header;
    rpt_gen_t gen_beat;
    int unsigned hits;
    header = '0;
    header.status = job.status;
    header.is_search = 1'(queue);
    header.seq = job.meta.seq;
    header.slot = job.tag;
    header.ue = job.ue;
    header.epoch = job.meta.epoch;
    hits = (queue == 1 && job.status == StOk) ? $urandom_range(0, 2) : 0;
    header.hit_count = 9'(hits);
    if (queue == 0) begin
      gen_beat = '0;
      gen_beat.symbols = 16'($urandom());
      gen_beat.rnti = 16'($urandom());
      packet.push_back({1'b0, header});
      packet.push_back({1'b1, 64'(gen_beat)});
    end else begin
      packet.push_back({hits == 0, header});
      for (int unsigned beat = 0; beat < 4 * hits; beat++) begin
        packet.push_back({beat == 4 * hits - 1, 32'($urandom()), 32'($urandom())});
      end
    end
    return packet;
  endfunction

  // Dispatch check against the model head
  function automatic void take_job(input int unsigned queue, input job_meta_t meta,
                                   input logic [DescBits-1:0] desc, input logic [SlotW-1:0] tag,
                                   input logic [UeW-1:0] ue);
    job_entry want;
    status_e seen;
    held_t job;
    bit invalid_now;
    ue_cfg_t want_cfg;
    seen = with_kill(meta.status, queue, tag);
    if (model.queued[queue].size() == 0) begin
      fail($sformatf("queue %0d dispatched seq %0d with nothing queued", queue, meta.seq));
      return;
    end
    if (!model.head_eligible(queue)) begin
      fail($sformatf(
           "queue %0d dispatched seq %0d (tag %0d) before its window, slot %0d",
           queue,
           meta.seq,
           tag,
           model.slot
           ));
    end
    want = model.queued[queue].pop_front();
    expect_eq($sformatf("queue %0d seq", queue), meta.seq, want.seq);
    expect_eq($sformatf("queue %0d descriptor", queue), desc, want.desc);

    // A job whose UE is invalid in its epoch, or a PBCH job whose fields fail
    // their checks, turns INVALID at dispatch, unless a kill of the same
    // moment got there first. A PBCH job reads no UE record.
    invalid_now = want.no_ue ? want.fields_invalid : !model.regs.cfg(want.epoch[0], want.ue).valid;
    if (want.status == StOk && invalid_now) begin
      want.status = StInvalid;
    end else if (want.status inside {StAborted, StOverrun} && seen == StInvalid && invalid_now) begin
      want.status = StInvalid;
    end
    expect_eq($sformatf("queue %0d seq %0d status", queue, meta.seq), seen, want.status);

    checks++;
    if (meta.epoch != want.epoch)
      fail($sformatf(
           "queue %0d seq %0d epoch %0d, expected %0d", queue, meta.seq, meta.epoch, want.epoch));
    want_cfg = want.no_ue ? '0 : model.regs.cfg(want.epoch[0], want.ue);
    if (want.status == StOk || want.status == StInvalid) begin
      expect_eq($sformatf("queue %0d seq %0d snapshot", queue, meta.seq), meta.cfg, want_cfg);
    end
    status_seen[queue][seen]++;
    if (want.no_ue && queue == 0) pbch_seen[seen]++;
    if (want.uci) begin
      pay_jobs.push_back('{entry: want.entry, read: seen == StOk || $urandom_range(0, 1) == 0});
    end
    job.status = seen;
    job.tag = tag;
    job.meta = meta;
    job.ue = ue;
    job.due = cycle + $urandom_range(0, report_delay_max);
    held[queue].push_back(job);
    dispatched[queue]++;
  endfunction

  // The ring holds the last jobs of the model queue, behind those in the
  // dispatch stages. Called after the model has begun the new slot.
  function automatic void count_kept(input logic [15:0] new_slot);
    int ring_first;
    job_entry job;
    for (int queue = 0; queue < 2; queue++) begin
      ring_first = model.queued[queue].size() -
          (queue == 0 ? int'(host.gen_count) : int'(host.srch_count));
      for (int index = ring_first; index < model.queued[queue].size(); index++) begin
        job = model.queued[queue][index];
        if (job.tag == new_slot && job.status != StOk && job.epoch != model.epoch_cur) begin
          kept_in_ring[queue]++;
        end
      end
    end
  endfunction

  // MONITOR
  logic [1:0] hold_model = '0;
  logic apb_taken = 1'b0;
  logic apb_want_err = 1'b0;
  logic [ApbDataW-1:0] apb_want_rdata = '0;
  regs_ctx_t apb_ctx;
  logic kill_expected = 1'b0;
  logic reset_seen = 1'b0;
  kill_t kill_want;

  always @(posedge clk) begin
    regs_ctx_t ctx;
    bit [15:0] new_slot;
    bit begins;
    packet_t want_packet;
    rpt_header_t header;
    job_entry job;
    bit pay_free_now;
    bit copy_busy_now;

    if (!rst_n) begin
      model.reset();
      for (int queue = 0; queue < 2; queue++) begin
        held[queue].delete();
        sent[queue].delete();
        in_packet[queue] = 1'b0;
        eligible_wait[queue] = 0;
      end
      out_packet.delete();
      pay_reads.delete();
      reports_out = '{0, 0};
      dispatched = '{0, 0};
      overrun_reports = 0;
      last_served = 1;
      hold_model <= '0;
      apb_taken = 1'b0;
      kill_expected <= 1'b0;
      // pready and the valids are flops, low from the second reset cycle on
      if (reset_seen) begin
        expect_eq("pready in reset", pready, 1'b0);
        expect_eq("gen valid in reset", gen_job.valid, 1'b0);
        expect_eq("srch valid in reset", srch_job.valid, 1'b0);
        expect_eq("report valid in reset", rpt_out.valid, 1'b0);
      end
      reset_seen = 1'b1;
    end else begin
      reset_seen = 1'b0;

      // Payload entries and copy
      pay_free_now = model.pay_free();
      copy_busy_now = model.copy_left != 0;
      expect_eq("pay free", host.pay_free, pay_free_now);
      expect_eq("pay busy", host.pay_busy, copy_busy_now);
      if (copy_busy_now) model.copy_left--;
      while (pay_reads.size() != 0 && pay_reads[0].due == cycle) begin
        pay_read_t read;
        read = pay_reads.pop_front();
        expect_eq($sformatf("payload entry %0d word %0d", read.entry, read.word), pay.rd_data,
                  entry_payload[read.entry][UciPayloadWordW*read.word+:UciPayloadWordW]);
        pay_words_checked++;
      end
      if (pay.rd_en) begin
        pay_reads.push_back('{due: cycle + 2, entry: pay.rd_entry, word: pay.rd_word});
      end

      // Dispatches
      if (gen_job.valid && gen_job.ready) begin
        take_job(0, gen_job.job.meta, DescBits'(gen_job.job.desc), gen_job.job.desc.slot,
                 gen_job.job.desc.ue);
      end
      if (srch_job.valid && srch_job.ready) begin
        take_job(1, srch_job.job.meta, DescBits'(srch_job.job.desc), srch_job.job.desc.slot,
                 srch_job.job.desc.ue);
      end

      // Prompt dispatch of an eligible head
      for (int queue = 0; queue < 2; queue++) begin
        if (queue == 0 ? (gen_job.valid && gen_job.ready) : (srch_job.valid && srch_job.ready)) begin
          eligible_wait[queue] = 0;
        end else if (queue == 0 && copy_busy_now) begin
          eligible_wait[queue] = 0;
        end else if (model.head_eligible(queue) && (queue == 0 ? gen_ready : srch_ready)) begin
          eligible_wait[queue]++;
          if (eligible_wait[queue] > DispatchBound) begin
            fail($sformatf(
                 "queue %0d head eligible for %0d cycles: seq %0d tag %0d status %s, slot %0d",
                 queue,
                 eligible_wait[queue],
                 model.queued[queue][0].seq,
                 model.queued[queue][0].tag,
                 model.queued[queue][0].status.name(),
                 model.slot
                 ));
`ifndef HPS_GATE_LEVEL
            if (queue == 1)
              $display(
                  "  dut: count %0d rd %0d valid %0d open %0d status %0d tag %0d read %0d out %0d hold %0d win %0d",
                  u_dut.u_srch_queue.count,
                  u_dut.u_srch_queue.rd_ptr,
                  u_dut.u_srch_queue.entry_valid[u_dut.u_srch_queue.rd_ptr],
                  u_dut.u_srch_queue.entry_open[u_dut.u_srch_queue.rd_ptr],
                  u_dut.u_srch_queue.entry_status[u_dut.u_srch_queue.rd_ptr],
                  u_dut.u_srch_queue.entry_tag[u_dut.u_srch_queue.rd_ptr],
                  u_dut.u_srch_queue.read_valid,
                  u_dut.u_srch_queue.out_valid,
                  u_dut.issue_hold,
                  u_dut.prev_slot
              );
`endif
            eligible_wait[queue] = 0;
          end
        end else begin
          eligible_wait[queue] = 0;
        end
      end

      // Kill broadcast
      expect_eq("kill valid", slot_bus.kill.valid, kill_expected);
      if (kill_expected) begin
        expect_eq("kill", slot_bus.kill, kill_want);
      end
      if (slot_bus.kill.valid) begin
        for (int queue = 0; queue < 2; queue++) begin
          foreach (held[queue][index]) begin
            held[queue][index].status =
                with_kill(held[queue][index].status, queue, held[queue][index].tag);
          end
        end
      end
      kill_expected <= 1'b0;

      // APB
      ctx = '0;
      ctx.gen_count = 7'(model.queued[0].size());
      ctx.srch_count = 7'(model.queued[1].size());
      ctx.gen_seq = 8'(model.pushes[0]);
      ctx.srch_seq = 8'(model.pushes[1]);
      ctx.slot = model.slot;
      ctx.loaded = model.loaded;
      ctx.pay_free = pay_free_now;
      // An access is taken in its first access cycle outside the strobe hold,
      // judged there, and completes in the next cycle
      expect_eq("pready", pready, apb_taken);
      if (pready) begin
        last_done = cycle;
        last_err  = pslverr;
        expect_eq($sformatf("pslverr (addr 0x%0h)", paddr), pslverr, apb_want_err);
        if (!pwrite) begin
          last_rdata = prdata;
          if (paddr == RegStatus) begin
            checks++;
            if (prdata[6:0] > apb_ctx.gen_count || prdata[6:0] + 2 < apb_ctx.gen_count ||
                prdata[14:8] > apb_ctx.srch_count || prdata[14:8] + 2 < apb_ctx.srch_count) begin
              fail($sformatf(
                   "STATUS counts %0d %0d, queued %0d %0d",
                   prdata[6:0],
                   prdata[14:8],
                   apb_ctx.gen_count,
                   apb_ctx.srch_count
                   ));
            end
            expect_eq("STATUS flags", prdata[31:15], apb_want_rdata >> 15);
          end else begin
            expect_eq($sformatf("prdata (addr 0x%0h)", paddr), prdata, apb_want_rdata);
          end
        end
      end
      apb_taken = psel && penable && !pready && !(slot_strobe || hold_model != 0);
      if (apb_taken && pwrite && copy_busy_now &&
          (regs_model::in_payload(paddr) || (paddr == RegGenPush && model.regs.gen_uci()))) begin
        apb_taken = 1'b0;
        copy_waits++;
      end
      if (apb_taken) begin
        apb_ctx = ctx;
        apb_want_err = model.regs.error(paddr, pwrite, ctx);
        apb_want_rdata = model.regs.read(paddr, ctx);
        if (pwrite && apb_want_err && paddr == RegGenPush && model.regs.gen_uci()) begin
          uci_refused++;
        end
        if (pwrite && !apb_want_err && paddr == RegGenPush) begin
          gen_desc_t desc;
          desc = model.regs.gen_desc();
          if (model.regs.gen_uci()) begin
            desc.pay_entry = UciPayloadIdxW'(model.take_entry());
            entry_payload[desc.pay_entry] = model.regs.payload();
            uci_pushed++;
          end
          job = model.push(0, DescBits'(desc), desc.slot, desc.ue);
          job.uci = model.regs.gen_uci();
          job.entry = desc.pay_entry;
          job.no_ue = desc.kind == KindPbch;
          job.fields_invalid = job.no_ue && slot_model::pbch_gen_invalid(desc);
          model.regs.events(1'b0, 1'b0, job.status == StLate);
        end
        if (pwrite && !apb_want_err && paddr == RegSrchPush) begin
          job = model.push(
            1,
            DescBits'(model.regs.srch_desc()),
            model.regs.srch_desc().slot,
            model.regs.srch_desc().ue
          );
          model.regs.events(1'b0, 1'b0, job.status == StLate);
        end
        if (pwrite && paddr == RegAbort) begin
          model.abort(pwdata[SlotW-1:0]);
          kill_expected <= 1'b1;
          kill_want <= '{
              valid: 1'b1,
              status: StAborted,
              gen_en: 1'b1,
              gen_slot: pwdata[SlotW-1:0],
              srch_en: 1'b1,
              srch_slot: pwdata[SlotW-1:0]
          };
        end
        model.regs.access(paddr, pwrite, pwdata, pstrb, ctx);
      end
      expect_eq("irq", irq, |(model.regs.irq_status & model.regs.irq_enable));

      // A release frees its entry after the push of the same cycle has taken one
      if (pay.release_valid) begin
        if (!model.pay_held[pay.release_entry]) begin
          fail($sformatf("stub released free payload entry %0d", pay.release_entry));
        end
        model.pay_held[pay.release_entry] = 1'b0;
        pay_releases++;
      end

      // Merge input: round robin at packet starts
      for (int queue = 0; queue < 2; queue++) begin
        if (queue == 0 ? (gen_rpt.valid && gen_rpt.ready) : (srch_rpt.valid && srch_rpt.ready)) begin
          if (!in_packet[queue]) begin
            if ((queue == 0 ? srch_rpt.valid : gen_rpt.valid) && last_served == queue) begin
              fail($sformatf("merge served source %0d twice while the other waited", queue));
            end
            last_served = queue;
          end
          in_packet[queue] = !src_beat[queue][RptW];
          void'(src_beats[queue].pop_front());
        end
      end

      // Merged output
      if (rpt_out.valid && rpt_out.ready) begin
        if (out_packet.size() == 0) begin
          header = rpt_out.data;
          if (header.status == StOverrun) begin
            overrun_reports++;
            model.regs.events(1'b0, 1'b1, 1'b0);
          end
        end
        out_packet.push_back({rpt_out.last, rpt_out.data});
        if (rpt_out.last) begin
          header = out_packet[0][RptW-1:0];
          if (sent[header.is_search].size() == 0) begin
            fail("report out with none sent");
          end else begin
            want_packet = sent[header.is_search].pop_front();
            checks++;
            if (want_packet != out_packet) begin
              fail($sformatf(
                   "report of queue %0d seq %0d differs from the one sent",
                   header.is_search,
                   header.seq
                   ));
            end
          end
          reports_out[header.is_search]++;
          out_packet.delete();
        end
      end

      // Strobe
      if (slot_strobe) begin
        begins = model.strobe(new_slot);
        if (begins) begin
          count_kept(new_slot);
          kill_expected <= 1'b1;
          kill_want <= '{
              valid: 1'b1,
              status: StOverrun,
              gen_en: 1'b1,
              gen_slot: new_slot - 16'd1,
              srch_en: 1'b1,
              srch_slot: new_slot - 16'd2
          };
        end
      end
      hold_model <= slot_strobe ? 2'd3 : (hold_model != 0 ? hold_model - 1'b1 : 2'd0);

      if (hold_model == 0 && !slot_strobe) begin
        expect_eq("slot loaded", slot_bus.slot_loaded, model.loaded);
        expect_eq("slot", slot_bus.slot, model.slot);
        expect_eq("epoch", host.epoch, model.regs.epoch);
      end
    end
  end

  // SOURCES AND SINKS
  always @(negedge clk) begin
    if (!rst_n) begin
      for (int queue = 0; queue < 2; queue++) begin
        src_valid[queue] = 1'b0;
        src_beats[queue].delete();
      end
      gen_ready  = 1'b0;
      srch_ready = 1'b0;
      out_ready  = 1'b0;
    end else begin
      gen_ready  = $urandom_range(1, 100) <= sink_ready_pct[0];
      srch_ready = $urandom_range(1, 100) <= sink_ready_pct[1];
      out_ready  = $urandom_range(1, 100) <= out_ready_pct;
      for (int queue = 0; queue < 2; queue++) begin
        // Next report once the previous one has been sent
        if (src_beats[queue].size() == 0 && held[queue].size() != 0 && held[queue][0].due <= cycle) begin
          held_t   job;
          packet_t packet;
          job = held[queue].pop_front();
          packet = build_report(queue, job);
          foreach (packet[beat]) src_beats[queue].push_back(packet[beat]);
          sent[queue].push_back(packet);
        end
        if (src_beats[queue].size() != 0 && (src_valid[queue] ? 1'b1 : $urandom_range(
                0, 3
            ) != 0)) begin
          src_valid[queue] = 1'b1;
          src_beat[queue]  = src_beats[queue][0];
        end else begin
          src_valid[queue] = 1'b0;
          src_beat[queue]  = 'x;
        end
      end
    end
  end

  // DRIVERS
  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic apb(input logic write, input logic [ApbAddrW-1:0] addr,
                     input logic [ApbDataW-1:0] data = '0, input logic [3:0] strb = 4'hF);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    @(negedge clk);
    penable = 1'b1;
    do begin
      @(posedge clk);
    end while (!(pready && rst_n) && rst_n);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data);
    apb(1'b1, addr, data);
  endtask

  task automatic rd(input logic [ApbAddrW-1:0] addr);
    apb(1'b0, addr);
  endtask

  longint unsigned last_strobe = 0;

  task automatic strobe();
    @(negedge clk);
    while (last_strobe != 0 && cycle - last_strobe < StrobeGap + 1) @(negedge clk);
    slot_strobe = 1'b1;
    last_strobe = cycle;
    @(negedge clk);
    slot_strobe = 1'b0;
  endtask

  // Access whose access phase meets the strobe `offset` cycles after it starts
  task automatic access_at_strobe(input int unsigned offset, input logic [ApbAddrW-1:0] addr,
                                  input logic [31:0] data);
    longint unsigned strobe_cycle;
    while (last_strobe != 0 && cycle - last_strobe < StrobeGap + 8) @(negedge clk);
    fork
      apb(1'b1, addr, data);
      begin
        repeat (2 + offset) @(negedge clk);
        slot_strobe  = 1'b1;
        strobe_cycle = cycle;
        last_strobe  = cycle;
        @(negedge clk);
        slot_strobe = 1'b0;
      end
    join
    // A registered pready can rise in the strobe cycle, for an access taken
    // before it, but never in the StrobeHoldCycles cycles after it
    if (last_done > strobe_cycle && last_done <= strobe_cycle + StrobeHoldCycles) begin
      fail($sformatf("access completed %0d cycles after the strobe", last_done - strobe_cycle));
    end
  endtask

  task automatic cfg_ue(input int unsigned ue, input logic valid);
    wr(RegShadowUe + ApbAddrW'(UeStride * ue), {6'd0, 10'(300 + ue), 8'h00, 4'hF, 3'd0, valid});
    wr(RegShadowUe + ApbAddrW'(UeStride * ue + 4), 32'h0000_4E00 + ue);
    wr(RegShadowUe + ApbAddrW'(UeStride * ue + 8), 32'hFFFE_4E21 + ue);
    wr(RegShadowUe + ApbAddrW'(UeStride * ue + 16), 32'h0000_2739);
  endtask

  task automatic commit(input logic [15:0] target);
    wr(RegCommit, {16'd0, target});
  endtask

  task automatic stage_gen(input logic [15:0] tag, input logic [2:0] ue);
    for (int word = 0; word < 5; word++) wr(RegGenDesc + ApbAddrW'(4 * word), $urandom());
    wr(RegGenDesc + 12'h014, {8'd0, 8'(12 + $urandom_range(0, 128)), tag});
    wr(RegGenDesc + 12'h018, {
       3'd0, 7'($urandom_range(0, 74)), 3'($urandom_range(0, 4)), ue, 16'($urandom())});
    wr(RegGenDesc + 12'h01C, {13'd0, 3'($urandom()), 16'($urandom())});
  endtask

  task automatic stage_srch(input logic [15:0] tag, input logic [2:0] ue);
    wr(RegSrchDesc, {13'd0, ue, tag});
    wr(RegSrchDesc + 12'h004, $urandom());
    for (int word = 2; word < 12; word++) wr(RegSrchDesc + ApbAddrW'(4 * word), $urandom());
  endtask

  // Rewrites the given number of random payload words, all of them for 54
  task automatic stage_uci(input logic [15:0] tag, input logic [2:0] ue, input int unsigned words);
    for (int unsigned count = 0; count < words; count++) begin
      wr(RegUciPayload + ApbAddrW'(4 * (words >= UciPayloadRegs ? count : $urandom_range(0, 53))),
         $urandom());
    end
    wr(RegGenDesc + 12'h014, {5'd0, 11'(12 + $urandom_range(0, 1694)), tag});
    wr(RegGenDesc + 12'h018, {2'd0, 11'($urandom()), ue, 2'd0, 14'($urandom())});
    wr(RegGenDesc + 12'h01C, {1'b1, 12'd0, 3'($urandom()), 16'($urandom())});
  endtask

  task automatic push_uci(input logic [15:0] tag, input logic [2:0] ue = 0,
                          input int unsigned words = UciPayloadRegs);
    stage_uci(tag, ue, words);
    wr(RegGenPush, 0);
  endtask

  // PBCH generate job, drawn valid, or broken by one of its INVALID rules.
  // The UE bits of word 6 are set, and a PBCH job must not read that UE.
  task automatic stage_pbch(input logic [15:0] tag, input logic bad);
    logic [1:0] lmax;
    logic [5:0] ssb;
    logic kssb;
    logic [9:0] cell_id;
    logic [10:0] llr_word;
    lmax = 2'($urandom_range(0, 2));
    ssb = 6'($urandom_range(0, lmax == 2'd0 ? 3 : lmax == 2'd1 ? 7 : 63));
    kssb = lmax == 2'd2 ? 1'b0 : 1'($urandom());
    cell_id = 10'($urandom_range(0, 1007));
    llr_word = 11'($urandom_range(0, 1832));
    if (bad) begin
      unique case ($urandom_range(0, 4))
        0: cell_id = 10'($urandom_range(1008, 1023));
        1: lmax = 2'd3;
        2: begin
          lmax = 2'($urandom_range(0, 1));
          ssb  = 6'($urandom_range(lmax == 2'd0 ? 4 : 8, 63));
        end
        3: begin
          lmax = 2'd2;
          kssb = 1'b1;
        end
        default: llr_word = 11'($urandom_range(1833, 2047));
      endcase
    end
    wr(RegGenDesc, $urandom());
    wr(RegGenDesc + 12'h014, {2'($urandom()), lmax, kssb, ssb, 1'($urandom()), 4'($urandom()), tag});
    wr(RegGenDesc + 12'h018, {2'($urandom()), llr_word, 9'h1FF, cell_id});
    wr(RegGenDesc + 12'h01C, {2'b01, 11'($urandom()), 3'($urandom()), 16'($urandom())});
  endtask

  task automatic push_pbch(input logic [15:0] tag, input logic bad = 1'b0);
    stage_pbch(tag, bad);
    wr(RegGenPush, 0);
  endtask

  // One PBCH generate job with exactly these fields
  task automatic push_pbch_fields(input logic [15:0] tag, input logic [1:0] lmax,
                                  input logic [5:0] ssb, input logic kssb,
                                  input logic [9:0] cell_id, input logic [10:0] llr_word);
    wr(RegGenDesc + 12'h014, {2'b11, lmax, kssb, ssb, 1'b1, 4'hF, tag});
    wr(RegGenDesc + 12'h018, {2'b11, llr_word, 9'h1FF, cell_id});
    wr(RegGenDesc + 12'h01C, {2'b01, 11'h7FF, 3'b111, 16'h0123});
    wr(RegGenPush, 0);
    if (last_err) fail("pslverr on a PBCH generate push");
  endtask

  task automatic push_gen(input logic [15:0] tag, input logic [2:0] ue = 0);
    stage_gen(tag, ue);
    wr(RegGenPush, 0);
  endtask

  task automatic push_srch(input logic [15:0] tag, input logic [2:0] ue = 0);
    stage_srch(tag, ue);
    wr(RegSrchPush, 0);
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    last_strobe = 0;
  endtask

  task automatic drain();
    bit [15:0] far[$];
    sink_ready_pct = '{100, 100};
    out_ready_pct  = 100;
    // Jobs left far ahead of the slot by a reset in traffic are aborted
    for (int queue = 0; queue < 2; queue++) begin
      foreach (model.queued[queue][index]) begin
        if (!slot_model::earlier(model.queued[queue][index].tag, model.slot + 16'd4)) begin
          far.push_back(model.queued[queue][index].tag);
        end
      end
    end
    far = far.unique();
    foreach (far[index]) wr(RegAbort, {16'd0, far[index]});
    // Strobes close every window, so every job ends
    repeat (3) begin
      idle(40);
      strobe();
    end
    idle(200);
    if (model.queued[0].size() != 0 || model.queued[1].size() != 0) begin
      fail($sformatf(
           "%0d generate and %0d search jobs never dispatched",
           model.queued[0].size(),
           model.queued[1].size()
           ));
      for (int queue = 0; queue < 2; queue++) begin
        if (model.queued[queue].size() != 0) begin
          $display("  queue %0d head seq %0d tag %0d status %s, slot %0d", queue,
                   model.queued[queue][0].seq, model.queued[queue][0].tag,
                   model.queued[queue][0].status.name(), model.slot);
        end
      end
    end
    for (int queue = 0; queue < 2; queue++) begin
      if (reports_out[queue] != model.pushes[queue]) begin
        fail($sformatf(
             "queue %0d: %0d pushes, %0d reports", queue, model.pushes[queue], reports_out[queue]));
      end
    end
  endtask

  task automatic clear_counts();
    reports_out = '{0, 0};
    dispatched  = '{0, 0};
  endtask

  // SCENARIOS
  task automatic check_before_load();
    cfg_ue(0, 1'b1);
    cfg_ue(1, 1'b1);
    commit(16'd10);
    push_gen(16'd10);
    push_srch(16'd9);
    push_srch(16'd10);
    idle(20);
    if (dispatched[0] + dispatched[1] != 0) fail("dispatch before the slot counter was loaded");
    strobe();  // ignored
    idle(10);
    wr(RegSlotLoad, 32'h8000_000A);
    strobe();  // slot 10, commit applies
    idle(30);
    if (dispatched[0] != 1 || dispatched[1] != 1) fail("jobs of slot 10 did not dispatch");
    rd(RegEpoch);
    if (last_rdata != 1) fail("commit at the first slot did not apply");
  endtask

  task automatic check_push_rules();
    int unsigned late_before;
    rd(RegLateCount);
    late_before = last_rdata;
    // Slot 11 starts
    strobe();
    idle(10);
    push_gen(16'd9);  // late
    push_gen(16'd10);  // late
    push_gen(16'd11);  // current
    push_srch(16'd8);  // late
    push_srch(16'd9);  // late
    push_srch(16'd10);  // previous, window open
    push_srch(16'd11);  // waits for slot 12
    push_gen(16'd12);  // waits
    push_gen(16'd13);
    push_gen(16'd11);  // behind a future job
    push_srch(16'd10);  // behind a future job, overrun at slot 12
    idle(20);
    rd(RegLateCount);
    if (last_rdata != late_before + 4)
      fail($sformatf("LATE_COUNT %0d, expected %0d", last_rdata, late_before + 4));
    rd(RegStatus);
    rd(RegSequence);
    commit(16'd12);
    cfg_ue(0, 1'b0);  // jobs of epoch 2 with UE 0 turn INVALID
    strobe();  // slot 12
    idle(20);
    strobe();  // slot 13
    idle(20);
    strobe();  // slot 14
    idle(40);
    rd(RegOverrunCount);
    rd(RegIrqStatus);
  endtask

  task automatic check_overrun_in_flight();
    // Jobs held in the dispatch register and in flight when their window closes
    cfg_ue(0, 1'b1);
    commit(16'd15);
    strobe();  // slot 15
    idle(10);
    report_delay_max = 300;
    push_gen(16'd15);
    push_gen(16'd15);
    push_srch(16'd14);
    push_srch(16'd15);
    idle(20);
    sink_ready_pct = '{0, 0};
    push_gen(16'd15);
    push_srch(16'd14);
    push_gen(16'd16);
    idle(10);
    strobe();  // slot 16: gen 15 and srch 14 overrun
    idle(10);
    sink_ready_pct = '{100, 100};
    idle(400);
    report_delay_max = 20;
    rd(RegOverrunCount);
    rd(RegIrqStatus);
  endtask

  task automatic check_push_at_strobe();
    // A push in each cycle of strobe processing is judged against the new slot
    for (int unsigned offset = 0; offset < StrobeHoldCycles + 1; offset++) begin
      stage_gen(model.slot + 16'd1, 3'd1);
      access_at_strobe(offset, RegGenPush, 0);
      idle(5);
      stage_srch(model.slot - 16'd1, 3'd1);
      access_at_strobe(offset, RegSrchPush, 0);
      idle(5);
      stage_gen(model.slot, 3'd1);
      access_at_strobe(offset, RegCommit, {16'd0, model.slot + 16'd1});
      wr(RegGenPush, 0);
      idle(20);
    end
  endtask

  task automatic check_abort();
    logic [15:0] base;
    base = model.slot;
    report_delay_max = 200;
    // Queued, in the dispatch register and in flight
    push_gen(base);
    push_gen(base);
    push_srch(base - 16'd1);
    idle(15);
    sink_ready_pct = '{0, 0};
    push_gen(base);
    push_srch(base - 16'd1);
    push_gen(base + 16'd1);
    push_srch(base + 16'd1);
    push_gen(base + 16'd2);
    idle(10);
    wr(RegAbort, {16'd0, base});
    wr(RegAbort, {16'd0, base - 16'd1});
    wr(RegAbort, {16'd0, base + 16'd1});
    idle(5);
    // A push for an aborted slot after the abort runs normally
    push_gen(base);
    sink_ready_pct = '{100, 100};
    idle(300);
    // Abort in the cycle before a strobe and at the strobe
    access_at_strobe(0, RegAbort, {16'd0, base + 16'd2});
    idle(100);
    push_gen(model.slot);
    push_gen(model.slot + 16'd1);
    fork
      wr(RegAbort, {16'd0, model.slot});
      begin
        idle(2);
        strobe();
      end
    join
    idle(300);
    report_delay_max = 20;
  endtask

  task automatic check_abort_at_dispatch();
    strobe();
    idle(300);
    if (model.queued[0].size() != 0 || model.queued[1].size() != 0) fail("queues not empty");
    // Dispatch stages that drain in the cycles just after an abort
    for (int unsigned delay = 0; delay < 4; delay++) begin
      sink_ready_pct = '{0, 0};
      repeat (4) push_gen(model.slot);
      repeat (4) push_srch(model.slot - 16'd1);
      idle(10);
      fork
        wr(RegAbort, {16'd0, model.slot});
        begin
          do @(posedge clk); while (!(pready && pwrite && paddr == RegAbort));
          repeat (delay) @(negedge clk);
          sink_ready_pct = '{100, 100};
        end
      join
      idle(20);
      fork
        wr(RegAbort, {16'd0, model.slot - 16'd1});
        begin
          do @(posedge clk); while (!(pready && pwrite && paddr == RegAbort));
          repeat (delay) @(negedge clk);
          sink_ready_pct = '{100, 100};
        end
      join
      idle(20);
    end

  endtask

  // Jobs of the next slot aborted one to three cycles before its strobe, held
  // in the ring behind a job of a later slot, with a commit at that strobe.
  // They keep the epoch of their push.
  task automatic check_abort_before_begin();
    logic [15:0] tag;
    int unsigned kept_before[2];
    kept_before = kept_in_ring;
    for (int unsigned offset = 1; offset <= 3; offset++) begin
      tag = model.slot + 16'd1;
      commit(tag);
      push_gen(tag + 16'd1);
      push_srch(tag + 16'd1);
      repeat (2) begin
        push_gen(tag);
        push_srch(tag);
      end
      access_at_strobe(offset, RegAbort, {16'd0, tag});
      idle(20);
      strobe();  // generate jobs leave
      idle(20);
      strobe();  // search jobs leave
      idle(40);
    end
    for (int queue = 0; queue < 2; queue++) begin
      if (kept_in_ring[queue] != kept_before[queue] + 6) begin
        fail($sformatf("queue %0d: %0d aborted jobs in the ring as their slot began, expected 6",
                       queue, kept_in_ring[queue] - kept_before[queue]));
      end
    end
    if (model.queued[0].size() != 0 || model.queued[1].size() != 0) fail("queues not empty");
  endtask

  // PBCH generate jobs with every UE record invalid: each INVALID rule at its
  // boundary, then kills that meet the check in the dispatch stages
  task automatic check_pbch();
    int unsigned ok_before;
    int unsigned invalid_before;
    for (int ue = 0; ue < int'(UeNum); ue++) cfg_ue(ue, 1'b0);
    commit(model.slot + 16'd1);
    strobe();
    idle(10);
    ok_before = pbch_seen[StOk];
    invalid_before = pbch_seen[StInvalid];
    push_pbch_fields(model.slot, 2'd0, 6'd3, 1'b1, 10'd1007, 11'd1832);  // valid
    push_pbch_fields(model.slot, 2'd0, 6'd4, 1'b0, 10'd0, 11'd0);
    push_pbch_fields(model.slot, 2'd1, 6'd7, 1'b1, 10'd500, 11'd100);  // valid
    push_pbch_fields(model.slot, 2'd1, 6'd8, 1'b0, 10'd500, 11'd100);
    push_pbch_fields(model.slot, 2'd2, 6'd63, 1'b0, 10'd1, 11'd1);  // valid
    push_pbch_fields(model.slot, 2'd2, 6'd0, 1'b1, 10'd1, 11'd1);
    push_pbch_fields(model.slot, 2'd3, 6'd0, 1'b0, 10'd1, 11'd1);
    push_pbch_fields(model.slot, 2'd1, 6'd0, 1'b0, 10'd1008, 11'd1);
    push_pbch_fields(model.slot, 2'd1, 6'd0, 1'b0, 10'd1023, 11'd1);
    push_pbch_fields(model.slot, 2'd1, 6'd0, 1'b0, 10'd0, 11'd1833);
    push_pbch_fields(model.slot, 2'd0, 6'd0, 1'b0, 10'd0, 11'd2047);
    push_gen(model.slot, 3'd0);  // PDCCH job of an invalid UE
    idle(40);
    if (pbch_seen[StOk] != ok_before + 3 || pbch_seen[StInvalid] != invalid_before + 8) begin
      fail($sformatf("PBCH dispatches OK %0d INVALID %0d, expected 3 and 8",
                     pbch_seen[StOk] - ok_before, pbch_seen[StInvalid] - invalid_before));
    end

    // Kills in the cycles around the check, with the dispatch register held
    for (int unsigned delay = 0; delay < 4; delay++) begin
      sink_ready_pct = '{0, 0};
      repeat (2) push_pbch(model.slot, 1'b1);
      repeat (2) push_pbch(model.slot, 1'b0);
      idle(10);
      fork
        wr(RegAbort, {16'd0, model.slot});
        begin
          do @(posedge clk); while (!(pready && pwrite && paddr == RegAbort));
          repeat (delay) @(negedge clk);
          sink_ready_pct = '{100, 100};
        end
      join
      idle(20);
    end
    for (int ue = 0; ue < 4; ue++) cfg_ue(ue, 1'b1);
    commit(model.slot + 16'd1);
    strobe();
    idle(20);
  endtask

  task automatic check_full();
    // Fill with future jobs so nothing leaves, then one more
    logic [15:0] tag;
    tag = model.slot + 16'd5;
    sink_ready_pct = '{100, 100};
    for (int unsigned count = 0; count < QueueDepth; count++) begin
      push_gen(tag);
      if (last_err) fail($sformatf("pslverr on push %0d", count));
    end
    push_gen(tag);
    if (!last_err) fail("no pslverr on a push to a full queue");
    rd(RegStatus);
    if (last_rdata[6:0] != 7'(QueueDepth))
      fail($sformatf("GEN_COUNT %0d on a full queue", last_rdata[6:0]));
    rd(RegIrqStatus);
    if (!last_rdata[IrqPushFull]) fail("PUSH_FULL not set");
    wr(RegAbort, {16'd0, tag});
    idle(200);
    rd(RegStatus);
    if (last_rdata[6:0] != 0) fail("aborted tokens did not leave the queue");
  endtask

  task automatic check_payloads();
    logic [15:0] tag;
    int unsigned releases;

    // Every entry held by jobs of a later slot, then one push too many
    tag = model.slot + 16'd3;
    for (int unsigned count = 0; count < UciPayloadEntries; count++) begin
      push_uci(tag, 3'd1, count == 0 ? UciPayloadRegs : 3);
      if (last_err) fail($sformatf("pslverr on UCI push %0d", count));
    end
    rd(RegIrqStatus);
    wr(RegIrqStatus, last_rdata);
    push_uci(tag, 3'd1, 1);
    if (!last_err) fail("no pslverr on a UCI push with every entry held");
    rd(RegIrqStatus);
    if (!last_rdata[IrqPushFull]) fail("PUSH_FULL not set by a UCI push without an entry");
    push_gen(tag, 3'd1);
    if (last_err) fail("pslverr on a PDCCH push with every payload entry held");

    // Aborted jobs pass as tokens and free their entries
    releases = pay_releases;
    wr(RegAbort, {16'd0, tag});
    idle(300);
    if (pay_releases != releases + UciPayloadEntries) fail("aborted UCI jobs kept their entries");

    // Jobs of the current slot read while later pushes copy, with backpressure
    sink_ready_pct = '{60, 100};
    pay_ready_pct = 40;
    for (int unsigned count = 0; count < 12; count++) begin
      push_uci(model.slot, 3'($urandom_range(0, 3)), count < 4 ? UciPayloadRegs : 2);
      if ($urandom_range(0, 1) == 0) push_gen(model.slot, 3'($urandom_range(0, 3)));
    end
    idle(400);
    sink_ready_pct = '{100, 100};
    pay_ready_pct = 70;

    // Reset with entries held frees them all. The first access after reset
    // stages the kind, and eight UCI pushes follow.
    for (int unsigned count = 0; count < 5; count++) push_uci(model.slot + 16'd2, 3'd0, 1);
    if (!model.pay_held[4]) fail("five UCI pushes did not hold entry 4");
    do_reset();
    wr(RegGenDesc + 12'h01C, 32'h8000_0000);
    wr(RegGenPush, 0);
    if (last_err) fail("pslverr on a UCI push right after reset");
    for (int unsigned count = 1; count < UciPayloadEntries; count++) push_uci(16'd40, 3'd0, 1);
    rd(RegStatus);
    if (last_rdata[6:0] != 7'(UciPayloadEntries)) fail("UCI pushes after reset not all queued");
    push_uci(16'd40, 3'd0, 0);
    if (!last_err) fail("no pslverr on a ninth UCI push after reset");
    for (int ue = 0; ue < 4; ue++) cfg_ue(ue, 1'b1);
    wr(RegSlotLoad, 32'h8000_0028);
    commit(16'd40);
    strobe();  // slot 40
    idle(600);
  endtask

  task automatic random_traffic(input int unsigned cycles);
    longint unsigned stop;
    stop = cycle + cycles;
    fork
      begin
        while (cycle < stop) begin
          int unsigned pick;
          logic [15:0] tag;
          pick = $urandom_range(0, 99);
          tag  = model.slot + 16'($urandom_range(0, 4)) - 16'd2;
          if (pick < 8) begin
            if (model.queued[0].size() < QueueDepth - 8) begin
              push_uci(tag, 3'($urandom_range(0, 3)), $urandom_range(0, 4));
            end
          end else if (pick < 14) begin
            if (model.queued[0].size() < QueueDepth - 8) push_pbch(tag, $urandom_range(0, 2) == 0);
          end else if (pick < 35) begin
            if (model.queued[0].size() < QueueDepth - 8) push_gen(tag, 3'($urandom_range(0, 3)));
          end else if (pick < 70) begin
            if (model.queued[1].size() < QueueDepth - 8) push_srch(tag, 3'($urandom_range(0, 3)));
          end else if (pick < 78) begin
            wr(RegAbort, {16'd0, tag});
          end else if (pick < 88) begin
            cfg_ue($urandom_range(0, 3), $urandom_range(0, 3) != 0);
          end else if (pick < 95) begin
            commit(model.slot + 16'($urandom_range(0, 2)));
          end else begin
            rd(12'($urandom_range(0, 13) * 4));
          end
        end
      end
      begin
        while (cycle < stop) begin
          idle($urandom_range(StrobeGap, 6 * StrobeGap));
          strobe();
        end
      end
      begin
        while (cycle < stop) begin
          idle($urandom_range(50, 400));
          sink_ready_pct = '{$urandom_range(0, 100), $urandom_range(0, 100)};
          out_ready_pct = $urandom_range(20, 100);
          report_delay_max = $urandom_range(0, 200);
        end
      end
    join
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n = 1'b0;
    slot_strobe = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    overrun_reports = 0;
    clear_counts();
    idle(3);
    rst_n = 1'b1;

    $display("before load");
    check_before_load();
    $display("push rules");
    check_push_rules();
    $display("overrun in flight");
    check_overrun_in_flight();
    $display("push at strobe");
    check_push_at_strobe();
    $display("abort");
    check_abort();
    check_abort_at_dispatch();
    $display("abort before the strobe of its slot");
    check_abort_before_begin();
    $display("pbch generate jobs");
    check_pbch();
    $display("full queue");
    check_full();
    drain();

    $display("uci payloads");
    check_payloads();
    drain();

    $display("random traffic");
    random_traffic(60000);
    drain();

    $display("reset in traffic");
    fork
      random_traffic(3000);
      begin
        idle($urandom_range(500, 2500));
        do_reset();
      end
    join
    idle(5);
    cfg_ue(2, 1'b1);
    wr(RegSlotLoad, 32'h8000_FFFE);
    commit(16'hFFFE);
    strobe();  // slot 0xFFFE
    idle(10);
    push_gen(16'hFFFE, 3'd2);
    push_srch(16'hFFFD, 3'd2);
    push_gen(16'hFFFF, 3'd2);
    push_srch(16'hFFFF, 3'd2);
    push_gen(16'h0000, 3'd2);
    strobe();
    idle(10);
    strobe();  // slot 0, the counter wraps
    idle(10);
    random_traffic(20000);
    drain();

    // Every status must have been reached in both queues
    for (int queue = 0; queue < 2; queue++) begin
      $display("queue %0d dispatches: OK %0d ABORTED %0d OVERRUN %0d LATE %0d INVALID %0d", queue,
               status_seen[queue][StOk], status_seen[queue][StAborted],
               status_seen[queue][StOverrun], status_seen[queue][StLate],
               status_seen[queue][StInvalid]);
      for (int status = 0; status <= StInvalid; status++) begin
        if (status_seen[queue][status] == 0) begin
          fail($sformatf("queue %0d never dispatched a job with status %0d", queue, status));
        end
      end
    end
    $display("pbch dispatches: OK %0d ABORTED %0d OVERRUN %0d LATE %0d INVALID %0d",
             pbch_seen[StOk], pbch_seen[StAborted], pbch_seen[StOverrun], pbch_seen[StLate],
             pbch_seen[StInvalid]);
    for (int status = 0; status <= StInvalid; status++) begin
      if (pbch_seen[status] == 0) fail($sformatf("no PBCH job dispatched with status %0d", status));
    end
    $display("uci: %0d pushes, %0d refused, %0d copy waits, %0d words read, %0d releases",
             uci_pushed, uci_refused, copy_waits, pay_words_checked, pay_releases);
    if (uci_pushed < 100 || uci_refused < 2 || copy_waits < 50 || pay_words_checked < 1000) begin
      fail("UCI pushes, refusals, copy waits or payload reads too few");
    end
    if (errors == 0) begin
      $display("PASS tb_slot: %0d checks, seed %0d", checks, seed);
    end else begin
      $display("FAIL tb_slot: %0d errors in %0d checks, seed %0d", errors, checks, seed);
    end
    $finish;
  end

  initial begin
    #10000000;
    $error("watchdog: test did not finish");
    $finish;
  end

endmodule

// The netlist has no inner signals to bind to
`ifndef HPS_GATE_LEVEL
bind hps_slot hps_slot_formal_chk #(
    .Depth(Depth)
) u_formal_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .slot_strobe    (slot_strobe),
    .gen_push_valid (host.gen_push_valid),
    .gen_push_ready (host.gen_push_ready),
    .gen_push_desc  (gen_push_desc),
    .srch_push_valid(host.srch_push_valid),
    .srch_push_ready(host.srch_push_ready),
    .srch_push_desc (host.srch_push_desc),
    .gen_count      (host.gen_count),
    .srch_count     (host.srch_count),
    .gen_seq        (host.gen_seq),
    .srch_seq       (host.srch_seq),
    .abort_valid    (host.abort_valid),
    .abort_ready    (host.abort_ready),
    .abort_slot     (host.abort_slot),
    .slot_load_armed(host.slot_load_armed),
    .slot_load_value(host.slot_load_value),
    .slot_load_taken(host.slot_load_taken),
    .begin_valid    (host.begin_valid),
    .begin_slot     (host.begin_slot),
    .epoch          (host.epoch),
    .late_event     (host.late_event),
    .overrun_event  (host.overrun_event),
    .pay_busy       (host.pay_busy),
    .cfg_gen_ue     (cfg_gen.ue),
    .cfg_gen_parity (cfg_gen.parity),
    .cfg_gen        (cfg_gen.cfg),
    .cfg_srch_ue    (cfg_srch.ue),
    .cfg_srch_parity(cfg_srch.parity),
    .cfg_srch       (cfg_srch.cfg),
    .slot_start     (slot_bus.slot_start),
    .slot_loaded    (slot_bus.slot_loaded),
    .slot           (slot_bus.slot),
    .fill_bank      (slot_bus.fill_bank),
    .kill           (slot_bus.kill),
    .gen_valid      (gen_job.valid),
    .gen_ready      (gen_job.ready),
    .gen_job        (gen_job.job),
    .srch_valid     (srch_job.valid),
    .srch_ready     (srch_job.ready),
    .srch_job       (srch_job.job),
    .gen_rpt_valid  (gen_rpt.valid),
    .gen_rpt_ready  (gen_rpt.ready),
    .gen_rpt_data   (gen_rpt.data),
    .gen_rpt_last   (gen_rpt.last),
    .srch_rpt_valid (srch_rpt.valid),
    .srch_rpt_ready (srch_rpt.ready),
    .srch_rpt_data  (srch_rpt.data),
    .srch_rpt_last  (srch_rpt.last),
    .rpt_valid      (rpt_out.valid),
    .rpt_ready      (rpt_out.ready),
    .rpt_data       (rpt_out.data),
    .rpt_last       (rpt_out.last),
    .gen_issue      (u_gen_queue.issue),
    .srch_issue     (u_srch_queue.issue)
);
`endif
