module hps_srch_formal
  import hps_pkg::*;
  import hps_srch_pkg::*;
#(
    parameter  int unsigned Jobs    = 2,
    parameter  int unsigned Entries = 2,
    parameter  int unsigned Records = 2,
    localparam int unsigned JobIdxW = $clog2(Jobs),
    localparam int unsigned EntIdxW = $clog2(Entries),
    localparam int unsigned NodeW   = JobIdxW + OrdW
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

    input logic rpt_ready,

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
  hps_rpt_if rpt ();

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
  assign rpt.ready = rpt_ready;

  hps_srch #(
      .Jobs   (Jobs),
      .Entries(Entries),
      .Records(Records)
  ) u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot_bus(slot_bus.sink),
      .job_in  (job_in.sink),
      .cons    (cons.client),
      .dec_cmd (dec_cmd.source),
      .result0 (result0.sink),
      .result1 (result1.sink),
      .rpt     (rpt.source)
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
  // the result register until it is released.
  logic [Entries-1:0] issued;
  logic [Entries-1:0] issued_generation;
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
      result_prev_held <= '0;
      result0_prev <= '0;
      result1_prev <= '0;
    end else begin
      if (result0_new) begin
        issued[result0_data.entry] <= 1'b0;
      end
      if (result1_new) begin
        issued[result1_data.entry] <= 1'b0;
      end
      if (dec_cmd.valid && dec_cmd.ready) begin
        issued[dec_cmd.cmd.entry] <= 1'b1;
        issued_generation[dec_cmd.cmd.entry] <= dec_cmd.cmd.generation;
      end
      result_prev_held <= {result1_valid && !result1.ready, result0_valid && !result0.ready};
      result0_prev <= result0_data;
      result1_prev <= result1_data;
    end
  end

  always_comb begin
    a_kill_reset : assume (rst_n || !kill_valid);
    a_job_reset : assume (rst_n || !job_valid);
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

    a_cons_reset : assume (rst_n || (!cons_req_ready && !cons_rsp_valid));
    a_cons_idle : assume (!cons_req_ready || !cons_pending);
    a_cons_answer : assume (!cons_rsp_valid || cons_pending);
    a_cons_held :
    assume (!(checking && cons_prev_offer && !cons.flush) ||
                          (cons_rsp_valid && cons_rsp == cons_prev_rsp));

    a_result_reset : assume (rst_n || (!result0_valid && !result1_valid));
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
    a_cons_plain : assume (cons_rsp.info == '0);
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
    p_rpt_reset : assert (rst_n || !rpt.valid);
    if (checking) begin
      p_rpt_held :
      assert (!(rpt_prev_valid && !rpt_prev_ready) ||
                           (rpt.valid && rpt.data == rpt_prev_data && rpt.last == rpt_prev_last));
      p_rpt_jobs : assert (32'(accepted - reported) <= Jobs);
      p_rpt_length : assert (!(rpt.valid && open) || rpt.last == (beats_left == 12'd1));
      p_rpt_header_last :
      assert (!(rpt.valid && !open) || rpt.last == (header_fields.hit_count == '0));
    end
    if (checking && header && checked) begin
      p_rpt_pending : assert (head_pending);
      p_rpt_fields :
      assert (header_fields.seq == head_seq && header_fields.slot == head_slot &&
                             header_fields.ue == head_ue && header_fields.epoch == head_epoch &&
                             header_fields.is_search);
      p_rpt_status :
      assert (head_status == StOk ?
                             (header_fields.status == StOk ||
                              (header_fields.status == StAborted && head_aborted) ||
                              (header_fields.status == StOverrun && head_overrun)) :
                             header_fields.status == head_status);
      p_rpt_token :
      assert (header_fields.status == StOk ||
                            (header_fields.hit_count == '0 && header_fields.flags == '0));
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
      p_reuse_walk : assert (walk_idle || walk_node[NodeW-1:OrdW] != reuse);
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
                               (head_node[NodeW-1:OrdW] != reuse &&
                                tail_node[NodeW-1:OrdW] != reuse));
        p_reuse_entry :
        assert (!live[entry] ||
                                (head_node[NodeW-1:OrdW] != reuse &&
                                 tail_node[NodeW-1:OrdW] != reuse));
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
    end
  end

endmodule
