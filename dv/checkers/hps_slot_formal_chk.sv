// Bound checker of hps_slot carrying the formal job-tracking and epoch properties as concurrent SVA.
module hps_slot_formal_chk
  import hps_pkg::*;
#(
    parameter int unsigned Depth = QueueDepth,
    parameter int unsigned ProgressCycles = 3,
    localparam int unsigned Records = 2 ** $clog2(Depth + 3),  // every job in flight is followed
    localparam int unsigned GenDescW = $bits(gen_desc_t),
    localparam int unsigned SrchDescW = $bits(srch_desc_t)
) (
    input logic clk,
    input logic rst_n,
    input logic slot_strobe,

    // HOST SIDE
    input logic                     gen_push_valid,
    input logic                     gen_push_ready,
    input gen_desc_t                gen_push_desc,
    input logic                     srch_push_valid,
    input logic                     srch_push_ready,
    input srch_desc_t               srch_push_desc,
    input logic       [QueueIdxW:0] gen_count,
    input logic       [QueueIdxW:0] srch_count,
    input logic       [   SeqW-1:0] gen_seq,
    input logic       [   SeqW-1:0] srch_seq,
    input logic                     abort_valid,
    input logic                     abort_ready,
    input logic       [  SlotW-1:0] abort_slot,
    input logic                     slot_load_armed,
    input logic       [  SlotW-1:0] slot_load_value,
    input logic                     slot_load_taken,
    input logic                     begin_valid,
    input logic       [  SlotW-1:0] begin_slot,
    input logic       [ EpochW-1:0] epoch,
    input logic                     late_event,
    input logic                     overrun_event,
    input logic                     pay_busy,  // generate issue waits for the payload copy

    // SNAPSHOT READS
    input logic    [UeW-1:0] cfg_gen_ue,
    input logic              cfg_gen_parity,
    input ue_cfg_t           cfg_gen,
    input logic    [UeW-1:0] cfg_srch_ue,
    input logic              cfg_srch_parity,
    input ue_cfg_t           cfg_srch,

    // SLOT BUS
    input logic              slot_start,
    input logic              slot_loaded,
    input logic  [SlotW-1:0] slot,
    input logic              fill_bank,
    input kill_t             kill,

    // DISPATCH
    input logic      gen_valid,
    input logic      gen_ready,
    input gen_job_t  gen_job,
    input logic      srch_valid,
    input logic      srch_ready,
    input srch_job_t srch_job,

    // REPORTS
    input logic            gen_rpt_valid,
    input logic            gen_rpt_ready,
    input logic [RptW-1:0] gen_rpt_data,
    input logic            gen_rpt_last,
    input logic            srch_rpt_valid,
    input logic            srch_rpt_ready,
    input logic [RptW-1:0] srch_rpt_data,
    input logic            srch_rpt_last,
    input logic            rpt_valid,
    input logic            rpt_ready,
    input logic [RptW-1:0] rpt_data,
    input logic            rpt_last,

    // INTERNAL
    input logic gen_issue,
    input logic srch_issue
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // TIMELINE MODEL
  logic abort_take;
  logic busy;
  logic begins;
  logic begin_cycle;
  logic apply_cycle;
  logic start_cycle;
  logic [SlotW-1:0] next_slot;
  logic loaded;
  logic [SlotW-1:0] model_slot;
  logic [EpochW-1:0] epoch_slot;
  logic [EpochW-1:0] epoch_before;
  logic abort_kill;
  logic abort_apply;
  logic [SlotW-1:0] aborted_slot;

  assign abort_take = abort_valid && abort_ready;

  hps_slot_formal_timeline u_timeline (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_strobe    (slot_strobe),
      .slot_load_armed(slot_load_armed),
      .slot_load_value(slot_load_value),
      .epoch          (epoch),
      .abort_take     (abort_take),
      .abort_slot     (abort_slot),
      .busy           (busy),
      .begins         (begins),
      .begin_cycle    (begin_cycle),
      .apply_cycle    (apply_cycle),
      .start_cycle    (start_cycle),
      .next_slot      (next_slot),
      .loaded         (loaded),
      .slot           (model_slot),
      .epoch_slot     (epoch_slot),
      .epoch_before   (epoch_before),
      .abort_kill     (abort_kill),
      .abort_apply    (abort_apply),
      .aborted_slot   (aborted_slot)
  );

  // GENERATE QUEUE MODEL
  logic gen_push;
  logic [SeqW-1:0] gen_pushed;
  logic [SeqW-1:0] gen_handed;
  logic [SeqW-1:0] gen_outstanding;
  logic gen_push_late;
  logic gen_hand;
  logic gen_checked;
  logic gen_head_pending;
  logic [GenDescW-1:0] gen_head_desc;
  logic [SlotW-1:0] gen_head_tag;
  logic [EpochW-1:0] gen_head_stamp;
  logic gen_head_late;
  logic gen_head_opened;
  logic gen_head_doomed;
  logic gen_head_abort_seen;
  logic gen_head_overrun_seen;
  logic gen_head_open;
  logic gen_presented;
  logic [UeW-1:0] gen_read_ue;
  logic gen_read_parity;
  ue_cfg_t gen_read_cfg;
  logic gen_prev_valid;
  logic gen_prev_ready;
  job_meta_t gen_prev_meta;
  logic [GenDescW-1:0] gen_prev_desc;
  logic [SeqW-1:0] gen_wait_cycles;
  logic gen_eligible;

  assign gen_push = gen_push_valid && gen_push_ready;

  hps_slot_formal_queue #(
      .DescW  (GenDescW),
      .Lag    (0),
      .Records(Records)
  ) u_gen_model (
      .clk              (clk),
      .rst_n            (rst_n),
      .watch            ('0),
      .busy             (busy || pay_busy),
      .begin_cycle      (begin_cycle),
      .apply_cycle      (apply_cycle),
      .next_slot        (next_slot),
      .loaded           (loaded),
      .slot             (model_slot),
      .epoch            (epoch),
      .epoch_before     (epoch_before),
      .abort_take       (abort_take),
      .abort_slot       (abort_slot),
      .abort_kill       (abort_kill),
      .abort_apply      (abort_apply),
      .push             (gen_push),
      .push_desc        (gen_push_desc),
      .count            (gen_count),
      .push_tag         (gen_push_desc.slot),
      .job_valid        (gen_valid),
      .job_ready        (gen_ready),
      .job_meta         (gen_job.meta),
      .job_desc         (gen_job.desc),
      .cfg_ue           (cfg_gen_ue),
      .cfg_parity       (cfg_gen_parity),
      .cfg              (cfg_gen),
      .pushed           (gen_pushed),
      .handed           (gen_handed),
      .outstanding      (gen_outstanding),
      .push_late        (gen_push_late),
      .hand             (gen_hand),
      .checked          (gen_checked),
      .head_pending     (gen_head_pending),
      .head_desc        (gen_head_desc),
      .head_tag         (gen_head_tag),
      .head_stamp       (gen_head_stamp),
      .head_late        (gen_head_late),
      .head_opened      (gen_head_opened),
      .head_doomed      (gen_head_doomed),
      .head_abort_seen  (gen_head_abort_seen),
      .head_overrun_seen(gen_head_overrun_seen),
      .head_open        (gen_head_open),
      .presented        (gen_presented),
      .read_ue          (gen_read_ue),
      .read_parity      (gen_read_parity),
      .read_cfg         (gen_read_cfg),
      .prev_valid       (gen_prev_valid),
      .prev_ready       (gen_prev_ready),
      .prev_meta        (gen_prev_meta),
      .prev_desc        (gen_prev_desc),
      .wait_cycles      (gen_wait_cycles),
      .eligible         (gen_eligible)
  );

  // SEARCH QUEUE MODEL
  logic srch_push;
  logic [SeqW-1:0] srch_pushed;
  logic [SeqW-1:0] srch_handed;
  logic [SeqW-1:0] srch_outstanding;
  logic srch_push_late;
  logic srch_hand;
  logic srch_checked;
  logic srch_head_pending;
  logic [SrchDescW-1:0] srch_head_desc;
  logic [SlotW-1:0] srch_head_tag;
  logic [EpochW-1:0] srch_head_stamp;
  logic srch_head_late;
  logic srch_head_opened;
  logic srch_head_doomed;
  logic srch_head_abort_seen;
  logic srch_head_overrun_seen;
  logic srch_head_open;
  logic srch_presented;
  logic [UeW-1:0] srch_read_ue;
  logic srch_read_parity;
  ue_cfg_t srch_read_cfg;
  logic srch_prev_valid;
  logic srch_prev_ready;
  job_meta_t srch_prev_meta;
  logic [SrchDescW-1:0] srch_prev_desc;
  logic [SeqW-1:0] srch_wait_cycles;
  logic srch_eligible;

  assign srch_push = srch_push_valid && srch_push_ready;

  hps_slot_formal_queue #(
      .DescW  (SrchDescW),
      .Lag    (1),
      .Records(Records)
  ) u_srch_model (
      .clk              (clk),
      .rst_n            (rst_n),
      .watch            ('0),
      .busy             (busy),
      .begin_cycle      (begin_cycle),
      .apply_cycle      (apply_cycle),
      .next_slot        (next_slot),
      .loaded           (loaded),
      .slot             (model_slot),
      .epoch            (epoch),
      .epoch_before     (epoch_before),
      .abort_take       (abort_take),
      .abort_slot       (abort_slot),
      .abort_kill       (abort_kill),
      .abort_apply      (abort_apply),
      .push             (srch_push),
      .push_desc        (srch_push_desc),
      .count            (srch_count),
      .push_tag         (srch_push_desc.slot),
      .job_valid        (srch_valid),
      .job_ready        (srch_ready),
      .job_meta         (srch_job.meta),
      .job_desc         (srch_job.desc),
      .cfg_ue           (cfg_srch_ue),
      .cfg_parity       (cfg_srch_parity),
      .cfg              (cfg_srch),
      .pushed           (srch_pushed),
      .handed           (srch_handed),
      .outstanding      (srch_outstanding),
      .push_late        (srch_push_late),
      .hand             (srch_hand),
      .checked          (srch_checked),
      .head_pending     (srch_head_pending),
      .head_desc        (srch_head_desc),
      .head_tag         (srch_head_tag),
      .head_stamp       (srch_head_stamp),
      .head_late        (srch_head_late),
      .head_opened      (srch_head_opened),
      .head_doomed      (srch_head_doomed),
      .head_abort_seen  (srch_head_abort_seen),
      .head_overrun_seen(srch_head_overrun_seen),
      .head_open        (srch_head_open),
      .presented        (srch_presented),
      .read_ue          (srch_read_ue),
      .read_parity      (srch_read_parity),
      .read_cfg         (srch_read_cfg),
      .prev_valid       (srch_prev_valid),
      .prev_ready       (srch_prev_ready),
      .prev_meta        (srch_prev_meta),
      .prev_desc        (srch_prev_desc),
      .wait_cycles      (srch_wait_cycles),
      .eligible         (srch_eligible)
  );

  // REPORT MODELS
  logic give;
  logic out_open;
  logic out_source_held;
  logic out_source;
  logic gen_out_beat;
  logic srch_out_beat;
  logic served_any;
  logic last_served_search;

  assign give = rpt_valid && rpt_ready;
  assign out_source = out_open ? out_source_held : rpt_data[3];
  assign gen_out_beat = give && !out_source;
  assign srch_out_beat = give && out_source;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_open <= 1'b0;
      out_source_held <= 1'b0;
    end else if (give) begin
      out_open <= !rpt_last;
      out_source_held <= out_source;
    end
  end

  logic gen_take;
  logic gen_open;
  logic [SeqW-1:0] gen_headers;
  logic [SeqW-1:0] gen_out_headers;
  logic [SeqW-1:0] gen_held;
  logic gen_rpt_pending;
  logic [RptW-1:0] gen_rpt_head_data;
  logic gen_rpt_head_last;
  logic gen_rpt_prev_valid;
  logic gen_rpt_prev_ready;
  logic [RptW-1:0] gen_rpt_prev_data;
  logic gen_rpt_prev_last;

  hps_slot_formal_reports u_gen_reports (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid       (gen_rpt_valid),
      .ready       (gen_rpt_ready),
      .data        (gen_rpt_data),
      .last        (gen_rpt_last),
      .out_beat    (gen_out_beat),
      .out_header  (!out_open),
      .take        (gen_take),
      .open        (gen_open),
      .headers     (gen_headers),
      .out_headers (gen_out_headers),
      .held        (gen_held),
      .head_pending(gen_rpt_pending),
      .head_data   (gen_rpt_head_data),
      .head_last   (gen_rpt_head_last),
      .prev_valid  (gen_rpt_prev_valid),
      .prev_ready  (gen_rpt_prev_ready),
      .prev_data   (gen_rpt_prev_data),
      .prev_last   (gen_rpt_prev_last)
  );

  logic srch_take;
  logic srch_open;
  logic [SeqW-1:0] srch_headers;
  logic [SeqW-1:0] srch_out_headers;
  logic [SeqW-1:0] srch_held;
  logic srch_rpt_pending;
  logic [RptW-1:0] srch_rpt_head_data;
  logic srch_rpt_head_last;
  logic srch_rpt_prev_valid;
  logic srch_rpt_prev_ready;
  logic [RptW-1:0] srch_rpt_prev_data;
  logic srch_rpt_prev_last;

  hps_slot_formal_reports u_srch_reports (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid       (srch_rpt_valid),
      .ready       (srch_rpt_ready),
      .data        (srch_rpt_data),
      .last        (srch_rpt_last),
      .out_beat    (srch_out_beat),
      .out_header  (!out_open),
      .take        (srch_take),
      .open        (srch_open),
      .headers     (srch_headers),
      .out_headers (srch_out_headers),
      .held        (srch_held),
      .head_pending(srch_rpt_pending),
      .head_data   (srch_rpt_head_data),
      .head_last   (srch_rpt_head_last),
      .prev_valid  (srch_rpt_prev_valid),
      .prev_ready  (srch_rpt_prev_ready),
      .prev_data   (srch_rpt_prev_data),
      .prev_last   (srch_rpt_prev_last)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      served_any <= 1'b0;
      last_served_search <= 1'b0;
    end else if ((gen_take && !gen_open) || (srch_take && !srch_open)) begin
      served_any <= 1'b1;
      last_served_search <= srch_take;
    end
  end

  // ENVIRONMENT
  // The models hold only while the host, the strobe source and the two
  // pipelines keep these rules of the Interface note.
  a_strobe_gap :
  assume property (slot_strobe |=> !slot_strobe [* StrobeHoldCycles]);

  a_one_request :
  assume property ((32'(gen_push_valid) + 32'(srch_push_valid) + 32'(abort_valid)) <= 1);

  a_reload_idle :
  assume property (slot_strobe && slot_load_armed && loaded |->
                   gen_outstanding == '0 && srch_outstanding == '0);

  a_gen_rpt_header :
  assume property (gen_rpt_valid && !gen_open |->
                   !gen_rpt_data[3] && gen_rpt_data[11:4] == gen_headers &&
                   gen_headers != gen_handed);

  a_srch_rpt_header :
  assume property (srch_rpt_valid && !srch_open |->
                   srch_rpt_data[3] && srch_rpt_data[11:4] == srch_headers &&
                   srch_headers != srch_handed);

  // SLOT TIMELINE
  p_load_taken :
  assert property (slot_load_taken == (slot_strobe && slot_load_armed));

  p_begin_valid :
  assert property (begin_valid == begin_cycle);

  p_begin_slot :
  assert property (begin_valid |-> begin_slot == next_slot);

  p_push_ready :
  assert property (gen_push_ready == !busy && srch_push_ready == !busy);

  p_abort_ready :
  assert property (abort_ready == !busy);

  p_slot_start :
  assert property (slot_start == start_cycle);

  p_slot_loaded :
  assert property (slot_loaded == loaded);

  p_slot_value :
  assert property (loaded |-> slot == model_slot);

  p_fill_bank :
  assert property (fill_bank == slot[0]);

  p_kill_valid :
  assert property (kill.valid == (begin_cycle || abort_kill));

  p_kill_overrun :
  assert property (begin_cycle |->
                   kill.status == StOverrun && kill.gen_en && kill.gen_slot == next_slot - 1'b1 &&
                   kill.srch_en && kill.srch_slot == next_slot - SlotW'(2));

  p_kill_abort :
  assert property (abort_kill |->
                   kill.status == StAborted && kill.gen_en && kill.gen_slot == aborted_slot &&
                   kill.srch_en && kill.srch_slot == aborted_slot);

  p_late_event :
  assert property (late_event == ((gen_push && gen_push_late) || (srch_push && srch_push_late)));

  // PBCH GENERATE CHECKS
  // A PBCH job reads no UE record and is judged on its own fields, by the
  // INVALID rules of the Interface note
  function automatic logic pbch_fields_bad(input gen_desc_t desc);
    logic [6:0] lmax_value;
    lmax_value = desc.pbch.lmax == Lmax4 ? 7'd4 : desc.pbch.lmax == Lmax8 ? 7'd8 : 7'd64;
    return desc.pbch.lmax == LmaxReserved || desc.pbch.cell_id > 10'd1007 ||
        7'(desc.pbch.ssb) >= lmax_value || (desc.pbch.kssb && desc.pbch.lmax == Lmax64) ||
        14'({desc.llr_word, 2'b00}) + 14'd864 > 14'd8192;
  endfunction

  // GENERATE QUEUE
  status_e gen_status;
  logic gen_no_ue;
  logic gen_cfg_valid;
  logic gen_cfg_invalid;
  assign gen_status = gen_job.meta.status;
  assign gen_no_ue = gen_job.desc.kind == KindPbch;
  assign gen_cfg_valid = gen_no_ue ? !pbch_fields_bad(gen_job.desc) : gen_job.meta.cfg.valid;
  assign gen_cfg_invalid = gen_no_ue ? pbch_fields_bad(gen_job.desc) : !gen_job.meta.cfg.valid;

  p_gen_no_push_in_strobe :
  assert property (!(gen_push && busy));

  p_gen_no_issue_in_strobe :
  assert property (!(gen_issue && busy));

  p_gen_outstanding :
  assert property (32'(gen_outstanding) <= Depth + 2);

  p_gen_count :
  assert property (32'(gen_count) <= Depth && 32'(gen_count) <= 32'(gen_outstanding) &&
                   32'(gen_outstanding) <= 32'(gen_count) + 2);

  p_gen_next_seq :
  assert property (gen_seq == gen_pushed);

  p_gen_seq :
  assert property (gen_hand |-> gen_job.meta.seq == gen_handed);

  p_gen_status_code :
  assert property (gen_valid |-> gen_status <= StInvalid);

  p_gen_snapshot :
  assert property (gen_presented && (gen_status == StOk || gen_status == StInvalid) |->
                   gen_read_ue == gen_job.desc.ue && gen_read_parity == gen_job.meta.epoch[0] &&
                   gen_job.meta.cfg == (gen_no_ue ? '0 : gen_read_cfg));

  p_gen_held :
  assert property (gen_valid && !gen_ready |=> gen_valid && gen_job.desc == $past(
      gen_job.desc
  ) && gen_job.meta.seq == $past(
      gen_job.meta.seq
  ) && gen_job.meta.epoch == $past(
      gen_job.meta.epoch
  ) && gen_job.meta.cfg == $past(
      gen_job.meta.cfg
  ) && (gen_status == $past(
      gen_status
  ) || ($past(
      gen_status
  ) == StOk && (gen_status == StAborted || gen_status == StOverrun))));

  p_gen_progress :
  assert property (gen_eligible && 32'(gen_wait_cycles) >= ProgressCycles - 1 |-> gen_hand);

  p_gen_pushed :
  assert property (gen_hand |-> gen_head_pending);

  p_gen_desc :
  assert property (gen_hand |-> gen_job.desc == gen_head_desc);

  p_gen_epoch :
  assert property (gen_hand |-> gen_job.meta.epoch == gen_head_stamp);

  p_gen_late :
  assert property (gen_hand |-> (gen_status == StLate) == gen_head_late);

  p_gen_ok :
  assert property (gen_hand && gen_status == StOk |->
                   !gen_head_doomed && gen_head_open && gen_job.meta.epoch == epoch_slot &&
                   gen_cfg_valid);

  p_gen_invalid :
  assert property (gen_hand && gen_status == StInvalid |->
                   !gen_head_late && gen_head_opened && gen_cfg_invalid);

  p_gen_overrun :
  assert property (gen_hand && gen_status == StOverrun |-> gen_head_overrun_seen);

  p_gen_aborted :
  assert property (gen_hand && gen_status == StAborted |-> gen_head_abort_seen);

  // SEARCH QUEUE
  status_e srch_status;
  logic srch_no_ue;
  assign srch_status = srch_job.meta.status;
  assign srch_no_ue = srch_job.desc.kind == KindPbch;

  p_srch_no_push_in_strobe :
  assert property (!(srch_push && busy));

  p_srch_no_issue_in_strobe :
  assert property (!(srch_issue && busy));

  p_srch_outstanding :
  assert property (32'(srch_outstanding) <= Depth + 2);

  p_srch_count :
  assert property (32'(srch_count) <= Depth && 32'(srch_count) <= 32'(srch_outstanding) &&
                   32'(srch_outstanding) <= 32'(srch_count) + 2);

  p_srch_next_seq :
  assert property (srch_seq == srch_pushed);

  p_srch_seq :
  assert property (srch_hand |-> srch_job.meta.seq == srch_handed);

  p_srch_status_code :
  assert property (srch_valid |-> srch_status <= StInvalid);

  p_srch_snapshot :
  assert property (srch_presented && (srch_status == StOk || srch_status == StInvalid) |->
                   srch_read_ue == srch_job.desc.ue &&
                   srch_read_parity == srch_job.meta.epoch[0] &&
                   srch_job.meta.cfg == (srch_no_ue ? '0 : srch_read_cfg));

  p_srch_held :
  assert property (srch_valid && !srch_ready |=> srch_valid && srch_job.desc == $past(
      srch_job.desc
  ) && srch_job.meta.seq == $past(
      srch_job.meta.seq
  ) && srch_job.meta.epoch == $past(
      srch_job.meta.epoch
  ) && srch_job.meta.cfg == $past(
      srch_job.meta.cfg
  ) && (srch_status == $past(
      srch_status
  ) || ($past(
      srch_status
  ) == StOk && (srch_status == StAborted || srch_status == StOverrun))));

  p_srch_progress :
  assert property (srch_eligible && 32'(srch_wait_cycles) >= ProgressCycles - 1 |-> srch_hand);

  p_srch_pushed :
  assert property (srch_hand |-> srch_head_pending);

  p_srch_desc :
  assert property (srch_hand |-> srch_job.desc == srch_head_desc);

  p_srch_epoch :
  assert property (srch_hand |-> srch_job.meta.epoch == srch_head_stamp);

  p_srch_late :
  assert property (srch_hand |-> (srch_status == StLate) == srch_head_late);

  p_srch_ok :
  assert property (srch_hand && srch_status == StOk |->
                   !srch_head_doomed && srch_head_open &&
                   srch_job.meta.epoch == epoch_before &&
                   (srch_no_ue || srch_job.meta.cfg.valid));

  p_srch_invalid :
  assert property (srch_hand && srch_status == StInvalid |->
                   !srch_head_late && srch_head_opened && !srch_no_ue &&
                   !srch_job.meta.cfg.valid);

  p_srch_overrun :
  assert property (srch_hand && srch_status == StOverrun |-> srch_head_overrun_seen);

  p_srch_aborted :
  assert property (srch_hand && srch_status == StAborted |-> srch_head_abort_seen);

  // REPORT MERGE
  p_rpt_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !rpt_valid);

  p_rpt_held :
  assert property (rpt_valid && !rpt_ready |=> rpt_valid && rpt_data == $past(
      rpt_data
  ) && rpt_last == $past(
      rpt_last
  ));

  p_rpt_gen_beat :
  assert property (gen_out_beat |->
                   gen_rpt_pending && rpt_data == gen_rpt_head_data &&
                   rpt_last == gen_rpt_head_last);

  p_rpt_srch_beat :
  assert property (srch_out_beat |->
                   srch_rpt_pending && rpt_data == srch_rpt_head_data &&
                   rpt_last == srch_rpt_head_last);

  p_rpt_held_beats :
  assert property (32'(gen_held) + 32'(srch_held) <= 2);

  p_merge_one :
  assert property (!(gen_take && srch_take));

  p_merge_boundary :
  assert property (!(gen_take && srch_open) && !(srch_take && gen_open));

  p_merge_turn :
  assert property (served_any && gen_rpt_valid && srch_rpt_valid && !gen_open && !srch_open &&
                   (gen_take || srch_take) |-> srch_take == !last_served_search);

  p_merge_progress :
  assert property ($past(
      rpt_ready
  ) && ((gen_rpt_valid && !srch_open) || (srch_rpt_valid && !gen_open)) |-> gen_take || srch_take);

  p_overrun_event :
  assert property (overrun_event == (give && !out_open && rpt_data[2:0] == StOverrun));

endmodule
