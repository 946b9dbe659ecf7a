// Bound checker of hps_srch carrying the formal job-tracking properties as concurrent SVA.
module hps_srch_formal_chk
  import hps_pkg::*;
  import hps_srch_pkg::*;
#(
    parameter  int unsigned Jobs       = SrchJobs,
    parameter  int unsigned Entries    = DecEntries,
    parameter  int unsigned Records    = HitRecords,
    parameter  int unsigned OrdinalW   = OrdW,
    localparam int unsigned JobIdxW    = $clog2(Jobs),
    localparam int unsigned EntIdxW    = $clog2(Entries),
    localparam int unsigned NodeW      = JobIdxW + OrdinalW,
    localparam int unsigned JobRecords = 2 ** $clog2(Jobs + 1)  // every job held is followed
) (
    input logic  clk,
    input logic  rst_n,
    input kill_t kill,

    // PORTS
    input logic                 job_valid,
    input logic                 job_ready,
    input srch_job_t            job,
    input logic                 dec_valid,
    input logic                 dec_ready,
    input dec_cmd_t             dec_cmd,
    input logic                 rpt_valid,
    input logic                 rpt_ready,
    input logic      [RptW-1:0] rpt_data,
    input logic                 rpt_last,

    // DECODE TABLE
    input entry_state_e [Entries-1:0]            ent_state,
    input logic         [Entries-1:0]            ent_generation,
    input dec_key_t     [Entries-1:0]            ent_key,
    input logic         [Entries-1:0][NodeW-1:0] ent_head,
    input logic         [Entries-1:0][NodeW-1:0] ent_tail,
    input logic                                  walk_begin,
    input logic                                  walk_end,
    input logic         [EntIdxW-1:0]            walk_entry,

    // JOB INDEX USERS
    input logic [JobIdxW-1:0]              tail_index,
    input logic                            look_valid,
    input logic                            look_end,
    input logic [JobIdxW-1:0]              look_job,
    input logic                            s1_valid,
    input logic                            s1_end,
    input logic [JobIdxW-1:0]              s1_job,
    input logic                            s2_valid,
    input logic                            s2_end,
    input logic [JobIdxW-1:0]              s2_job,
    input logic [        3:0]              walk_state,
    input logic [  NodeW-1:0]              walk_node,
    input logic [Records-1:0]              rec_used,
    input logic [Records-1:0][JobIdxW-1:0] rec_owner
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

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
  rpt_header_t header_fields;

  assign header_fields = rpt_data;

  hps_srch_formal_model #(
      .Jobs   (Jobs),
      .Entries(Entries),
      .Records(JobRecords)
  ) u_model (
      .clk            (clk),
      .rst_n          (rst_n),
      .watch          ('0),
      .kill           (kill),
      .job_valid      (job_valid),
      .job_ready      (job_ready),
      .job            (job),
      .rpt_valid      (rpt_valid),
      .rpt_ready      (rpt_ready),
      .rpt_data       (rpt_data),
      .rpt_last       (rpt_last),
      .ent_state      (ent_state),
      .ent_key        (ent_key),
      .ent_generation (ent_generation),
      .walk_begin     (walk_begin),
      .walk_end       (walk_end),
      .walk_entry     (walk_entry),
      .dec_valid      (dec_valid),
      .dec_ready      (dec_ready),
      .dec_cmd        (dec_cmd),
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

  // JOBS AND REPORTS
  p_rpt_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !rpt_valid);

  p_rpt_held :
  assert property (rpt_valid && !rpt_ready |=> rpt_valid && rpt_data == $past(
      rpt_data
  ) && rpt_last == $past(
      rpt_last
  ));

  p_rpt_jobs :
  assert property (32'(SeqW'(accepted - reported)) <= Jobs);

  p_rpt_length :
  assert property (rpt_valid && open |-> rpt_last == (beats_left == 12'd1));

  p_rpt_header_last :
  assert property (rpt_valid && !open |-> rpt_last == (header_fields.hit_count == '0));

  p_rpt_pending :
  assert property (header |-> head_pending);

  p_rpt_fields :
  assert property (header |->
                   header_fields.seq == head_seq && header_fields.slot == head_slot &&
                   header_fields.ue == head_ue && header_fields.epoch == head_epoch &&
                   header_fields.is_search);

  p_rpt_status :
  assert property (header |->
                   (head_status == StOk ?
                    (header_fields.status == StOk ||
                     (header_fields.status == StAborted && head_aborted) ||
                     (header_fields.status == StOverrun && head_overrun)) :
                    header_fields.status == head_status));

  p_rpt_token :
  assert property (header && header_fields.status != StOk |->
                   header_fields.hit_count == '0 && header_fields.flags == '0);

  // DECODE ENTRIES
  for (genvar entry = 0; entry < Entries; entry++) begin : g_entry
    logic allocated;
    logic freed;

    assign allocated = live[entry] && !prev_live[entry];
    assign freed = prev_live[entry] && !live[entry];

    p_generation :
    assert property (ent_generation[entry] ==
                     (allocated ? !prev_generation[entry] : prev_generation[entry]));

    p_command :
    assert property (dec_valid && dec_ready && dec_cmd.entry == EntIdxW'(entry) |->
                     live[entry] && commands[entry] == '0 &&
                     dec_cmd.generation == ent_generation[entry] &&
                     dec_cmd.slot == live_slot[entry]);

    p_walk :
    assert property (walk_begin && walk_entry == EntIdxW'(entry) |->
                     ent_state[entry] == EntIssued && walks[entry] == '0 &&
                     commands[entry] == 2'd1);

    p_freed :
    assert property (freed |-> (prev_walk_end[entry] && walks[entry] == 2'd1) ||
                               prev_killed[entry]);
  end

  // JOB INDEX REUSE
  logic accept;
  logic walk_idle;

  assign accept = job_valid && job_ready;
  assign walk_idle = walk_state == 4'd0 || walk_state == 4'd1;

  p_reuse_lookups :
  assert property (accept |->
                   !((look_valid || look_end) && look_job == tail_index) &&
                   !((s1_valid || s1_end) && s1_job == tail_index) &&
                   !((s2_valid || s2_end) && s2_job == tail_index));

  p_reuse_walk :
  assert property (accept |-> walk_idle || walk_node[NodeW-1:OrdinalW] != tail_index);

  for (genvar entry = 0; entry < Entries; entry++) begin : g_reuse_entry
    p_reuse_open :
    assert property (accept && (ent_state[entry] == EntPending || ent_state[entry] == EntIssued)
                     |-> ent_head[entry][NodeW-1:OrdinalW] != tail_index &&
                         ent_tail[entry][NodeW-1:OrdinalW] != tail_index);

    p_reuse_entry :
    assert property (accept && live[entry] |->
                     ent_head[entry][NodeW-1:OrdinalW] != tail_index &&
                     ent_tail[entry][NodeW-1:OrdinalW] != tail_index);
  end

  for (genvar record = 0; record < Records; record++) begin : g_reuse_record
    p_reuse_record :
    assert property (accept |-> !(rec_used[record] && rec_owner[record] == tail_index));
  end

endmodule
