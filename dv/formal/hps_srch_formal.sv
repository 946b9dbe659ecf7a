module hps_srch_formal
  import hps_pkg::*;
  import hps_srch_pkg::*;
#(
    parameter  int unsigned Jobs     = 2,
    parameter  int unsigned Entries  = 2,
    parameter  int unsigned Records  = 2,
    parameter  int unsigned OrdinalW = 2,
    parameter  bit          Uci      = 1'b0,  // UCI decode jobs allowed
    parameter  bit          Bch      = 1'b0,  // PBCH decode jobs allowed
    localparam int unsigned JobIdxW  = $clog2(Jobs),
    localparam int unsigned EntIdxW  = $clog2(Entries),
    localparam int unsigned NodeW    = JobIdxW + OrdinalW
) (
    input logic clk,
    input logic rst_n,

    // KILL BROADCAST
    input logic             kill_valid,
    input logic             kill_abort,  // ABORTED, else OVERRUN
    input logic [SlotW-1:0] kill_slot,

    // JOBS FROM THE SLOT SEQUENCER
    input logic      job_valid,
    input srch_job_t job,

    // CONSTRUCTION, RATE RECOVERY AND CORES
    input logic         cons_req_ready,
    input logic         cons_rsp_valid,
    input cons_rsp_t    cons_rsp,
    input logic         dec_ready,
    input logic         result0_valid,
    input core_result_t result0_data,
    input logic         result1_valid,
    input core_result_t result1_data,
    input logic               missing_valid,
    input logic [DecIdxW-1:0] missing_entry,
    input logic               missing_flag,

    input logic rpt_ready,
    input logic [StopPoints-1:0][PmBaseW-1:0] stop_threshold,

    // JOB NUMBER FOLLOWED, HELD FOR THE WHOLE TRACE
    input logic [SeqW-1:0] watch
);

  // START
  // The initial values below exist for the proof only, to force a reset in
  // the first cycle. Every later cycle may reset again.
  logic initial_cycle = 1'b1;
  logic reset_done = 1'b0;
  logic checking;
  logic [SeqW-1:0] watch_first;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
    watch_first   <= watch;
    if (!rst_n) begin
      reset_done <= 1'b1;
    end
  end

  assign checking = rst_n && reset_done;

  // Outputs and inputs from flops are low from the first reset edge, but may
  // still be high in the first reset cycle
  logic reset_prev = 1'b0;

  always_ff @(posedge clk) begin
    reset_prev <= !rst_n;
  end

  always_comb begin
    if (initial_cycle) begin
      a_initial_reset : assume (!rst_n);
    end else begin
      a_watch_held : assume (watch == watch_first);
    end
  end

  // DESIGN
  hps_slot_if slot_bus ();
  hps_srch_job_if job_in ();
  hps_cons_if cons ();
  hps_dec_cmd_if dec_cmd ();
  hps_core_result_if result0 ();
  hps_core_result_if result1 ();
  hps_missing_if missing_in ();
  hps_rpt_if rpt ();
  hps_stop_if stop_rd ();

  kill_t kill;

  always_comb begin
    kill = '0;
    kill.valid = kill_valid;
    kill.status = kill_abort ? StAborted : StOverrun;
    kill.srch_en = 1'b1;
    kill.srch_slot = kill_slot;
  end

  assign slot_bus.kill = kill;
  assign slot_bus.slot_start = 1'b0;
  assign slot_bus.slot_loaded = 1'b1;
  assign slot_bus.slot = '0;
  assign slot_bus.fill_bank = 1'b0;
  assign job_in.valid = job_valid;
  assign job_in.job = job;
  assign cons.req_ready = cons_req_ready;
  assign cons.rsp_valid = cons_rsp_valid;
  assign cons.rsp = cons_rsp;
  assign dec_cmd.ready = dec_ready;
  assign result0.valid = result0_valid;
  assign result0.result = result0_data;
  assign result1.valid = result1_valid;
  assign result1.result = result1_data;
  assign missing_in.valid = missing_valid;
  assign missing_in.entry = missing_entry;
  assign missing_in.missing = missing_flag;
  assign rpt.ready = rpt_ready;
  assign stop_rd.threshold = stop_threshold;

  hps_srch #(
      .Jobs    (Jobs),
      .Entries (Entries),
      .Records (Records),
      .OrdinalW(OrdinalW)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot_bus  (slot_bus.sink),
      .job_in    (job_in.sink),
      .cons      (cons.client),
      .dec_cmd   (dec_cmd.source),
      .stop_rd   (stop_rd.reader),
      .result0   (result0.sink),
      .result1   (result1.sink),
      .missing_in(missing_in.sink),
      .rpt       (rpt.source)
  );

  // MODEL
  logic [SeqW-1:0] accepted;
  logic [SeqW-1:0] reported;
  logic header;
  logic beat;
  logic open;
  logic [11:0] beats_left;
  logic checked;
  logic head_pending;
  logic [SeqW-1:0] head_seq;
  logic [SlotW-1:0] head_slot;
  logic [UeW-1:0] head_ue;
  logic [EpochW-1:0] head_epoch;
  status_e head_status;
  logic head_aborted;
  logic head_overrun;
  logic head_invalid;
  logic [Entries-1:0] live;
  logic [Entries-1:0][SlotW-1:0] live_slot;
  logic [Entries-1:0][1:0] commands;
  logic [Entries-1:0][1:0] walks;
  logic [Entries-1:0] prev_live;
  logic [Entries-1:0] prev_generation;
  logic [Entries-1:0] prev_walk_end;
  logic [Entries-1:0] prev_killed;

  hps_srch_formal_model #(
      .Jobs   (Jobs),
      .Entries(Entries),
      .Records(1)
  ) u_model (
      .clk            (clk),
      .rst_n          (rst_n),
      .watch          (watch),
      .kill           (kill),
      .job_valid      (job_in.valid),
      .job_ready      (job_in.ready),
      .job            (job_in.job),
      .rpt_valid      (rpt.valid),
      .rpt_ready      (rpt.ready),
      .rpt_data       (rpt.data),
      .rpt_last       (rpt.last),
      .ent_state      (u_dut.ent_state),
      .ent_key        (u_dut.u_table.key),
      .ent_generation (u_dut.ent_generation),
      .walk_begin     (u_dut.walk_begin),
      .walk_end       (u_dut.walk_end),
      .walk_entry     (u_dut.walk_entry),
      .dec_valid      (dec_cmd.valid),
      .dec_ready      (dec_cmd.ready),
      .dec_cmd        (dec_cmd.cmd),
      .accepted       (accepted),
      .reported       (reported),
      .header         (header),
      .beat           (beat),
      .open           (open),
      .beats_left     (beats_left),
      .checked        (checked),
      .head_pending   (head_pending),
      .head_seq       (head_seq),
      .head_slot      (head_slot),
      .head_ue        (head_ue),
      .head_epoch     (head_epoch),
      .head_status    (head_status),
      .head_aborted   (head_aborted),
      .head_overrun   (head_overrun),
      .head_invalid   (head_invalid),
      .live           (live),
      .live_slot      (live_slot),
      .commands       (commands),
      .walks          (walks),
      .prev_live      (prev_live),
      .prev_generation(prev_generation),
      .prev_walk_end  (prev_walk_end),
      .prev_killed    (prev_killed)
  );

  // ENVIRONMENT
  // The slot sequencer holds a job until it is taken and changes only its
  // status, from OK to the status of a kill.
  logic job_prev_valid;
  logic job_prev_ready;
  srch_job_t job_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_prev_valid <= 1'b0;
      job_prev_ready <= 1'b0;
      job_prev <= '0;
    end else begin
      job_prev_valid <= job_valid;
      job_prev_ready <= job_in.ready;
      job_prev <= job;
    end
  end

  // Construction takes one request at a time, answers only a request it has
  // accepted and drops it on a flush.
  logic cons_pending;
  logic cons_prev_offer;
  cons_rsp_t cons_prev_rsp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cons_pending <= 1'b0;
      cons_prev_offer <= 1'b0;
      cons_prev_rsp <= '0;
    end else begin
      if (cons.flush || (cons.rsp_valid && cons.rsp_ready)) begin
        cons_pending <= 1'b0;
      end else if (cons.req_valid && cons.req_ready) begin
        cons_pending <= 1'b1;
      end
      cons_prev_offer <= cons.rsp_valid && !cons.rsp_ready && !cons.flush;
      cons_prev_rsp   <= cons.rsp;
    end
  end

  // A core answers each decode command at most once, and its result stays in
  // the result register until it is released. A kill of the command's slot
  // flushes rate recovery and the cores, so only a result that was already
  // latched can still be offered after it.
  logic [Entries-1:0] issued;
  logic [Entries-1:0] issued_generation;
  logic [Entries-1:0][SlotW-1:0] issued_slot;
  logic [1:0] result_prev_held;
  core_result_t result0_prev;
  core_result_t result1_prev;
  logic result0_new;
  logic result1_new;

  assign result0_new = result0_valid && !result_prev_held[0];
  assign result1_new = result1_valid && !result_prev_held[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
      issued_generation <= '0;
      issued_slot <= '0;
      result_prev_held <= '0;
      result0_prev <= '0;
      result1_prev <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (kill_hits(kill, issued_slot[entry])) begin
          issued[entry] <= 1'b0;
        end
      end
      if (result0_new) begin
        issued[result0_data.entry] <= 1'b0;
      end
      if (result1_new) begin
        issued[result1_data.entry] <= 1'b0;
      end
      if (dec_cmd.valid && dec_cmd.ready && !kill_hits(kill, dec_cmd.cmd.slot)) begin
        issued[dec_cmd.cmd.entry] <= 1'b1;
        issued_generation[dec_cmd.cmd.entry] <= dec_cmd.cmd.generation;
        issued_slot[dec_cmd.cmd.entry] <= dec_cmd.cmd.slot;
      end
      result_prev_held <= {result1_valid && !result1.ready, result0_valid && !result0.ready};
      result0_prev <= result0_data;
      result1_prev <= result1_data;
    end
  end

  always_comb begin
    a_kill_reset : assume (!reset_prev || !kill_valid);
    a_job_reset : assume (!reset_prev || !job_valid);
    a_job_status : assume (!job_valid || job.meta.status <= StInvalid);
    a_job_held :
    assume (!(checking && job_prev_valid && !job_prev_ready) ||
                         (job_valid && job.desc == job_prev.desc &&
                          job.meta.seq == job_prev.meta.seq &&
                          job.meta.epoch == job_prev.meta.epoch &&
                          job.meta.cfg == job_prev.meta.cfg &&
                          (job.meta.status == job_prev.meta.status ||
                           (job_prev.meta.status == StOk &&
                            (job.meta.status == StAborted || job.meta.status == StOverrun)))));

    a_cons_reset : assume (!reset_prev || (!cons_req_ready && !cons_rsp_valid));
    a_cons_idle : assume (!cons_req_ready || !cons_pending);
    a_cons_answer : assume (!cons_rsp_valid || cons_pending);
    a_cons_held :
    assume (!(checking && cons_prev_offer && !cons.flush) ||
                          (cons_rsp_valid && cons_rsp == cons_prev_rsp));

    a_result_reset : assume (!reset_prev || (!result0_valid && !result1_valid));
    a_result0_held :
    assume (!(checking && result_prev_held[0]) || (result0_valid && result0_data == result0_prev));
    a_result1_held :
    assume (!(checking && result_prev_held[1]) || (result1_valid && result1_data == result1_prev));
    a_result0_issued :
    assume (!result0_new ||
                               (issued[result0_data.entry] &&
                                issued_generation[result0_data.entry] == result0_data.generation));
    a_result1_issued :
    assume (!result1_new ||
                               (issued[result1_data.entry] &&
                                issued_generation[result1_data.entry] == result1_data.generation));
    a_result_once :
    assume (!(result0_new && result1_new && result0_data.entry == result1_data.entry));

    // Metrics and decided bits only rank paths and fill hit records, which no
    // property here reads, so they are held at zero to keep the proof small.
    a_result0_plain : assume (result0_data.metric == '0 && result0_data.bits == '0);
    a_result1_plain : assume (result1_data.metric == '0 && result1_data.bits == '0);
    a_cons_plain : assume (cons_rsp == '0 && stop_threshold == '0);
    a_result0_entry : assume (32'(result0_data.entry) < Entries);
    a_result1_entry : assume (32'(result1_data.entry) < Entries);
    a_result0_cycles : assume (result0_data.cycles == '0);
    a_result1_cycles : assume (result1_data.cycles == '0);

    // UCI jobs only in the UCI tasks and PBCH jobs only in the PBCH tasks. The
    // winner's bits and metric are only stored. The reserved kind never
    // reaches the unit.
    a_job_kind :
    assume (job.desc.kind == KindPdcch || (Uci && job.desc.kind == KindUci) ||
            (Bch && job.desc.kind == KindPbch));
    a_result0_uci : assume (result0_data.uci_bits == '0 && result0_data.uci_metric == '0);
    a_result1_uci : assume (result1_data.uci_bits == '0 && result1_data.uci_metric == '0);
  end

  // SMALL JOBS
  // At most three lookups a job, so the ordinals fit in OrdinalW = 2 bits:
  // one start at AL 1 and one at AL 2, with a second size only for one of them.
  // Keys, RNTIs and syndromes are compared only for equality, so two values of
  // each slot, start, scrambling seed and RNTI are enough to make them match
  // or differ. The epoch is carried and never compared inside the unit.
  logic [AlNum-1:0] job_present;
  logic job_second_size;

  always_comb begin
    for (int code = 0; code < AlNum; code++) begin
      job_present[code] = job.desc.count[code] != '0;
    end
    job_second_size = job.meta.cfg.size[1] != '0 && job.meta.cfg.size[1] != job.meta.cfg.size[0];

    a_job_codes :
    assume (job.desc.count[0] <= 1 && job.desc.count[1] <= 1 && job_present[4:2] == '0);
    a_job_lookups : assume (!(job_present[0] && job_present[1] && job_second_size));
    a_job_slot : assume (job.desc.slot[SlotW-1:1] == '0);
    a_kill_slot : assume (kill_slot[SlotW-1:1] == '0);
    for (int code = 0; code < AlNum; code++) begin
      for (int index = 0; index < CandPerAl; index++) begin
        assume ((job.desc.cce[code][index] >> (code < 2 && index == 0)) == '0);
      end
    end
    a_job_seed : assume (job.meta.cfg.n_rnti == '0 && job.meta.cfg.n_id[NidW-1:1] == '0);
    a_job_epoch : assume (job.meta.epoch[EpochW-1:1] == '0);
    for (int index = 0; index < RntiNum; index++) begin
      assume (job.meta.cfg.rnti[index][RntiW-1:1] == '0);
    end
    for (int path = 0; path < ListSize; path++) begin
      assume (result0_data.syndrome[path][CrcW-2:1] == '0);
      assume (result1_data.syndrome[path][CrcW-2:1] == '0);
    end
  end

  // SMALL PBCH JOBS
  // At most three hypotheses a job, any three of the eight, for the same
  // ordinal budget. CELL is only carried, scrambled with and checked against
  // 1,007, so four values reach both sides of the rule.
  logic [3:0] job_hypotheses;

  always_comb begin
    job_hypotheses = '0;
    for (int nu = 0; nu < PbchNuNum; nu++) begin
      job_hypotheses = job_hypotheses + 4'(job.desc.pbch.mask[nu]);
    end
    a_job_bch_mask : assume (job_hypotheses <= 4'd3);
    a_job_bch_cell :
    assume (job.desc.pbch.cell_id inside {10'd0, 10'd1, 10'(PbchCellMax), 10'(PbchCellMax + 1)});
  end

  // JOBS AND REPORTS
  rpt_header_t header_fields;
  logic rpt_prev_valid;
  logic rpt_prev_ready;
  logic [RptW-1:0] rpt_prev_data;
  logic rpt_prev_last;

  assign header_fields = rpt.data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rpt_prev_valid <= 1'b0;
      rpt_prev_ready <= 1'b0;
      rpt_prev_data  <= '0;
      rpt_prev_last  <= 1'b0;
    end else begin
      rpt_prev_valid <= rpt.valid;
      rpt_prev_ready <= rpt.ready;
      rpt_prev_data  <= rpt.data;
      rpt_prev_last  <= rpt.last;
    end
  end

  always_comb begin
    p_rpt_reset : assert (!reset_prev || !rpt.valid);
    if (checking) begin
      p_rpt_held :
      assert (!(rpt_prev_valid && !rpt_prev_ready) ||
                           (rpt.valid && rpt.data == rpt_prev_data && rpt.last == rpt_prev_last));
      p_rpt_jobs : assert (32'(SeqW'(accepted - reported)) <= Jobs);
      p_rpt_length : assert (!(rpt.valid && open) || rpt.last == (beats_left == 12'd1));
      p_rpt_header_last :
      assert (!(rpt.valid && !open) ||
              rpt.last == (header_fields.kind == KindPdcch && header_fields.hit_count == '0));
    end
    if (checking && header && checked) begin
      p_rpt_pending : assert (head_pending);
      p_rpt_fields :
      assert (header_fields.seq == head_seq && header_fields.slot == head_slot &&
                             header_fields.ue == head_ue && header_fields.epoch == head_epoch &&
                             header_fields.is_search);
      p_rpt_status :
      assert (head_status == StOk ?
                             ((header_fields.status == StOk && !head_invalid) ||
                              (header_fields.status == StInvalid && head_invalid) ||
                              (header_fields.status == StAborted && head_aborted) ||
                              (header_fields.status == StOverrun && head_overrun)) :
                             header_fields.status == head_status);
      p_rpt_token :
      assert (header_fields.status == StOk ||
                            (header_fields.hit_count == '0 && header_fields.flags == '0));
    end
  end

  // LEMMAS ON REPORT ASSEMBLY
  // White-box facts that tie the report stage to the framing model, so that
  // the framing properties are inductive.
  logic [4:0] rpt_state;
  logic rpt_idle;
  logic rpt_header;
  logic rpt_beat;
  logic rpt_between;
  rpt_header_t rpt_out_header;
  logic [HitCountW-1:0] rpt_total;
  logic [HitCountW-1:0] rpt_sent;
  logic [1:0] rpt_beat_index;
  logic [11:0] rpt_remaining;

  logic rpt_uci;
  logic rpt_bch;
  logic rpt_payload;
  logic [11:0] rpt_uci_left;
  logic [11:0] head_uci_beats;
  rpt_udec_t rpt_out_info;

  assign rpt_state = u_dut.u_rpt.state;
  assign rpt_idle = rpt_state == 5'd0 || rpt_state == 5'd7;
  assign rpt_header = rpt_state == 5'd1;
  assign rpt_beat = rpt_state == 5'd6;
  assign rpt_between = rpt_state inside {5'd2, 5'd3, 5'd4, 5'd5};
  assign rpt_uci = rpt_state >= 5'd8 && rpt_state <= 5'd14;
  assign rpt_bch = rpt_state >= 5'd15 && rpt_state <= 5'd17;
  assign rpt_payload = rpt_state >= 5'd10 && rpt_state <= 5'd14;
  assign rpt_uci_left = 12'(u_dut.u_rpt.beats_left);
  assign head_uci_beats = 12'((u_dut.u_jobs.uci[u_dut.u_jobs.head].a + UciAW'(RptW - 1)) >> 6);
  assign rpt_out_info = rpt.data;
  assign rpt_out_header = rpt.data;
  assign rpt_total = u_dut.u_rpt.total;
  assign rpt_sent = u_dut.u_rpt.sent;
  assign rpt_beat_index = u_dut.u_rpt.beat;
  assign rpt_remaining = 12'(rpt_total - rpt_sent) * 12'd4;

  always_comb begin
    if (checking) begin
      l_rpt_valid :
      assert (u_dut.u_rpt.out_valid ==
              (rpt_header || rpt_beat || rpt_state inside {5'd8, 5'd9, 5'd14, 5'd15, 5'd17}));
      l_rpt_open : assert (open == (rpt_beat || rpt_between || rpt_uci || rpt_bch));
      l_rpt_header :
      assert (!(rpt_header && rpt_out_header.kind == KindPdcch) ||
                             (rpt.last == (rpt_out_header.hit_count == '0) &&
                              rpt_out_header.hit_count == rpt_total && rpt_sent == '0));
      l_rpt_between :
      assert (!rpt_between || (rpt_sent < rpt_total && beats_left == rpt_remaining));
      l_rpt_beat :
      assert (!rpt_beat ||
                           (rpt_sent < rpt_total &&
                            beats_left == rpt_remaining - 12'(rpt_beat_index) &&
                            rpt.last == (rpt_beat_index == 2'd3 && rpt_sent + 1'b1 == rpt_total)));

      // UCI framing
      l_rpt_uci_header :
      assert (!(rpt_header && rpt_out_header.kind == KindUci) ||
              (!rpt.last && rpt_out_header.hit_count == '0 &&
               u_dut.u_rpt.uci_ok == (rpt_out_header.status == StOk) &&
               (!u_dut.u_rpt.uci_ok || (rpt_uci_left == head_uci_beats && rpt_uci_left != '0))));
      l_rpt_uci_flag : assert (u_model.uci_info == (rpt_state == 5'd8 && u_dut.u_rpt.uci_ok));
      l_rpt_uci_info :
      assert (rpt_state != 5'd8 ||
              (rpt.last == !u_dut.u_rpt.uci_ok &&
               beats_left == (u_dut.u_rpt.uci_ok ? 12'd2 : 12'd1) &&
               (!u_dut.u_rpt.uci_ok ||
                (rpt_uci_left == 12'((rpt_out_info.a + UciAW'(RptW - 1)) >> 6) &&
                 rpt_uci_left != '0))));
      l_rpt_uci_times :
      assert (rpt_state != 5'd9 ||
              (!rpt.last && u_dut.u_rpt.uci_ok && rpt_uci_left != '0 &&
               beats_left == rpt_uci_left + 12'd1));
      l_rpt_uci_payload :
      assert (!rpt_payload ||
              (u_dut.u_rpt.uci_ok && rpt_uci_left != '0 && beats_left == rpt_uci_left &&
               (rpt_state != 5'd14 || rpt.last == (rpt_uci_left == 12'd1))));

      // PBCH framing: beat 1, and beat 2 after the mask when OK. The mask is
      // asked for at most once a report, and only an OK PBCH report asks.
      l_rpt_bch_header :
      assert (!(rpt_header && rpt_out_header.kind == KindPbch) ||
              (!rpt.last && rpt_out_header.hit_count == '0 &&
               u_dut.u_rpt.bch_ok == (rpt_out_header.status == StOk)));
      l_rpt_bch_info :
      assert (rpt_state != 5'd15 ||
              (rpt.last == !u_dut.u_rpt.bch_ok &&
               beats_left == (u_dut.u_rpt.bch_ok ? 12'd2 : 12'd1)));
      l_rpt_bch_mask : assert (rpt_state != 5'd16 || (u_dut.u_rpt.bch_ok && beats_left == 12'd1));
      l_rpt_bch_result : assert (rpt_state != 5'd17 || (rpt.last && beats_left == 12'd1));
      l_rpt_bch_kind : assert (!rpt_bch || u_dut.u_jobs.kind[u_dut.u_jobs.head] == KindPbch);
      l_rpt_bch_ask :
      assert ((!u_dut.u_bch.rsp_valid_q ||
               (u_dut.u_rpt.bch_asked && rpt_state inside {5'd1, 5'd15, 5'd16})) &&
              (!u_dut.u_rpt.bch_asked || rpt_state inside {5'd0, 5'd7, 5'd17} ||
               (u_dut.u_rpt.bch_ok && u_dut.u_jobs.kind[u_dut.u_jobs.head] == KindPbch)));
    end
  end

  // LEMMAS ON THE JOB TABLE
  // The ring holds the jobs taken in and not yet released in intake order, and
  // the followed job sits at its place in the ring with its fields and status.
  logic rpt_after_header;
  logic [JobIdxW:0] held_count;
  logic [SeqW-1:0] watch_offset;
  logic watch_in_flight;
  logic [JobIdxW-1:0] watch_index;
  status_e watch_status;

  assign rpt_after_header = !(rpt_state == 5'd0 || rpt_header);
  assign watch_offset = watch - reported;
  assign watch_in_flight = watch_offset < SeqW'(accepted - reported);
  assign watch_index = u_dut.u_jobs.head + JobIdxW'(watch_offset) + JobIdxW'(rpt_after_header);
  assign watch_status = u_dut.u_jobs.status[watch_index];

  always_comb begin
    held_count = '0;
    for (int job = 0; job < Jobs; job++) begin
      held_count = held_count + (JobIdxW + 1)'(u_dut.u_jobs.occupied[job]);
    end
  end

  always_comb begin
    if (checking) begin
      l_jobs_count :
      assert (32'(held_count) == 32'(SeqW'(accepted - reported)) + 32'(rpt_after_header));
      for (int position = 0; position < Jobs; position++) begin
        assert (u_dut.u_jobs.occupied[u_dut.u_jobs.head + JobIdxW'(position)] ==
                (position < 32'(held_count)));
      end
      l_jobs_tail : assert (u_dut.u_jobs.tail == u_dut.u_jobs.head + JobIdxW'(held_count));
      l_jobs_head :
      assert (rpt_state == 5'd0 ||
              (u_dut.u_jobs.occupied[u_dut.u_jobs.head] &&
               u_dut.u_jobs.enum_done[u_dut.u_jobs.head]));
      l_watch_pending : assert (u_model.pending[0] == watch_in_flight);
      l_watch_fields :
      assert (!watch_in_flight ||
                               (u_dut.u_jobs.seq[watch_index] == head_seq &&
                                u_dut.u_jobs.slot[watch_index] == head_slot &&
                                u_dut.u_jobs.ue[watch_index] == head_ue &&
                                u_dut.u_jobs.epoch[watch_index] == head_epoch));
      l_watch_status :
      assert (!watch_in_flight ||
                               (head_status == StOk ?
                                (watch_status == StOk ||
                                 (watch_status == StInvalid && head_invalid) ||
                                 (watch_status == StAborted && head_aborted) ||
                                 (watch_status == StOverrun && head_overrun)) :
                                watch_status == head_status));
      l_watch_invalid :
      assert (!(watch_in_flight && head_invalid) ||
              (u_dut.u_jobs.kind[watch_index] == KindUci &&
               (watch_status != StOk ||
                (u_dut.u_enum.state inside {3'd2, 3'd3} && u_dut.u_enum.job == watch_index))) ||
              (u_dut.u_jobs.kind[watch_index] == KindPbch &&
               (watch_status != StOk ||
                (u_dut.u_enum.state == 3'd6 && u_dut.u_enum.job == watch_index))));
      l_header_fields :
      assert (!rpt_header ||
                                (rpt_out_header.seq == u_dut.u_jobs.seq[u_dut.u_jobs.head] &&
                                 rpt_out_header.slot == u_dut.u_jobs.slot[u_dut.u_jobs.head] &&
                                 rpt_out_header.ue == u_dut.u_jobs.ue[u_dut.u_jobs.head] &&
                                 rpt_out_header.epoch == u_dut.u_jobs.epoch[u_dut.u_jobs.head] &&
                                 rpt_out_header.kind == u_dut.u_jobs.kind[u_dut.u_jobs.head] &&
                                 rpt_out_header.is_search));
      l_header_token :
      assert (!rpt_header || rpt_out_header.status == StOk ||
                               (rpt_out_header.hit_count == '0 && rpt_out_header.flags == '0));
      l_header_status :
      assert (!(rpt_header && checked) ||
                                (head_status == StOk ?
                                 ((rpt_out_header.status == StOk && !head_invalid) ||
                                  (rpt_out_header.status == StInvalid && head_invalid) ||
                                  (rpt_out_header.status == StAborted && head_aborted) ||
                                  (rpt_out_header.status == StOverrun && head_overrun)) :
                                 rpt_out_header.status == head_status));
    end
  end

  // LEMMAS ON ENTRIES, DISPATCH AND THE WALK
  // An entry is Pending before its command, Issued with one command until its
  // walk begins and Walking with one walk. The held head of the dispatch order,
  // the dispatch stages, the core results and the walk only ever name the
  // current allocation of an entry.
  logic [1:0] disp_state;
  logic [EntIdxW-1:0] disp_entry;
  logic disp_busy;
  logic [3:0] walk_state;
  logic [EntIdxW-1:0] walk_entry;
  logic walk_generation;
  logic walk_port;
  logic [EntIdxW-1:0] free_low;
  logic [EntIdxW-1:0] free_high;
  logic last_alloc_valid;
  logic [EntIdxW-1:0] last_alloc_entry;

  assign disp_state = u_dut.u_disp.state;
  assign disp_entry = u_dut.u_disp.entry;
  assign disp_busy = disp_state == 2'd1 || disp_state == 2'd2;
  assign walk_state = u_dut.u_walk.state;
  assign walk_entry = u_dut.u_walk.entry;
  assign walk_generation = u_dut.u_walk.generation;
  assign walk_port = u_dut.u_walk.port;
  assign free_low = u_dut.u_table.free_low;
  assign free_high = u_dut.u_table.free_high;
  assign last_alloc_valid = u_dut.u_table.last_alloc_valid;
  assign last_alloc_entry = u_dut.u_table.last_alloc_entry;

  function automatic logic entry_current(input logic [EntIdxW-1:0] entry, input logic generation);
    return u_dut.ent_state[entry] == EntIssued && u_dut.ent_generation[entry] == generation;
  endfunction

  always_comb begin
    if (checking) begin
      l_disp :
      assert (!disp_busy || (entry_current(
          disp_entry, u_dut.u_disp.generation
      ) && u_dut.u_disp.key.slot == live_slot[disp_entry] && commands[disp_entry] == '0 &&
          !issued[disp_entry] && !(u_dut.u_disp.cmd_valid && dec_cmd.cmd.entry == disp_entry)));
      l_command :
      assert (!u_dut.u_disp.cmd_valid || (entry_current(
          dec_cmd.cmd.entry, dec_cmd.cmd.generation
      ) && dec_cmd.cmd.slot == live_slot[dec_cmd.cmd.entry] && commands[dec_cmd.cmd.entry] == '0 &&
          !issued[dec_cmd.cmd.entry]));
      l_result0 :
      assert (!(result0_valid && entry_current(
          result0_data.entry, result0_data.generation
      )) || (commands[result0_data.entry] == 2'd1 && walks[result0_data.entry] == '0));
      l_result1 :
      assert (!(result1_valid && entry_current(
          result1_data.entry, result1_data.generation
      )) || (commands[result1_data.entry] == 2'd1 && walks[result1_data.entry] == '0));
      l_result0_held :
      assert (!(result0_valid && result_prev_held[0] && issued[result0_data.entry]) ||
                               issued_generation[result0_data.entry] != result0_data.generation);
      l_result1_held :
      assert (!(result1_valid && result_prev_held[1] && issued[result1_data.entry]) ||
                               issued_generation[result1_data.entry] != result1_data.generation);
      l_walk_begin :
      assert (walk_state != 4'd1 ||
                             (walk_port ? result1_valid && result1_data.entry == walk_entry &&
                                          result1_data.generation == walk_generation :
                                          result0_valid && result0_data.entry == walk_entry &&
                                          result0_data.generation == walk_generation));
      l_walk_entry :
      assert (walk_state == 4'd0 || walk_state == 4'd1 ||
                             (u_dut.ent_state[walk_entry] == EntWalking &&
                              u_dut.u_walk.slot == u_dut.u_table.key[walk_entry].slot &&
                              (walk_port ? result1_valid && result1_data.entry == walk_entry :
                                           result0_valid && result0_data.entry == walk_entry)));
      l_walk_kind :
      assert (walk_state == 4'd0 || walk_state == 4'd1 || walk_state == 4'd9 ||
              ((u_dut.u_table.key[walk_entry].kind == KindUci) ==
               (walk_state inside {4'd10, 4'd11}) &&
               (u_dut.u_table.key[walk_entry].kind == KindPbch) ==
               (walk_state inside {4'd12, 4'd13})));
      l_head :
      assert (!u_dut.u_table.head_live ||
              (u_dut.ent_state[u_dut.u_table.head_entry] == EntPending &&
               u_dut.ent_generation[u_dut.u_table.head_entry] == u_dut.u_table.head_generation &&
               u_dut.u_table.key[u_dut.u_table.head_entry] == u_dut.u_table.head_key &&
               u_dut.u_table.parity[u_dut.u_table.head_entry] == u_dut.u_table.head_parity));
      l_free_low :
      assert (!u_dut.u_table.free_any || u_dut.ent_state[free_low] == EntFree ||
                           (last_alloc_valid && last_alloc_entry == free_low));
      l_free_high :
      assert (!u_dut.u_table.free_any || u_dut.ent_state[free_high] == EntFree ||
                            (last_alloc_valid && last_alloc_entry == free_high));
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : l_entry
    always_comb begin
      if (checking) begin
        l_slot :
        assert (!live[entry] || !prev_live[entry] || live_slot[entry] == u_dut.u_table.key[entry].slot);
        l_counts : assert (commands[entry] <= 2'd1 && walks[entry] <= 2'd1);
        l_pending :
        assert (u_dut.ent_state[entry] != EntPending ||
                             (!issued[entry] &&
                              (!prev_live[entry] || (commands[entry] == '0 && walks[entry] == '0))));
        l_issued : assert (u_dut.ent_state[entry] != EntIssued || walks[entry] == '0);
        l_walking :
        assert (u_dut.ent_state[entry] != EntWalking ||
                             (commands[entry] == 2'd1 && walks[entry] == 2'd1 && !issued[entry] &&
                              !(walk_state == 4'd0 || walk_state == 4'd1) &&
                              walk_entry == EntIdxW'(entry)));
        l_env_issued :
        assert (!issued[entry] || (entry_current(
            EntIdxW'(entry), issued_generation[entry]
        ) && commands[entry] == 2'd1 && issued_slot[entry] == live_slot[entry]));
      end
    end
  end

  // DECODE ENTRIES
  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    logic allocated;
    logic freed;

    assign allocated = live[entry] && !prev_live[entry];
    assign freed = prev_live[entry] && !live[entry];

    always_comb begin
      if (checking) begin
        p_generation :
        assert (u_dut.ent_generation[entry] ==
                               (allocated ? !prev_generation[entry] : prev_generation[entry]));
        p_command :
        assert (!(dec_cmd.valid && dec_cmd.ready &&
                              dec_cmd.cmd.entry == EntIdxW'(entry)) ||
                            (live[entry] && commands[entry] == '0 &&
                             dec_cmd.cmd.generation == u_dut.ent_generation[entry] &&
                             dec_cmd.cmd.slot == live_slot[entry]));
        p_walk :
        assert (!(u_dut.walk_begin && u_dut.walk_entry == EntIdxW'(entry)) ||
                         (u_dut.ent_state[entry] == EntIssued && walks[entry] == '0 &&
                          commands[entry] == 2'd1));
        p_freed :
        assert (!freed || (prev_walk_end[entry] && walks[entry] == 2'd1) || prev_killed[entry]);
      end
    end
  end

  // LEMMAS ON CONSUMER LISTS
  // The list model marks every consumer record that is on the list of a live
  // entry and not yet walked, with its rank in that list. The lemmas below
  // tie the marks to the job counters, the lookup pipeline, the link memory
  // and the walk, which makes the reuse group inductive.
  localparam int unsigned Nodes = 1 << NodeW;
  localparam int unsigned CountW = NodeW + 1;

  localparam logic [3:0] WalkIdle = 4'd0;
  localparam logic [3:0] WalkBegin = 4'd1;
  localparam logic [3:0] WalkEval = 4'd2;
  localparam logic [3:0] WalkList = 4'd7;
  localparam logic [3:0] WalkNext = 4'd8;
  localparam logic [3:0] WalkRelease = 4'd9;
  localparam logic [3:0] WalkUciWord = 4'd10;
  localparam logic [3:0] WalkUciDone = 4'd11;
  localparam logic [3:0] WalkBchPick = 4'd12;
  localparam logic [3:0] WalkBchDone = 4'd13;

  logic [Nodes-1:0] member;
  logic [Nodes-1:0][EntIdxW-1:0] member_entry;
  logic [Nodes-1:0][CountW-1:0] rank;
  logic [Entries-1:0][CountW-1:0] first_rank;
  logic [Entries-1:0][CountW-1:0] next_rank;
  logic [Jobs-1:0][OrdinalW:0] ord_floor;
  logic [Entries-1:0][CountW-1:0] entry_records;
  logic [Jobs-1:0][CountW-1:0] job_records;
  logic [Entries-1:0] freed_now;
  logic commit_alloc;
  logic commit_append;
  logic [NodeW-1:0] commit_node;
  logic [EntIdxW-1:0] commit_entry;
  logic [3:0] walk_step;
  logic [NodeW-1:0] cursor_node;
  logic [JobIdxW-1:0] cursor_job;
  logic walk_active;
  logic walk_on_member;
  logic walk_past_member;

  assign commit_alloc = u_dut.u_table.commit_alloc;
  assign commit_append = u_dut.u_table.commit_append;
  assign commit_node = u_dut.u_table.commit_node;
  assign commit_entry = commit_alloc ? u_dut.u_table.alloc_entry : u_dut.u_table.commit_entry;
  assign walk_step = u_dut.u_walk.state;
  assign cursor_node = u_dut.u_walk.node;
  assign cursor_job = cursor_node[NodeW-1:OrdinalW];
  assign walk_active = !(walk_step == WalkIdle || walk_step == WalkBegin);
  assign walk_on_member = walk_step >= WalkEval && walk_step <= WalkList ||
      walk_step == WalkUciWord || walk_step == WalkUciDone ||
      walk_step == WalkBchPick || walk_step == WalkBchDone;
  assign walk_past_member = walk_step == WalkNext || walk_step == WalkRelease;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      freed_now[entry] = u_dut.ent_state[entry] != EntFree &&
          u_dut.u_table.state_next[entry] == EntFree;
    end
  end

  hps_srch_formal_lists #(
      .Jobs    (Jobs),
      .Entries (Entries),
      .OrdinalW(OrdinalW)
  ) u_lists (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept       (job_in.valid && job_in.ready),
      .accept_job   (u_dut.u_jobs.tail),
      .lookup_valid (u_dut.u_table.s2_valid),
      .lookup_job   (u_dut.u_table.s2_job),
      .lookup_ord   (u_dut.u_table.s2_ord),
      .commit_alloc (commit_alloc),
      .commit_append(commit_append),
      .commit_entry (commit_entry),
      .commit_node  (commit_node),
      .freed        (freed_now),
      .walk_list    (walk_step == WalkList || walk_step == WalkUciDone || walk_step == WalkBchDone),
      .walk_entry   (u_dut.u_walk.entry),
      .walk_node    (cursor_node),
      .member       (member),
      .member_entry (member_entry),
      .rank         (rank),
      .first_rank   (first_rank),
      .next_rank    (next_rank),
      .ord_floor    (ord_floor),
      .entry_records(entry_records),
      .job_records  (job_records)
  );

  // Link seen by a walk that reads node, with the registered write applied
  function automatic logic [NodeW-1:0] link_of(input logic [NodeW-1:0] node);
    if (u_dut.u_table.link_write && u_dut.u_table.link_write_node == node) begin
      return u_dut.u_table.link_write_next;
    end
    return u_dut.u_table.u_links.mem[node];
  endfunction

  logic [NodeW-1:0] cursor_link;

  always_comb begin
    cursor_link = link_of(cursor_node);
  end

  // Lookup pipeline, oldest stage last
  logic enum_run;
  logic enum_busy;
  logic cand_any;
  logic look_any;
  logic s1_any;
  logic s2_any;
  logic [JobIdxW-1:0] enum_job;
  logic [JobIdxW-1:0] cand_job;
  logic [JobIdxW-1:0] look_job;
  logic [JobIdxW-1:0] s1_job;
  logic [JobIdxW-1:0] s2_job;

  assign enum_run = u_dut.u_enum.state == 3'd1;
  assign enum_busy = u_dut.u_enum.state != 3'd0;
  assign cand_any = u_dut.u_enum.cand_valid || u_dut.u_enum.cand_end;
  assign look_any = u_dut.u_enum.look_valid || u_dut.u_enum.look_end;
  assign s1_any   = u_dut.u_table.s1_valid || u_dut.u_table.s1_end;
  assign s2_any   = u_dut.u_table.s2_valid || u_dut.u_table.s2_end;
  assign enum_job = u_dut.u_enum.job;
  assign cand_job = u_dut.u_enum.cand_job;
  assign look_job = u_dut.u_enum.look_job;
  assign s1_job   = u_dut.u_table.s1_job;
  assign s2_job   = u_dut.u_table.s2_job;

  function automatic logic job_open(input logic [JobIdxW-1:0] job);
    return u_dut.u_jobs.occupied[job] && !u_dut.u_jobs.enum_done[job];
  endfunction

  function automatic logic lookup_fresh(input logic [JobIdxW-1:0] job, input logic [SlotW-1:0] slot,
                                        input logic [OrdinalW-1:0] ordinal);
    return slot == u_dut.u_jobs.slot[job] && {1'b0, ordinal} >= ord_floor[job];
  endfunction

  logic enum_open;
  logic cand_open;
  logic look_open;
  logic s1_open;
  logic s2_open;
  logic look_fresh;
  logic s1_fresh;
  logic s2_fresh;

  always_comb begin
    enum_open = job_open(enum_job);
    cand_open = job_open(cand_job);
    look_open = job_open(look_job);
    s1_open = job_open(s1_job);
    s2_open = job_open(s2_job);
    look_fresh = lookup_fresh(look_job, u_dut.u_enum.look_key.slot, u_dut.u_enum.look_ord);
    s1_fresh = lookup_fresh(s1_job, u_dut.u_table.s1_key.slot, u_dut.u_table.s1_ord);
    s2_fresh = lookup_fresh(s2_job, u_dut.u_table.s2_key.slot, u_dut.u_table.s2_ord);
  end

  always_comb begin
    if (checking) begin
      l_reuse_run :
      assert (!enum_busy || (enum_open && u_dut.u_enum.job_slot == u_dut.u_jobs.slot[enum_job]));
      l_reuse_cand :
      assert (!cand_any || (cand_open &&
          (!u_dut.u_enum.cand_valid || u_dut.u_enum.cand_key.slot == u_dut.u_jobs.slot[cand_job])));
      l_reuse_look : assert (!look_any || (look_open && (!u_dut.u_enum.look_valid || look_fresh)));
      l_reuse_s1 : assert (!s1_any || (s1_open && (!u_dut.u_table.s1_valid || s1_fresh)));
      l_reuse_s2 : assert (!s2_any || (s2_open && (!u_dut.u_table.s2_valid || s2_fresh)));

      // Key matches carried through the lookup stages
      l_reuse_match :
      assert (!(u_dut.u_table.s2_valid && u_dut.u_table.s2_match &&
                (u_dut.ent_state[u_dut.u_table.s2_entry] == EntPending ||
                 u_dut.ent_state[u_dut.u_table.s2_entry] == EntIssued)) ||
              u_dut.u_table.key[u_dut.u_table.s2_entry] == u_dut.u_table.s2_key);
      l_reuse_bypass :
      assert (!last_alloc_valid || u_dut.u_table.key[last_alloc_entry] == u_dut.u_table.last_alloc_key);
      // The commit bypass compares the key with the item ahead a stage early
      l_reuse_repeat :
      assert (!last_alloc_valid ||
              u_dut.u_table.s2_repeat == (u_dut.u_table.s2_key == u_dut.u_table.last_alloc_key));

      // Ordinals rise along the pipeline
      l_reuse_order_s1 :
      assert (!(u_dut.u_table.s1_valid && u_dut.u_table.s2_valid && s1_job == s2_job) ||
              u_dut.u_table.s2_ord < u_dut.u_table.s1_ord);
      l_reuse_order_look :
      assert ((!(u_dut.u_enum.look_valid && u_dut.u_table.s1_valid && look_job == s1_job) ||
               u_dut.u_table.s1_ord < u_dut.u_enum.look_ord) &&
              (!(u_dut.u_enum.look_valid && u_dut.u_table.s2_valid && look_job == s2_job) ||
               u_dut.u_table.s2_ord < u_dut.u_enum.look_ord));
      l_reuse_order_next :
      assert (!(u_dut.u_enum.cand_valid && !u_dut.u_enum.cand_first) ||
              ({1'b0, u_dut.u_enum.ord_next} >= ord_floor[cand_job] &&
               (!(u_dut.u_enum.look_valid && look_job == cand_job) ||
                u_dut.u_enum.ord_next > u_dut.u_enum.look_ord) &&
               (!(u_dut.u_table.s1_valid && s1_job == cand_job) ||
                u_dut.u_enum.ord_next > u_dut.u_table.s1_ord) &&
               (!(u_dut.u_table.s2_valid && s2_job == cand_job) ||
                u_dut.u_enum.ord_next > u_dut.u_table.s2_ord)));
      l_reuse_first :
      assert (!(u_dut.u_enum.cand_valid && u_dut.u_enum.cand_first) ||
              (ord_floor[cand_job] == '0 && !(look_any && look_job == cand_job) &&
               !(s1_any && s1_job == cand_job) && !(s2_any && s2_job == cand_job)));
      l_reuse_start :
      assert (!(enum_busy && u_dut.u_enum.first_pending) ||
              (ord_floor[enum_job] == '0 && !(cand_any && cand_job == enum_job) &&
               !(look_any && look_job == enum_job) && !(s1_any && s1_job == enum_job) &&
               !(s2_any && s2_job == enum_job)));
      l_reuse_running :
      assert (!(enum_busy && !u_dut.u_enum.first_pending) ||
              (u_dut.u_enum.cand_valid && !u_dut.u_enum.cand_end && cand_job == enum_job));

      // The end marker travels with the last lookup of its job. These lemmas
      // do not use the list model and are proved with the other groups.
      l_end_open :
      assert ((!enum_busy || enum_open) && (!u_dut.u_enum.cand_end || cand_open) &&
              (!u_dut.u_enum.look_end || look_open) && (!u_dut.u_table.s1_end || s1_open) &&
              (!u_dut.u_table.s2_end || s2_open));
      l_end_s2 :
      assert (!u_dut.u_table.s2_end ||
              !((s1_any && s1_job == s2_job) || (look_any && look_job == s2_job) ||
                (cand_any && cand_job == s2_job) || (enum_busy && enum_job == s2_job)));
      l_end_s1 :
      assert (!u_dut.u_table.s1_end ||
              !((look_any && look_job == s1_job) || (cand_any && cand_job == s1_job) ||
                (enum_busy && enum_job == s1_job)));
      l_end_look :
      assert (!u_dut.u_enum.look_end ||
              !((cand_any && cand_job == look_job) || (enum_busy && enum_job == look_job)));
      l_end_cand : assert (!u_dut.u_enum.cand_end || !(enum_busy && enum_job == cand_job));
    end
  end

  // Lookup budget
  // A job of this harness makes at most three lookups, which keeps its
  // ordinals and counters from wrapping. The budget counts the lookups made
  // so far, the one in the candidate stage and those the enumeration can
  // still make.
  localparam int unsigned Ordinals = 1 << OrdinalW;

  logic enum_second;
  logic enum_bch;
  logic [3:0] bch_left;
  logic [2:0] run_left;
  logic [2:0] cand_left;
  logic [OrdinalW+1:0] budget;

  always_comb begin
    enum_second = u_dut.u_enum.job_size[1] != '0 &&
        u_dut.u_enum.job_size[1] != u_dut.u_enum.job_size[0];
    run_left = 3'(!u_dut.u_enum.size_index) + 3'(enum_second);
    if (u_dut.u_enum.al == '0 && u_dut.u_enum.job_count[1] != '0) begin
      run_left = run_left + 3'd1 + 3'(enum_second);
    end
    enum_bch = u_dut.u_enum.state inside {3'd6, 3'd7};
    bch_left = '0;
    for (int nu = 0; nu < PbchNuNum; nu++) begin
      bch_left = bch_left + 4'(u_dut.u_enum.bch_left[nu]);
    end
    cand_left = 3'(u_dut.u_enum.cand_valid && !u_dut.u_enum.cand_repeat && !u_dut.u_enum.cand_skip);
    budget = (OrdinalW + 2)'(cand_left);
    if (u_dut.u_enum.cand_valid && !u_dut.u_enum.cand_first) begin
      budget = budget + (OrdinalW + 2)'(u_dut.u_enum.ord_next);
    end
    if (enum_run && !u_dut.u_enum.first_pending) begin
      budget = budget + (OrdinalW + 2)'(run_left);
    end
    if (u_dut.u_enum.state == 3'd7 && u_dut.u_enum.live && !u_dut.u_enum.first_pending) begin
      budget = budget + (OrdinalW + 2)'(bch_left);
    end
  end

  always_comb begin
    if (checking) begin
      l_reuse_shape :
      assert (!enum_run ||
              (u_dut.u_enum.job_count[0] <= 1 && u_dut.u_enum.job_count[1] <= 1 &&
               u_dut.u_enum.job_count[7:2] == '0 && u_dut.u_enum.index == '0 &&
               u_dut.u_enum.al <= 1 &&
               (!u_dut.u_enum.live || u_dut.u_enum.job_count[u_dut.u_enum.al] != '0) &&
               !(u_dut.u_enum.job_count[0] != '0 && u_dut.u_enum.job_count[1] != '0 &&
                 enum_second)));
      l_reuse_budget : assert (budget < Ordinals);
      l_reuse_uci_issue :
      assert ((!(u_dut.u_enum.state inside {3'd2, 3'd3, 3'd4}) ||
               (u_dut.u_enum.first_pending && !u_dut.u_enum.uci_block)) &&
              (!(u_dut.u_enum.state == 3'd5) ||
               (u_dut.u_enum.first_pending ? !u_dut.u_enum.uci_block :
                (u_dut.u_enum.uci_block && u_dut.u_enum.uci_blk.two_blocks &&
                 u_dut.u_enum.cand_valid && u_dut.u_enum.cand_uci &&
                 u_dut.u_enum.cand_first))));
      l_reuse_uci_cand :
      assert (!(u_dut.u_enum.cand_valid && u_dut.u_enum.cand_uci &&
                u_dut.u_enum.cand_key.kind == KindUci) ||
              (!u_dut.u_enum.cand_repeat &&
               (u_dut.u_enum.cand_first || u_dut.u_enum.ord_next <= OrdinalW'(1))));
      l_reuse_bch_issue :
      assert ((!enum_bch || bch_left <= 4'd3) &&
              (u_dut.u_enum.state != 3'd6 || u_dut.u_enum.first_pending) &&
              (!(u_dut.u_enum.state == 3'd7 && u_dut.u_enum.live) || bch_left != '0));
      l_reuse_budget_new :
      assert (!(enum_run && u_dut.u_enum.first_pending) || run_left < Ordinals);
      l_reuse_ordinals :
      assert ((!u_dut.u_enum.look_valid || u_dut.u_enum.look_ord != OrdinalW'(Ordinals - 1)) &&
              (!u_dut.u_table.s1_valid || u_dut.u_table.s1_ord != OrdinalW'(Ordinals - 1)) &&
              (!u_dut.u_table.s2_valid || u_dut.u_table.s2_ord != OrdinalW'(Ordinals - 1)));
    end
  end

  for (genvar job = 0; job < Jobs; job++) begin : l_reuse_floor
    always_comb begin
      if (checking) begin
        l_reuse_floor :
        assert (ord_floor[job] < Ordinals && {1'b0, u_dut.u_jobs.created[job]} <= ord_floor[job]);
      end
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : l_reuse_stage
    always_comb begin
      if (checking) begin
        l_reuse_equal :
        assert (!(u_dut.u_table.s1_valid && u_dut.u_table.s1_equal[entry] &&
                  !u_dut.u_table.changed[entry]) ||
                ((u_dut.ent_state[entry] == EntPending || u_dut.ent_state[entry] == EntIssued) &&
                 u_dut.u_table.key[entry] == u_dut.u_table.s1_key));
      end
    end
  end

  // Records, jobs and entries
  for (genvar node = 0; node < Nodes; node++) begin : l_reuse_node
    localparam logic [JobIdxW-1:0] NodeJob = JobIdxW'(node >> OrdinalW);
    localparam logic [OrdinalW:0] NodeOrd = (OrdinalW + 1)'(node & ((1 << OrdinalW) - 1));

    logic [NodeW-1:0] successor;

    always_comb begin
      successor = link_of(NodeW'(node));
    end

    always_comb begin
      if (checking) begin
        l_reuse_member :
        assert (!member[node] ||
                (u_dut.u_jobs.occupied[NodeJob] && u_dut.u_jobs.status[NodeJob] == StOk &&
                 u_dut.u_table.key[member_entry[node]].slot == u_dut.u_jobs.slot[NodeJob] &&
                 NodeOrd < ord_floor[NodeJob]));
        l_reuse_rank :
        assert (!member[node] ||
                (first_rank[member_entry[node]] <= rank[node] &&
                 rank[node] < next_rank[member_entry[node]]));
        l_reuse_link :
        assert (!(member[node] && rank[node] + 1'b1 != next_rank[member_entry[node]]) ||
                (member[successor] && member_entry[successor] == member_entry[node] &&
                 rank[successor] == rank[node] + 1'b1));
      end
    end
  end

  for (genvar job = 0; job < Jobs; job++) begin : l_reuse_job
    always_comb begin
      if (checking) begin
        l_reuse_count :
        assert (!(u_dut.u_jobs.occupied[job] && u_dut.u_jobs.status[job] == StOk) ||
                CountW'(u_dut.u_jobs.created[job]) ==
                CountW'(u_dut.u_jobs.walked[job]) + job_records[job]);
      end
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : l_reuse_list
    logic [NodeW-1:0] head_node;
    logic [NodeW-1:0] tail_node;
    logic [CountW-1:0] records;
    entry_state_e state;

    assign head_node = u_dut.u_table.head[entry];
    assign tail_node = u_dut.u_table.tail[entry];
    assign records = entry_records[entry];
    assign state = u_dut.ent_state[entry];

    always_comb begin
      if (checking) begin
        l_reuse_free : assert (state != EntFree || records == '0);
        l_reuse_span :
        assert (first_rank[entry] <= next_rank[entry] &&
                records == next_rank[entry] - first_rank[entry]);
        l_reuse_open :
        assert (!(state == EntPending || state == EntIssued) ||
                (first_rank[entry] == '0 && records != '0 && member[head_node] &&
                 member_entry[head_node] == EntIdxW'(entry) && rank[head_node] == '0));
        l_reuse_tail :
        assert (records == '0 ||
                (member[tail_node] && member_entry[tail_node] == EntIdxW'(entry) &&
                 rank[tail_node] + 1'b1 == next_rank[entry]));
        l_reuse_walk_first :
        assert (!(state == EntWalking && walk_on_member) ||
                (member[cursor_node] && member_entry[cursor_node] == EntIdxW'(entry) &&
                 rank[cursor_node] == first_rank[entry]));
        l_reuse_walk_next :
        assert (!(state == EntWalking && walk_step == WalkNext) ||
                (records != '0 && member[cursor_link] &&
                 member_entry[cursor_link] == EntIdxW'(entry) &&
                 rank[cursor_link] == first_rank[entry]));
        l_reuse_uci_list :
        assert (!(state != EntFree && u_dut.u_table.key[entry].kind != KindPdcch) ||
                (next_rank[entry] == CountW'(1) && head_node == tail_node));
        l_reuse_walk_last :
        assert (!(state == EntWalking && walk_step == WalkRelease) || records == '0);
        l_reuse_ends :
        assert (state != EntWalking ||
                (((member[head_node] && member_entry[head_node] == EntIdxW'(entry)) ||
                  u_dut.u_walk.walk_held[head_node[NodeW-1:OrdinalW]]) &&
                 ((member[tail_node] && member_entry[tail_node] == EntIdxW'(entry)) ||
                  u_dut.u_walk.walk_held[tail_node[NodeW-1:OrdinalW]])));
      end
    end
  end

  // Walk position and link read
  logic walk_reading;

  assign walk_reading = walk_step > WalkEval && walk_step < WalkRelease;

  always_comb begin
    if (checking) begin
      l_reuse_walk_job :
      assert (!(walk_active && walk_step != WalkEval) || u_dut.u_walk.job == cursor_job);
      l_reuse_walk_held :
      assert (!walk_past_member || (u_dut.u_walk.walk_held[cursor_job] && !member[cursor_node]));
      l_reuse_walk_tail :
      assert (!walk_active || u_dut.u_walk.tail == u_dut.u_table.tail[u_dut.u_walk.entry]);
      l_reuse_walk_ord :
      assert (!walk_active || {1'b0, cursor_node[OrdinalW-1:0]} < ord_floor[cursor_job]);
      l_reuse_link_last :
      assert (!(walk_active && walk_step != WalkEval && cursor_node == u_dut.u_walk.tail &&
                u_dut.u_table.key[u_dut.u_walk.entry].kind == KindPdcch) ||
              !(u_dut.u_walk.link_pending || u_dut.u_walk.link_capture || u_dut.u_walk.link_have));
      l_reuse_link_one :
      assert (!(walk_reading && cursor_node != u_dut.u_walk.tail) ||
              2'(u_dut.u_walk.link_pending) + 2'(u_dut.u_walk.link_capture) +
              2'(u_dut.u_walk.link_have) == 2'd1);
      l_reuse_link_data :
      assert ((!(walk_reading && u_dut.u_walk.link_capture) ||
               u_dut.u_table.u_links.rdata == u_dut.u_table.u_links.mem[cursor_node]) &&
              (!(walk_reading && u_dut.u_walk.link_have) ||
               u_dut.u_walk.next_node == u_dut.u_table.u_links.mem[cursor_node]));
      l_reuse_link_write :
      assert (!(u_dut.u_table.link_write && walk_active) ||
              cursor_node != u_dut.u_table.link_write_node);
      l_reuse_report :
      assert (rpt_state == 5'd0 ||
              (job_records[u_dut.u_jobs.head] == '0 && u_dut.u_jobs.enum_done[u_dut.u_jobs.head]));
    end
  end

  for (genvar record = 0; record < Records; record++) begin : l_reuse_record
    always_comb begin
      if (checking) begin
        l_reuse_owner :
        assert (!u_dut.u_hits.used[record] || u_dut.u_jobs.occupied[u_dut.u_hits.owner[record]]);
      end
    end
  end

  // JOB INDEX REUSE
  // When intake writes a job index, nothing in the unit may still name the job
  // that held it before.
  logic accept_now;
  logic [JobIdxW-1:0] reuse;
  logic [NodeW-1:0] walk_node;

  assign accept_now = checking && job_in.valid && job_in.ready;
  assign reuse = u_dut.u_jobs.tail;
  logic walk_idle;

  assign walk_node = u_dut.u_walk.node;
  // The walk holds a node of its own from the cycle after Begin
  assign walk_idle = u_dut.u_walk.state == 4'd0 || u_dut.u_walk.state == 4'd1;

  always_comb begin
    if (accept_now) begin
      p_reuse_lookups :
      assert (!((u_dut.u_enum.look_valid || u_dut.u_enum.look_end) &&
                                  u_dut.u_enum.look_job == reuse) &&
                                !((u_dut.u_table.s1_valid || u_dut.u_table.s1_end) &&
                                  u_dut.u_table.s1_job == reuse) &&
                                !((u_dut.u_table.s2_valid || u_dut.u_table.s2_end) &&
                                  u_dut.u_table.s2_job == reuse));
      p_reuse_walk : assert (walk_idle || walk_node[NodeW-1:OrdinalW] != reuse);
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : g_reuse_entry
    logic [NodeW-1:0] head_node;
    logic [NodeW-1:0] tail_node;

    assign head_node = u_dut.u_table.head[entry];
    assign tail_node = u_dut.u_table.tail[entry];

    logic entry_open;

    assign entry_open = u_dut.ent_state[entry] == EntPending || u_dut.ent_state[entry] == EntIssued;

    always_comb begin
      if (accept_now) begin
        p_reuse_open :
        assert (!entry_open ||
                               (head_node[NodeW-1:OrdinalW] != reuse &&
                                tail_node[NodeW-1:OrdinalW] != reuse));
        p_reuse_entry :
        assert (!live[entry] ||
                                (head_node[NodeW-1:OrdinalW] != reuse &&
                                 tail_node[NodeW-1:OrdinalW] != reuse));
      end
    end
  end

  for (genvar record = 0; record < Records; record++) begin : g_reuse_record
    always_comb begin
      if (accept_now) begin
        p_reuse_record :
        assert (!(u_dut.u_hits.used[record] && u_dut.u_hits.owner[record] == reuse));
      end
    end
  end

  // UCI RESULT STORE
  // A model of the store entries: the job index that took each one. An entry
  // is taken only while free, released only by the report of its own job,
  // and a job slot is released only with its entry.
  logic [UciStoreEntries-1:0] store_used;
  logic [UciStoreEntries-1:0][JobIdxW-1:0] store_owner;
  logic store_take;
  logic [UciStoreIdxW-1:0] store_index;
  logic store_release;
  logic [UciStoreIdxW-1:0] store_release_index;

  assign store_take = u_dut.store_take;
  assign store_index = u_dut.store_free;
  assign store_release = u_dut.store_release;
  assign store_release_index = u_dut.store_release_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_used <= '0;
      store_owner <= '0;
    end else begin
      if (store_release) begin
        store_used[store_release_index] <= 1'b0;
      end
      if (store_take) begin
        store_used[store_index] <= 1'b1;
        store_owner[store_index] <= u_dut.store_job;
      end
    end
  end

  always_comb begin
    if (checking) begin
      p_store_take : assert (!store_take || !store_used[store_index]);
      p_store_release :
      assert (!store_release ||
              (store_used[store_release_index] &&
               store_owner[store_release_index] == u_dut.u_jobs.head &&
               u_dut.release_valid));
      p_store_used : assert (u_dut.u_store.used == store_used);
      p_uci_alone :
      assert (!u_dut.u_table.commit_append ||
              u_dut.u_table.key[u_dut.u_table.commit_entry].kind == KindPdcch);
    end
  end

  for (genvar entry = 0; entry < UciStoreEntries; entry++) begin : g_store
    always_comb begin
      if (checking) begin
        p_store_kept :
        assert (!(u_dut.release_valid && store_used[entry] &&
                  store_owner[entry] == u_dut.u_jobs.head) ||
                (store_release && store_release_index == UciStoreIdxW'(entry)));
        p_store_owner_held :
        assert (!store_used[entry] || u_dut.u_jobs.occupied[store_owner[entry]]);
        p_store_reuse : assert (!accept_now || !(store_used[entry] && store_owner[entry] == reuse));
      end
    end
    for (genvar other = entry + 1; other < UciStoreEntries; other++) begin : g_pair
      always_comb begin
        if (checking) begin
          p_store_distinct :
          assert (!(store_used[entry] && store_used[other]) ||
                  store_owner[entry] != store_owner[other]);
        end
      end
    end
  end

  // LEMMAS ON UCI JOBS
  // An OK UCI job has passed the descriptor rules and holds a store entry by
  // the time its end marker has passed the commit stage, and every used store
  // entry is named by the held job that took it.
  logic [2:0] enum_state;
  logic enum_uci;

  assign enum_state = u_dut.u_enum.state;
  assign enum_uci = enum_state inside {3'd2, 3'd3, 3'd4, 3'd5};

  always_comb begin
    if (checking) begin
      l_uci_enum :
      assert (!enum_uci ||
              (u_dut.u_jobs.occupied[enum_job] && !u_dut.u_jobs.enum_done[enum_job] &&
               u_dut.u_jobs.kind[enum_job] == KindUci &&
               u_dut.u_enum.job_slot == u_dut.u_jobs.slot[enum_job] &&
               u_dut.u_enum.live == (u_dut.u_jobs.status[enum_job] == StOk) &&
               u_dut.u_jobs.store_held[enum_job] == (enum_state == 3'd5)));
      l_enum_kind : assert (enum_state != 3'd1 || u_dut.u_jobs.kind[enum_job] == KindPdcch);
      l_bch_enum :
      assert (!(enum_state inside {3'd6, 3'd7}) ||
              (u_dut.u_jobs.occupied[enum_job] && !u_dut.u_jobs.enum_done[enum_job] &&
               u_dut.u_jobs.kind[enum_job] == KindPbch &&
               u_dut.u_enum.job_slot == u_dut.u_jobs.slot[enum_job] &&
               u_dut.u_enum.live == (u_dut.u_jobs.status[enum_job] == StOk) &&
               (enum_state != 3'd7 || !u_dut.u_enum.live ||
                (u_dut.u_enum.bch_left & ~u_dut.u_jobs.pbch[enum_job].mask) == '0)));
      l_uci_checked :
      assert (!(enum_state inside {3'd4, 3'd5} && u_dut.u_enum.live) ||
              (u_dut.u_jobs.uci[enum_job].a >= UciAW'(UciAMin) &&
               u_dut.u_jobs.uci[enum_job].a <= UciAW'(UciAMax)));
    end
  end

  for (genvar job = 0; job < Jobs; job++) begin : l_uci_job
    logic uci_ok;

    assign uci_ok = u_dut.u_jobs.occupied[job] && u_dut.u_jobs.kind[job] == KindUci &&
        u_dut.u_jobs.status[job] == StOk;

    always_comb begin
      if (checking) begin
        l_uci_done :
        assert (!(uci_ok && u_dut.u_jobs.enum_done[job]) || u_dut.u_jobs.store_held[job]);
        l_uci_size :
        assert (!(uci_ok && u_dut.u_jobs.store_held[job]) ||
                (u_dut.u_jobs.uci[job].a >= UciAW'(UciAMin) &&
                 u_dut.u_jobs.uci[job].a <= UciAW'(UciAMax)));
        l_uci_store :
        assert (!(u_dut.u_jobs.occupied[job] && u_dut.u_jobs.store_held[job]) ||
                (store_used[u_dut.u_jobs.uci[job].store] &&
                 store_owner[u_dut.u_jobs.uci[job].store] == JobIdxW'(job)));
      end
    end
  end

  for (genvar entry = 0; entry < UciStoreEntries; entry++) begin : l_uci_owner
    logic [JobIdxW-1:0] owner;

    assign owner = store_owner[entry];

    always_comb begin
      if (checking) begin
        l_uci_owner :
        assert (!store_used[entry] ||
                (u_dut.u_jobs.occupied[owner] && u_dut.u_jobs.store_held[owner] &&
                 u_dut.u_jobs.kind[owner] == KindUci &&
                 u_dut.u_jobs.uci[owner].store == UciStoreIdxW'(entry)));
      end
    end
  end

  // KINDS
  // The reserved kind is never taken, so no job or open entry holds it.
  // Induction needs this since the kind has two bits.
  logic kinds_known;

  always_comb begin
    kinds_known = 1'b1;
    for (int job_index = 0; job_index < Jobs; job_index++) begin
      if (u_dut.u_jobs.occupied[job_index] && !(u_dut.u_jobs.kind[job_index] == KindPdcch ||
          (Uci && u_dut.u_jobs.kind[job_index] == KindUci) ||
          (Bch && u_dut.u_jobs.kind[job_index] == KindPbch))) begin
        kinds_known = 1'b0;
      end
    end
    for (int entry = 0; entry < Entries; entry++) begin
      if (u_dut.ent_state[entry] != EntFree && !(u_dut.u_table.key[entry].kind == KindPdcch ||
          (Uci && u_dut.u_table.key[entry].kind == KindUci) ||
          (Bch && u_dut.u_table.key[entry].kind == KindPbch))) begin
        kinds_known = 1'b0;
      end
    end
  end

  always_comb begin
    if (checking) begin
      l_kinds : assert (kinds_known);
    end
  end

  // NO PBCH
  // Without PBCH jobs none of the PBCH states can be reached.
  always_comb begin
    if (checking && !Bch) begin
      l_no_bch :
      assert (u_dut.u_enum.state <= 3'd5 && u_dut.u_walk.state <= 4'd11 &&
              u_dut.u_rpt.state <= 5'd14 && !u_dut.u_rpt.bch_asked && !u_dut.u_bch.rsp_valid_q);
    end
  end

  // PDCCH ONLY
  // Without UCI jobs none of their states can be reached.
  always_comb begin
    if (checking && !Uci && !Bch) begin
      l_pdcch_enum :
      assert (u_dut.u_enum.state <= 3'd1 &&
              (!(u_dut.u_enum.cand_valid || u_dut.u_enum.cand_end) ||
               (!u_dut.u_enum.cand_uci && u_dut.u_enum.cand_key.kind == KindPdcch)));
      l_pdcch_walk : assert (u_dut.u_walk.state <= 4'd9);
      l_pdcch_rpt : assert (u_dut.u_rpt.state <= 5'd7);
      l_pdcch_store : assert (store_used == '0 && u_dut.u_store.used == '0);
      l_pdcch_model : assert (!u_model.uci_info && u_model.invalid_rec == '0);
      l_pdcch_header : assert (!rpt_header || rpt_out_header.kind == KindPdcch);
      l_pdcch_stages :
      assert ((!(u_dut.u_enum.look_valid || u_dut.u_enum.look_end) ||
               u_dut.u_enum.look_key.kind == KindPdcch) &&
              (!(u_dut.u_table.s1_valid || u_dut.u_table.s1_end) ||
               u_dut.u_table.s1_key.kind == KindPdcch) &&
              (!(u_dut.u_table.s2_valid || u_dut.u_table.s2_end) ||
               u_dut.u_table.s2_key.kind == KindPdcch) &&
              (!u_dut.u_table.last_alloc_valid || u_dut.u_table.last_alloc_key.kind == KindPdcch) &&
              (!u_dut.u_table.head_live || u_dut.u_table.head_key.kind == KindPdcch) &&
              (u_dut.u_disp.state == 2'd0 || u_dut.u_disp.key.kind == KindPdcch));
      for (int job_index = 0; job_index < Jobs; job_index++) begin
        assert (!u_dut.u_jobs.occupied[job_index] ||
                (u_dut.u_jobs.kind[job_index] == KindPdcch &&
                 !u_dut.u_jobs.store_held[job_index]));
      end
      for (int entry = 0; entry < Entries; entry++) begin
        assert (u_dut.ent_state[entry] == EntFree || u_dut.u_table.key[entry].kind == KindPdcch);
      end
    end
  end

  // PBCH HYPOTHESES
  // The CCE field of a PBCH key holds {job, nu}, which must fit for the
  // number of jobs.
  localparam int unsigned BchKeyW = JobIdxW + PbchNuW;

  if (BchKeyW > CceW) begin : g_bch_key_width
    $error("PBCH key {job, nu} of %0d bits exceeds the CCE field", BchKeyW);
  end

  function automatic logic [JobIdxW-1:0] bch_owner(input dec_key_t key);
    return key.cce[PbchNuW+:JobIdxW];
  endfunction

  function automatic logic bch_key_ok(input dec_key_t key, input logic [JobIdxW-1:0] owner);
    return ((CceW + 1)'(key.cce) >> BchKeyW) == '0 && bch_owner(key) == owner;
  endfunction

  always_comb begin
    if (checking) begin
      // A PBCH lookup carries its own job and one nu of its mask
      p_bch_key :
      assert (!(u_dut.u_enum.look_valid && u_dut.u_enum.look_key.kind == KindPbch) ||
              (bch_key_ok(u_dut.u_enum.look_key, look_job) &&
               u_dut.u_jobs.kind[look_job] == KindPbch &&
               u_dut.u_jobs.pbch[look_job].mask[u_dut.u_enum.look_key.cce[PbchNuW-1:0]]));
      // A lookup of a key that is not PDCCH never hits an entry
      p_bch_hit :
      assert (!(u_dut.u_table.commit_append && u_dut.u_table.s2_key.kind != KindPdcch));
      // The walk of a PBCH entry hands its hypothesis to the job in its key
      p_bch_hand :
      assert (!u_dut.bch_valid ||
              (u_dut.u_table.key[walk_entry].kind == KindPbch &&
               u_dut.bch_job == bch_owner(u_dut.u_table.key[walk_entry]) &&
               u_dut.bch_hypothesis.nu == u_dut.u_table.key[walk_entry].cce[PbchNuW-1:0]));
    end
  end

  // A walk that begins on a PBCH entry frees it within four cycles, unless a
  // kill of its slot frees it first
  logic bch_walk_on;
  logic [1:0] bch_walk_age;
  logic [EntIdxW-1:0] bch_walk_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bch_walk_on <= 1'b0;
      bch_walk_age <= '0;
      bch_walk_entry <= '0;
    end else if (u_dut.walk_begin && u_dut.u_table.key[u_dut.walk_entry].kind == KindPbch) begin
      bch_walk_on <= !kill_hits(kill, u_dut.u_table.key[u_dut.walk_entry].slot);
      bch_walk_age <= '0;
      bch_walk_entry <= u_dut.walk_entry;
    end else if (bch_walk_on) begin
      bch_walk_on <= bch_walk_age != 2'd3 &&
          !kill_hits(kill, u_dut.u_table.key[bch_walk_entry].slot);
      bch_walk_age <= bch_walk_age + 1'b1;
    end
  end

  always_comb begin
    if (checking) begin
      p_bch_freed : assert (!(bch_walk_on && bch_walk_age == 2'd3) || !live[bch_walk_entry]);
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : g_bch_entry
    dec_key_t key;
    logic [NodeW-1:0] head_node;
    logic bch_entry;

    assign key = u_dut.u_table.key[entry];
    assign head_node = u_dut.u_table.head[entry];
    assign bch_entry = u_dut.ent_state[entry] != EntFree && key.kind == KindPbch;

    always_comb begin
      if (checking) begin
        // Its only consumer record is its own job's
        p_bch_owner :
        assert (!bch_entry ||
                (bch_key_ok(key, head_node[NodeW-1:OrdinalW]) &&
                 u_dut.u_table.tail[entry] == head_node));
      end
    end

  end

  // COVER
  always_comb begin
    if (checking) begin
      c_report_ok : cover (header && header_fields.status == StOk);
      c_report_hit :
      cover (header && header_fields.status == StOk && header_fields.hit_count != '0);
      c_report_killed : cover (header && header_fields.status == StAborted && head_status == StOk);
      c_shared : cover (dec_cmd.valid && dec_cmd.ready && accepted == 8'd2 && reported == '0);
      c_reuse : cover (accept_now && accepted == 8'(Jobs));
      c_entry_killed : cover (prev_killed != '0 && live == '0);
      c_uci_walk : cover (Uci && u_dut.walked_valid && u_dut.u_walk.state == 4'd11);
      c_uci_invalid :
      cover (Uci && header && header_fields.kind == KindUci && header_fields.status == StInvalid);
      c_uci_release : cover (Uci && store_release);
      c_uci_two : cover (Uci && u_dut.u_enum.state == 3'd5 && u_dut.u_enum.uci_block);
      c_uci_ok : cover (Uci && rpt.valid && rpt.ready && rpt.last && rpt_state == 5'd14);
      c_bch_invalid :
      cover (Bch && header && header_fields.kind == KindPbch && header_fields.status == StInvalid);
      c_bch_killed :
      cover (Bch && header && header_fields.kind == KindPbch && header_fields.status == StAborted &&
             head_status == StOk);
      c_bch_entry_killed :
      cover (Bch && prev_killed[0] && !live[0] && u_dut.u_table.key[0].kind == KindPbch);
      c_bch_shared_slot :
      cover (Bch && u_dut.ent_state[0] != EntFree && u_dut.ent_state[1] != EntFree &&
             u_dut.u_table.key[0].kind == KindPbch && u_dut.u_table.key[1].kind == KindPdcch);
      c_bch_two :
      cover (Bch && rpt.valid && rpt.ready && rpt.last && rpt_state == 5'd17 &&
             u_dut.u_jobs.walked[u_dut.u_jobs.head] >= 2);
      c_bch_pass :
      cover (Bch && rpt.valid && rpt.ready && rpt.last && rpt_state == 5'd17 &&
             u_dut.u_jobs.walked[u_dut.u_jobs.head] >= 2 &&
             u_dut.u_jobs.bch_passed[u_dut.u_jobs.head] >= 2);
    end
  end

endmodule
