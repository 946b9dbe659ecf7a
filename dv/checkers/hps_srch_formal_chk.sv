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
    localparam int unsigned JobRecords = 2 ** $clog2(Jobs + 1),  // every job held is followed
    localparam int unsigned Nodes      = 1 << NodeW,
    localparam int unsigned CountW     = NodeW + 1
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
    input logic [Records-1:0][JobIdxW-1:0] rec_owner,

    // JOB TABLE
    input logic    [   Jobs-1:0]               job_occupied,
    input logic    [   Jobs-1:0]               job_enum_done,
    input status_e [   Jobs-1:0]               job_status,
    input logic    [   Jobs-1:0][   SlotW-1:0] job_slot,
    input logic    [   Jobs-1:0][OrdinalW-1:0] job_created,
    input logic    [   Jobs-1:0][OrdinalW-1:0] job_walked,
    input logic    [JobIdxW-1:0]               head_index,
    input logic    [   Jobs-1:0]               walk_held,
    input logic    [        4:0]               rpt_state,

    // UCI RESULT STORE
    input logic                                      store_take,
    input logic [UciStoreIdxW-1:0]                   store_index,
    input logic [JobIdxW-1:0]                        store_job,
    input logic                                      store_release,
    input logic [UciStoreIdxW-1:0]                   store_release_index,
    input logic [UciStoreEntries-1:0]                store_used_now,
    input logic                                      release_valid,

    // LOOKUP PIPELINE
    input logic                    enum_run,
    input logic                    enum_first,
    input logic     [ JobIdxW-1:0] enum_job,
    input logic     [   SlotW-1:0] enum_slot,
    input logic                    cand_valid,
    input logic                    cand_end,
    input logic                    cand_first,
    input logic     [ JobIdxW-1:0] cand_job,
    input dec_key_t                cand_key,
    input dec_key_t                look_key,
    input logic     [OrdinalW-1:0] look_ord,
    input logic     [OrdinalW-1:0] ord_next,
    input dec_key_t                s1_key,
    input logic     [OrdinalW-1:0] s1_ord,
    input logic     [ Entries-1:0] s1_equal,
    input logic     [ Entries-1:0] changed,
    input dec_key_t                s2_key,
    input logic     [OrdinalW-1:0] s2_ord,
    input logic                    s2_match,
    input logic     [ EntIdxW-1:0] s2_entry,
    input logic                    last_alloc_valid,
    input logic     [ EntIdxW-1:0] last_alloc_entry,
    input dec_key_t                last_alloc_key,

    // CONSUMER LISTS
    input logic                       commit_alloc,
    input logic                       commit_append,
    input logic         [EntIdxW-1:0] alloc_entry,
    input logic         [EntIdxW-1:0] commit_entry,
    input logic         [  NodeW-1:0] commit_node,
    input entry_state_e [Entries-1:0] ent_state_next,
    input logic                       link_write,
    input logic         [  NodeW-1:0] link_write_node,
    input logic         [  NodeW-1:0] link_write_next,
    input logic         [  NodeW-1:0] link_mem       [1 << NodeW],
    input logic         [  NodeW-1:0] link_rdata,
    input logic         [JobIdxW-1:0] walk_job,
    input logic         [  NodeW-1:0] walk_tail,
    input logic                       link_pending,
    input logic                       link_capture,
    input logic                       link_have,
    input logic         [  NodeW-1:0] next_node,

    // PBCH HYPOTHESES
    input logic                      bch_valid,
    input logic        [JobIdxW-1:0] bch_job,
    input logic        [PbchNuW-1:0] bch_nu,
    input kind_e       [   Jobs-1:0] job_kind,
    input pbch_dec_t   [   Jobs-1:0] job_pbch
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
  logic head_invalid;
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

  // JOBS AND REPORTS
  p_rpt_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !rpt_valid);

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
  assert property (rpt_valid && !open |->
                   rpt_last == (header_fields.kind == KindPdcch && header_fields.hit_count == '0));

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
                    ((header_fields.status == StOk && !head_invalid) ||
                     (header_fields.status == StInvalid && head_invalid) ||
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

  // CONSUMER LISTS
  // The list lemmas of the proof, which make the reuse group inductive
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
  logic [JobIdxW-1:0] cursor_job;
  logic walk_active;
  logic walk_on_member;
  logic walk_past_member;
  logic walk_reading;
  logic cand_any;
  logic look_any;
  logic s1_any;
  logic s2_any;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      freed_now[entry] = ent_state[entry] != EntFree && ent_state_next[entry] == EntFree;
    end
  end

  assign cursor_job = walk_node[NodeW-1:OrdinalW];
  assign walk_active = !walk_idle;
  assign walk_on_member = walk_state >= WalkEval && walk_state <= WalkList
      || walk_state == WalkUciWord || walk_state == WalkUciDone
      || walk_state == WalkBchPick || walk_state == WalkBchDone;
  assign walk_past_member = walk_state == WalkNext || walk_state == WalkRelease;
  assign walk_reading = walk_state > WalkEval && walk_state < WalkRelease;
  assign cand_any = cand_valid || cand_end;
  assign look_any = look_valid || look_end;
  assign s1_any = s1_valid || s1_end;
  assign s2_any = s2_valid || s2_end;

  hps_srch_formal_lists #(
      .Jobs    (Jobs),
      .Entries (Entries),
      .OrdinalW(OrdinalW)
  ) u_lists (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept       (accept),
      .accept_job   (tail_index),
      .lookup_valid (s2_valid),
      .lookup_job   (s2_job),
      .lookup_ord   (s2_ord),
      .commit_alloc (commit_alloc),
      .commit_append(commit_append),
      .commit_entry (commit_alloc ? alloc_entry : commit_entry),
      .commit_node  (commit_node),
      .freed        (freed_now),
      .walk_list    (walk_state == WalkList || walk_state == WalkUciDone
                     || walk_state == WalkBchDone),
      .walk_entry   (walk_entry),
      .walk_node    (walk_node),
      .member       (member),
      .member_entry (member_entry),
      .rank         (rank),
      .first_rank   (first_rank),
      .next_rank    (next_rank),
      .ord_floor    (ord_floor),
      .entry_records(entry_records),
      .job_records  (job_records)
  );

  function automatic logic [NodeW-1:0] link_of(input logic [NodeW-1:0] node);
    return link_write && link_write_node == node ? link_write_next : link_mem[node];
  endfunction

  // The helpers read module signals, so they are called from always_comb,
  // whose sensitivity covers what a called function reads.
  logic [NodeW-1:0] cursor_link;

  always_comb begin
    cursor_link = link_of(walk_node);
  end

  function automatic logic job_open(input logic [JobIdxW-1:0] job);
    return job_occupied[job] && !job_enum_done[job];
  endfunction

  function automatic logic lookup_fresh(input logic [JobIdxW-1:0] job, input logic [SlotW-1:0] slot,
                                        input logic [OrdinalW-1:0] ordinal);
    return slot == job_slot[job] && {1'b0, ordinal} >= ord_floor[job];
  endfunction

  function automatic logic entry_open(input logic [EntIdxW-1:0] entry);
    return ent_state[entry] == EntPending || ent_state[entry] == EntIssued;
  endfunction

  // Lookup pipeline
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
    look_fresh = lookup_fresh(look_job, look_key.slot, look_ord);
    s1_fresh = lookup_fresh(s1_job, s1_key.slot, s1_ord);
    s2_fresh = lookup_fresh(s2_job, s2_key.slot, s2_ord);
  end

  l_reuse_run :
  assert property (enum_run |-> enum_open && enum_slot == job_slot[enum_job]);

  l_reuse_cand :
  assert property (cand_any |-> cand_open && (!cand_valid || cand_key.slot == job_slot[cand_job]));

  l_reuse_look :
  assert property (look_any |-> look_open && (!look_valid || look_fresh));

  l_reuse_s1 :
  assert property (s1_any |-> s1_open && (!s1_valid || s1_fresh));

  l_reuse_s2 :
  assert property (s2_any |-> s2_open && (!s2_valid || s2_fresh));

  function automatic logic matches_current();
    for (int entry = 0; entry < Entries; entry++) begin
      if (s1_equal[entry] && !changed[entry] && !(entry_open(
              EntIdxW'(entry)
          ) && ent_key[entry] == s1_key)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  l_reuse_equal :
  assert property (s1_valid |-> matches_current());

  l_reuse_match :
  assert property (s2_valid && s2_match && entry_open(s2_entry) |-> ent_key[s2_entry] == s2_key);

  l_reuse_bypass :
  assert property (last_alloc_valid |-> ent_key[last_alloc_entry] == last_alloc_key);

  l_reuse_order_s1 :
  assert property (s1_valid && s2_valid && s1_job == s2_job |-> s2_ord < s1_ord);

  l_reuse_order_look :
  assert property ((look_valid && s1_valid && look_job == s1_job |-> s1_ord < look_ord) and
                   (look_valid && s2_valid && look_job == s2_job |-> s2_ord < look_ord));

  l_reuse_order_next :
  assert property (cand_valid && !cand_first |->
                   {1'b0, ord_next} >= ord_floor[cand_job] &&
                   (!(look_valid && look_job == cand_job) || ord_next > look_ord) &&
                   (!(s1_valid && s1_job == cand_job) || ord_next > s1_ord) &&
                   (!(s2_valid && s2_job == cand_job) || ord_next > s2_ord));

  l_reuse_first :
  assert property (cand_valid && cand_first |->
                   ord_floor[cand_job] == '0 && !(look_any && look_job == cand_job) &&
                   !(s1_any && s1_job == cand_job) && !(s2_any && s2_job == cand_job));

  l_reuse_start :
  assert property (enum_run && enum_first |->
                   ord_floor[enum_job] == '0 && !(cand_any && cand_job == enum_job) &&
                   !(look_any && look_job == enum_job) && !(s1_any && s1_job == enum_job) &&
                   !(s2_any && s2_job == enum_job));

  l_reuse_running :
  assert property (enum_run && !enum_first |-> cand_valid && !cand_end && cand_job == enum_job);

  l_reuse_end_s2 :
  assert property (s2_end |->
                   !((s1_any && s1_job == s2_job) || (look_any && look_job == s2_job) ||
                     (cand_any && cand_job == s2_job) || (enum_run && enum_job == s2_job)));

  l_reuse_end_s1 :
  assert property (s1_end |->
                   !((look_any && look_job == s1_job) || (cand_any && cand_job == s1_job) ||
                     (enum_run && enum_job == s1_job)));

  l_reuse_end_look :
  assert property (look_end |->
                   !((cand_any && cand_job == look_job) || (enum_run && enum_job == look_job)));

  l_reuse_end_cand :
  assert property (cand_end |-> !(enum_run && enum_job == cand_job));

  // Records, jobs and entries
  // At the full sizes every lemma of this group is one assertion over the
  // whole table, which keeps the simulation model small.
  function automatic logic members_live();
    logic [JobIdxW-1:0] job;
    for (int node = 0; node < Nodes; node++) begin
      job = JobIdxW'(node >> OrdinalW);
      if (member[node] &&
          !(job_occupied[job] && job_status[job] == StOk &&
            ent_key[member_entry[node]].slot == job_slot[job] &&
            (OrdinalW + 1)'(node & ((1 << OrdinalW) - 1)) < ord_floor[job])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic ranks_spanned();
    for (int node = 0; node < Nodes; node++) begin
      if (member[node] &&
          !(first_rank[member_entry[node]] <= rank[node] &&
            rank[node] < next_rank[member_entry[node]])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic links_followed();
    logic [NodeW-1:0] successor;
    for (int node = 0; node < Nodes; node++) begin
      successor = link_of(NodeW'(node));
      if (member[node] && rank[node] + 1'b1 != next_rank[member_entry[node]] &&
          !(member[successor] && member_entry[successor] == member_entry[node] &&
            rank[successor] == rank[node] + 1'b1)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic jobs_counted();
    for (int job = 0; job < Jobs; job++) begin
      if (job_occupied[job] && job_status[job] == StOk &&
          CountW'(job_created[job]) != CountW'(job_walked[job]) + job_records[job]) begin
        return 1'b0;
      end
      if (!(ord_floor[job] < (1 << OrdinalW) && {1'b0, job_created[job]} <= ord_floor[job])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic entries_spanned();
    for (int entry = 0; entry < Entries; entry++) begin
      if (!(first_rank[entry] <= next_rank[entry] &&
            entry_records[entry] == next_rank[entry] - first_rank[entry])) begin
        return 1'b0;
      end
      if (ent_state[entry] == EntFree && entry_records[entry] != '0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic lists_headed();
    logic [NodeW-1:0] head_node;
    logic [NodeW-1:0] tail_node;
    for (int entry = 0; entry < Entries; entry++) begin
      head_node = ent_head[entry];
      tail_node = ent_tail[entry];
      if (entry_open(
              EntIdxW'(entry)
          ) && !(first_rank[entry] == '0 && entry_records[entry] != '0 && member[head_node] &&
                 member_entry[head_node] == EntIdxW'(entry) && rank[head_node] == '0)) begin
        return 1'b0;
      end
      if (entry_records[entry] != '0 &&
          !(member[tail_node] && member_entry[tail_node] == EntIdxW'(entry) &&
            rank[tail_node] + 1'b1 == next_rank[entry])) begin
        return 1'b0;
      end
      if (ent_state[entry] == EntWalking &&
          !(((member[head_node] && member_entry[head_node] == EntIdxW'(entry)) ||
             walk_held[head_node[NodeW-1:OrdinalW]]) &&
            ((member[tail_node] && member_entry[tail_node] == EntIdxW'(entry)) ||
             walk_held[tail_node[NodeW-1:OrdinalW]]))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  l_reuse_member :
  assert property (members_live());

  l_reuse_rank :
  assert property (ranks_spanned());

  l_reuse_link :
  assert property (links_followed());

  l_reuse_count :
  assert property (jobs_counted());

  l_reuse_span :
  assert property (entries_spanned());

  l_reuse_ends :
  assert property (lists_headed());

  // The walking entry is the walk's own
  l_reuse_walk_first :
  assert property (walk_on_member |->
                   ent_state[walk_entry] == EntWalking && member[walk_node] &&
                   member_entry[walk_node] == walk_entry &&
                   rank[walk_node] == first_rank[walk_entry]);

  l_reuse_walk_next :
  assert property (walk_state == WalkNext |->
                   ent_state[walk_entry] == EntWalking &&
                   entry_records[walk_entry] != '0 && member[cursor_link] &&
                   member_entry[cursor_link] == walk_entry &&
                   rank[cursor_link] == first_rank[walk_entry]);

  l_reuse_walk_last :
  assert property (walk_state == WalkRelease |->
                   ent_state[walk_entry] == EntWalking &&
                   entry_records[walk_entry] == '0);

  // Walk position and link read
  l_reuse_walk_job :
  assert property (walk_active && walk_state != WalkEval |-> walk_job == cursor_job);

  l_reuse_walk_held :
  assert property (walk_past_member |-> walk_held[cursor_job] && !member[walk_node]);

  l_reuse_walk_tail :
  assert property (walk_active |-> walk_tail == ent_tail[walk_entry]);

  l_reuse_walk_ord :
  assert property (walk_active |-> {1'b0, walk_node[OrdinalW-1:0]} < ord_floor[cursor_job]);

  l_reuse_link_last :
  assert property (walk_active && walk_state != WalkEval && walk_node == walk_tail &&
                   ent_key[walk_entry].kind == KindPdcch |->
                   !(link_pending || link_capture || link_have));

  l_reuse_link_one :
  assert property (walk_reading && walk_node != walk_tail |->
                   2'(link_pending) + 2'(link_capture) + 2'(link_have) == 2'd1);

  l_reuse_link_data :
  assert property ((walk_reading && link_capture |-> link_rdata == link_mem[walk_node]) and
                   (walk_reading && link_have |-> next_node == link_mem[walk_node]));

  l_reuse_link_write :
  assert property (link_write && walk_active |-> walk_node != link_write_node);

  l_reuse_report :
  assert property (rpt_state != 5'd0 |-> job_records[head_index] == '0 && job_enum_done[head_index]);

  function automatic logic records_owned();
    for (int record = 0; record < Records; record++) begin
      if (rec_used[record] && !job_occupied[rec_owner[record]]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  l_reuse_owner :
  assert property (records_owned());

  // UCI RESULT STORE
  // A model of the store entries: the job index that took each one. An entry
  // is taken only while free, released only by the report of its own job,
  // and a job slot is released only with its entry.
  logic [UciStoreEntries-1:0] store_used;
  logic [UciStoreEntries-1:0][JobIdxW-1:0] store_owner;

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
        store_owner[store_index] <= store_job;
      end
    end
  end

  p_store_take :
  assert property (store_take |-> !store_used[store_index]);

  p_store_release :
  assert property (store_release |-> store_used[store_release_index] &&
                   store_owner[store_release_index] == head_index && release_valid);

  p_store_used :
  assert property (store_used_now == store_used);

  p_uci_alone :
  assert property (commit_append |-> ent_key[commit_entry].kind == KindPdcch);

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

  p_bch_key :
  assert property (look_valid && look_key.kind == KindPbch |->
                   bch_key_ok(look_key, look_job) && job_kind[look_job] == KindPbch &&
                   job_pbch[look_job].mask[look_key.cce[PbchNuW-1:0]]);

  p_bch_hit :
  assert property (commit_append |-> s2_key.kind == KindPdcch);

  p_bch_hand :
  assert property (bch_valid |->
                   ent_key[walk_entry].kind == KindPbch &&
                   bch_job == bch_owner(ent_key[walk_entry]) &&
                   bch_nu == ent_key[walk_entry].cce[PbchNuW-1:0]);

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
    end else if (walk_begin && ent_key[walk_entry].kind == KindPbch) begin
      bch_walk_on <= !kill_hits(kill, ent_key[walk_entry].slot);
      bch_walk_age <= '0;
      bch_walk_entry <= walk_entry;
    end else if (bch_walk_on) begin
      bch_walk_on <= bch_walk_age != 2'd3 && !kill_hits(kill, ent_key[bch_walk_entry].slot);
      bch_walk_age <= bch_walk_age + 1'b1;
    end
  end

  p_bch_freed :
  assert property (bch_walk_on && bch_walk_age == 2'd3 |-> !live[bch_walk_entry]);

  for (genvar entry = 0; entry < Entries; entry++) begin : g_bch_entry
    p_bch_owner :
    assert property (ent_state[entry] != EntFree && ent_key[entry].kind == KindPbch |->
                     bch_key_ok(ent_key[entry], ent_head[entry][NodeW-1:OrdinalW]) &&
                     ent_tail[entry] == ent_head[entry]);
  end

  for (genvar entry = 0; entry < UciStoreEntries; entry++) begin : g_store
    p_store_kept :
    assert property (release_valid && store_used[entry] && store_owner[entry] == head_index |->
                     store_release && store_release_index == UciStoreIdxW'(entry));

    p_store_owner_held :
    assert property (store_used[entry] |-> job_occupied[store_owner[entry]]);

    p_store_reuse :
    assert property (job_valid && job_ready |->
                     !(store_used[entry] && store_owner[entry] == tail_index));

    for (genvar other = entry + 1; other < UciStoreEntries; other++) begin : g_pair
      p_store_distinct :
      assert property (store_used[entry] && store_used[other] |->
                       store_owner[entry] != store_owner[other]);
    end
  end

endmodule
