module hps_slot_formal
  import hps_pkg::*;
#(
    parameter int unsigned Depth = 2,
    parameter int unsigned StrobeGap = 8,
    parameter int unsigned ProgressCycles = 3
) (
    input logic clk,
    input logic rst_n,
    input logic slot_strobe,

    // HOST SIDE
    input logic                   gen_push_valid,
    input gen_desc_t              gen_push_desc,
    input logic                   srch_push_valid,
    input srch_desc_t             srch_push_desc,
    input logic                   abort_valid,
    input logic       [SlotW-1:0] abort_slot,
    input logic                   slot_load_armed,
    input logic       [SlotW-1:0] slot_load_value,
    input logic                   commit,
    input ue_cfg_t                gen_cfg,
    input ue_cfg_t                srch_cfg,

    // PIPELINES
    input logic            gen_job_ready,
    input logic            srch_job_ready,
    input logic            gen_rpt_valid,
    input logic [RptW-1:0] gen_rpt_data,
    input logic            gen_rpt_last,
    input logic            srch_rpt_valid,
    input logic [RptW-1:0] srch_rpt_data,
    input logic            srch_rpt_last,
    input logic            rpt_out_ready,

    // JOB NUMBERS FOLLOWED, HELD FOR THE WHOLE TRACE
    input logic [SeqW-1:0] gen_watch,
    input logic [SeqW-1:0] srch_watch
);

  // START
  // The initial values below exist for the proof only, to force a reset in
  // the first cycle. Every later cycle may reset again.
  logic initial_cycle = 1'b1;
  logic reset_done = 1'b0;
  logic checking;

  always_ff @(posedge clk) begin
    initial_cycle <= 1'b0;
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
    end
  end

  logic [SeqW-1:0] gen_watch_first;
  logic [SeqW-1:0] srch_watch_first;

  always_ff @(posedge clk) begin
    gen_watch_first  <= gen_watch;
    srch_watch_first <= srch_watch;
  end

  always_comb begin
    if (!initial_cycle) begin
      a_gen_watch_held : assume (gen_watch == gen_watch_first);
      a_srch_watch_held : assume (srch_watch == srch_watch_first);
    end
  end

  // PBCH GENERATE CHECKS
  // The INVALID rules of a PBCH generate job, as the Interface note gives
  // them; false for every other kind
  function automatic logic pbch_fields_bad(input gen_desc_t desc);
    logic [6:0] lmax_value;
    lmax_value = desc.pbch.lmax == Lmax4 ? 7'd4 : desc.pbch.lmax == Lmax8 ? 7'd8 : 7'd64;
    return desc.kind == KindPbch &&
        (desc.pbch.lmax == LmaxReserved || desc.pbch.cell_id > 10'd1007 ||
         7'(desc.pbch.ssb) >= lmax_value || (desc.pbch.kssb && desc.pbch.lmax == Lmax64) ||
         14'({desc.llr_word, 2'b00}) + 14'd864 > 14'd8192);
  endfunction

  // DESIGN
  hps_host_if host ();
  hps_cfg_if cfg_gen ();
  hps_cfg_if cfg_srch ();
  hps_slot_if slot_bus ();
  hps_gen_job_if gen_job ();
  hps_srch_job_if srch_job ();
  hps_rpt_if gen_rpt ();
  hps_rpt_if srch_rpt ();
  hps_rpt_if rpt_out ();
  hps_pay_if pay ();

  logic [EpochW-1:0] epoch;

  assign host.gen_push_valid = gen_push_valid;
  assign host.gen_push_desc = gen_push_desc;
  assign host.srch_push_valid = srch_push_valid;
  assign host.srch_push_desc = srch_push_desc;
  assign host.abort_valid = abort_valid;
  assign host.abort_slot = abort_slot;
  assign host.slot_load_armed = slot_load_armed;
  assign host.slot_load_value = slot_load_value;
  assign host.epoch = epoch;
  assign host.uci_payload = '0;
  assign pay.rd_en = 1'b0;
  assign pay.rd_entry = '0;
  assign pay.rd_word = '0;
  assign pay.release_valid = 1'b0;
  assign pay.release_entry = '0;
  assign cfg_gen.cfg = gen_cfg;
  assign cfg_srch.cfg = srch_cfg;
  assign gen_job.ready = gen_job_ready;
  assign srch_job.ready = srch_job_ready;
  assign gen_rpt.valid = gen_rpt_valid;
  assign gen_rpt.data = gen_rpt_data;
  assign gen_rpt.last = gen_rpt_last;
  assign srch_rpt.valid = srch_rpt_valid;
  assign srch_rpt.data = srch_rpt_data;
  assign srch_rpt.last = srch_rpt_last;
  assign rpt_out.ready = rpt_out_ready;

  hps_slot #(
      .Depth(Depth)
  ) u_dut (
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

  // EPOCH COUNTER
  // The register file commits in the begin cycle when a commit is due, so the
  // epoch moves by one at the end of that cycle and at no other time.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch <= '0;
    end else if (host.begin_valid && commit) begin
      epoch <= epoch + 1'b1;
    end
  end

  // TIMELINE MODEL
  logic abort_take;
  logic tl_busy;
  logic tl_begins;
  logic tl_begin_cycle;
  logic tl_apply_cycle;
  logic tl_start_cycle;
  logic [SlotW-1:0] tl_next_slot;
  logic tl_loaded;
  logic [SlotW-1:0] tl_slot;
  logic [EpochW-1:0] tl_epoch_slot;
  logic [EpochW-1:0] tl_epoch_before;
  logic tl_abort_kill;
  logic tl_abort_apply;
  logic [SlotW-1:0] tl_aborted_slot;

  assign abort_take = host.abort_valid && host.abort_ready;

  hps_slot_formal_timeline u_timeline (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_strobe    (slot_strobe),
      .slot_load_armed(slot_load_armed),
      .slot_load_value(slot_load_value),
      .epoch          (epoch),
      .abort_take     (abort_take),
      .abort_slot     (abort_slot),
      .busy           (tl_busy),
      .begins         (tl_begins),
      .begin_cycle    (tl_begin_cycle),
      .apply_cycle    (tl_apply_cycle),
      .start_cycle    (tl_start_cycle),
      .next_slot      (tl_next_slot),
      .loaded         (tl_loaded),
      .slot           (tl_slot),
      .epoch_slot     (tl_epoch_slot),
      .epoch_before   (tl_epoch_before),
      .abort_kill     (tl_abort_kill),
      .abort_apply    (tl_abort_apply),
      .aborted_slot   (tl_aborted_slot)
  );

  // QUEUE MODELS AND CHECKS
  localparam int unsigned GenDescW = $bits(gen_desc_t);
  localparam int unsigned SrchDescW = $bits(srch_desc_t);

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

  assign gen_push = host.gen_push_valid && host.gen_push_ready;

  hps_slot_formal_queue #(
      .DescW  (GenDescW),
      .Lag    (0),
      .Records(1)
  ) u_gen_model (
      .clk              (clk),
      .rst_n            (rst_n),
      .watch            (gen_watch),
      .busy             (tl_busy),
      .begin_cycle      (tl_begin_cycle),
      .apply_cycle      (tl_apply_cycle),
      .next_slot        (tl_next_slot),
      .loaded           (tl_loaded),
      .slot             (tl_slot),
      .epoch            (epoch),
      .epoch_before     (tl_epoch_before),
      .abort_take       (abort_take),
      .abort_slot       (abort_slot),
      .abort_kill       (tl_abort_kill),
      .abort_apply      (tl_abort_apply),
      .push             (gen_push),
      .push_desc        (gen_push_desc),
      .count            (host.gen_count),
      .push_tag         (gen_push_desc.slot),
      .job_valid        (gen_job.valid),
      .job_ready        (gen_job.ready),
      .job_meta         (gen_job.job.meta),
      .job_desc         (gen_job.job.desc),
      .cfg_ue           (cfg_gen.ue),
      .cfg_parity       (cfg_gen.parity),
      .cfg              (cfg_gen.cfg),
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

  logic [SlotW-1:0] gen_word_tag[Depth];
  logic [SlotW-1:0] gen_read_word_tag;
  logic [UeW-1:0] gen_word_ue[Depth];
  logic gen_word_no_ue[Depth];
  logic gen_word_invalid[Depth];

  for (genvar index = 0; index < Depth; index++) begin : g_gen_word
    gen_desc_t word_desc;
    assign word_desc = u_dut.u_gen_queue.u_ram.mem[index][GenDescW-1:0];
    assign gen_word_tag[index] = word_desc.slot;
    assign gen_word_ue[index] = word_desc.ue;
    assign gen_word_no_ue[index] = word_desc.kind == KindPbch;
    assign gen_word_invalid[index] = pbch_fields_bad(word_desc);
  end

  gen_desc_t gen_read_desc;
  assign gen_read_desc = u_dut.u_gen_queue.rd_entry[GenDescW-1:0];
  assign gen_read_word_tag = gen_read_desc.slot;

  hps_slot_formal_check #(
      .Depth         (Depth),
      .DescW         (GenDescW),
      .Lag           (0),
      .ProgressCycles(ProgressCycles)
  ) u_gen_check (
      .checking          (checking),
      .busy              (tl_busy),
      .loaded            (tl_loaded),
      .slot              (tl_slot),
      .epoch_slot        (tl_epoch_slot),
      .epoch_before      (tl_epoch_before),
      .apply_cycle       (tl_apply_cycle),
      .abort_kill        (tl_abort_kill),
      .abort_apply       (tl_abort_apply),
      .aborted_slot      (tl_aborted_slot),
      .push              (gen_push),
      .count             (host.gen_count),
      .next_seq          (host.gen_seq),
      .job_valid         (gen_job.valid),
      .job_meta          (gen_job.job.meta),
      .job_desc          (gen_job.job.desc),
      .job_tag           (gen_job.job.desc.slot),
      .job_ue            (gen_job.job.desc.ue),
      .job_no_ue         (gen_job.job.desc.kind == KindPbch),
      .job_fields_bad    (pbch_fields_bad(gen_job.job.desc)),
      .watch             (gen_watch),
      .pushed            (gen_pushed),
      .handed            (gen_handed),
      .outstanding       (gen_outstanding),
      .hand              (gen_hand),
      .checked           (gen_checked),
      .head_pending      (gen_head_pending),
      .head_desc         (gen_head_desc),
      .head_stamp        (gen_head_stamp),
      .head_late         (gen_head_late),
      .head_opened       (gen_head_opened),
      .head_doomed       (gen_head_doomed),
      .head_abort_seen   (gen_head_abort_seen),
      .head_overrun_seen (gen_head_overrun_seen),
      .head_open         (gen_head_open),
      .presented         (gen_presented),
      .read_ue           (gen_read_ue),
      .read_parity       (gen_read_parity),
      .read_cfg          (gen_read_cfg),
      .prev_valid        (gen_prev_valid),
      .prev_ready        (gen_prev_ready),
      .prev_meta         (gen_prev_meta),
      .prev_desc         (gen_prev_desc),
      .wait_cycles       (gen_wait_cycles),
      .eligible          (gen_eligible),
      .watch_pending     (u_gen_model.pending[0]),
      .watch_seq         (u_gen_model.seq_rec[0]),
      .watch_desc        (u_gen_model.desc_rec[0]),
      .watch_tag         (u_gen_model.tag_rec[0]),
      .watch_stamp       (u_gen_model.stamp_rec[0]),
      .watch_late        (u_gen_model.late_rec[0]),
      .watch_opened      (u_gen_model.opened_rec[0]),
      .watch_doomed      (u_gen_model.doomed_rec[0]),
      .watch_abort_seen  (u_gen_model.abort_seen_rec[0]),
      .watch_abort_mark  (u_gen_model.abort_mark_rec[0]),
      .watch_overrun_seen(u_gen_model.overrun_seen_rec[0]),
      .issue             (u_dut.u_gen_queue.issue),
      .wr_ptr            (u_dut.u_gen_queue.wr_ptr),
      .rd_ptr            (u_dut.u_gen_queue.rd_ptr),
      .entry_valid       (u_dut.u_gen_queue.entry_valid),
      .entry_open        (u_dut.u_gen_queue.entry_open),
      .flag_overrun      (u_dut.u_gen_queue.flag_overrun),
      .flag_abort        (u_dut.u_gen_queue.flag_abort),
      .entry_tag         (u_dut.u_gen_queue.entry_tag),
      .entry_epoch       (u_dut.u_gen_queue.entry_epoch),
      .entry_status      (u_dut.u_gen_queue.entry_status),
      .entry_word        (u_dut.u_gen_queue.u_ram.mem),
      .word_tag          (gen_word_tag),
      .word_ue           (gen_word_ue),
      .word_no_ue        (gen_word_no_ue),
      .word_invalid      (gen_word_invalid),
      .read_valid        (u_dut.u_gen_queue.read_valid),
      .read_tag          (u_dut.u_gen_queue.read_tag),
      .read_epoch        (u_dut.u_gen_queue.read_epoch),
      .read_status       (u_dut.u_gen_queue.read_status),
      .read_word         (u_dut.u_gen_queue.rd_entry),
      .read_word_tag     (gen_read_word_tag),
      .read_word_ue      (gen_read_desc.ue),
      .read_word_no_ue   (gen_read_desc.kind == KindPbch),
      .read_word_invalid (pbch_fields_bad(gen_read_desc)),
      .out_valid         (u_dut.u_gen_queue.out_valid),
      .out_tag           (u_dut.u_gen_queue.out_tag)
  );

  always_comb begin
    if (checking) begin
      c_pbch_invalid :
      cover (gen_hand && gen_job.job.meta.status == StInvalid && pbch_fields_bad(gen_job.job.desc));
    end
  end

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

  assign srch_push = host.srch_push_valid && host.srch_push_ready;

  hps_slot_formal_queue #(
      .DescW  (SrchDescW),
      .Lag    (1),
      .Records(1)
  ) u_srch_model (
      .clk              (clk),
      .rst_n            (rst_n),
      .watch            (srch_watch),
      .busy             (tl_busy),
      .begin_cycle      (tl_begin_cycle),
      .apply_cycle      (tl_apply_cycle),
      .next_slot        (tl_next_slot),
      .loaded           (tl_loaded),
      .slot             (tl_slot),
      .epoch            (epoch),
      .epoch_before     (tl_epoch_before),
      .abort_take       (abort_take),
      .abort_slot       (abort_slot),
      .abort_kill       (tl_abort_kill),
      .abort_apply      (tl_abort_apply),
      .push             (srch_push),
      .push_desc        (srch_push_desc),
      .count            (host.srch_count),
      .push_tag         (srch_push_desc.slot),
      .job_valid        (srch_job.valid),
      .job_ready        (srch_job.ready),
      .job_meta         (srch_job.job.meta),
      .job_desc         (srch_job.job.desc),
      .cfg_ue           (cfg_srch.ue),
      .cfg_parity       (cfg_srch.parity),
      .cfg              (cfg_srch.cfg),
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

  logic [SlotW-1:0] srch_word_tag[Depth];
  logic [SlotW-1:0] srch_read_word_tag;
  logic [UeW-1:0] srch_word_ue[Depth];
  logic srch_word_no_ue[Depth];
  logic srch_word_invalid[Depth];

  for (genvar index = 0; index < Depth; index++) begin : g_srch_word
    srch_desc_t word_desc;
    assign word_desc = u_dut.u_srch_queue.u_ram.mem[index][SrchDescW-1:0];
    assign srch_word_tag[index] = word_desc.slot;
    assign srch_word_ue[index] = word_desc.ue;
    assign srch_word_no_ue[index] = word_desc.kind == KindPbch;
    assign srch_word_invalid[index] = 1'b0;
  end

  srch_desc_t srch_read_desc;
  assign srch_read_desc = u_dut.u_srch_queue.rd_entry[SrchDescW-1:0];
  assign srch_read_word_tag = srch_read_desc.slot;

  hps_slot_formal_check #(
      .Depth         (Depth),
      .DescW         (SrchDescW),
      .Lag           (1),
      .ProgressCycles(ProgressCycles)
  ) u_srch_check (
      .checking          (checking),
      .busy              (tl_busy),
      .loaded            (tl_loaded),
      .slot              (tl_slot),
      .epoch_slot        (tl_epoch_slot),
      .epoch_before      (tl_epoch_before),
      .apply_cycle       (tl_apply_cycle),
      .abort_kill        (tl_abort_kill),
      .abort_apply       (tl_abort_apply),
      .aborted_slot      (tl_aborted_slot),
      .push              (srch_push),
      .count             (host.srch_count),
      .next_seq          (host.srch_seq),
      .job_valid         (srch_job.valid),
      .job_meta          (srch_job.job.meta),
      .job_desc          (srch_job.job.desc),
      .job_tag           (srch_job.job.desc.slot),
      .job_ue            (srch_job.job.desc.ue),
      .job_no_ue         (srch_job.job.desc.kind == KindPbch),
      .job_fields_bad    (1'b0),
      .watch             (srch_watch),
      .pushed            (srch_pushed),
      .handed            (srch_handed),
      .outstanding       (srch_outstanding),
      .hand              (srch_hand),
      .checked           (srch_checked),
      .head_pending      (srch_head_pending),
      .head_desc         (srch_head_desc),
      .head_stamp        (srch_head_stamp),
      .head_late         (srch_head_late),
      .head_opened       (srch_head_opened),
      .head_doomed       (srch_head_doomed),
      .head_abort_seen   (srch_head_abort_seen),
      .head_overrun_seen (srch_head_overrun_seen),
      .head_open         (srch_head_open),
      .presented         (srch_presented),
      .read_ue           (srch_read_ue),
      .read_parity       (srch_read_parity),
      .read_cfg          (srch_read_cfg),
      .prev_valid        (srch_prev_valid),
      .prev_ready        (srch_prev_ready),
      .prev_meta         (srch_prev_meta),
      .prev_desc         (srch_prev_desc),
      .wait_cycles       (srch_wait_cycles),
      .eligible          (srch_eligible),
      .watch_pending     (u_srch_model.pending[0]),
      .watch_seq         (u_srch_model.seq_rec[0]),
      .watch_desc        (u_srch_model.desc_rec[0]),
      .watch_tag         (u_srch_model.tag_rec[0]),
      .watch_stamp       (u_srch_model.stamp_rec[0]),
      .watch_late        (u_srch_model.late_rec[0]),
      .watch_opened      (u_srch_model.opened_rec[0]),
      .watch_doomed      (u_srch_model.doomed_rec[0]),
      .watch_abort_seen  (u_srch_model.abort_seen_rec[0]),
      .watch_abort_mark  (u_srch_model.abort_mark_rec[0]),
      .watch_overrun_seen(u_srch_model.overrun_seen_rec[0]),
      .issue             (u_dut.u_srch_queue.issue),
      .wr_ptr            (u_dut.u_srch_queue.wr_ptr),
      .rd_ptr            (u_dut.u_srch_queue.rd_ptr),
      .entry_valid       (u_dut.u_srch_queue.entry_valid),
      .entry_open        (u_dut.u_srch_queue.entry_open),
      .flag_overrun      (u_dut.u_srch_queue.flag_overrun),
      .flag_abort        (u_dut.u_srch_queue.flag_abort),
      .entry_tag         (u_dut.u_srch_queue.entry_tag),
      .entry_epoch       (u_dut.u_srch_queue.entry_epoch),
      .entry_status      (u_dut.u_srch_queue.entry_status),
      .entry_word        (u_dut.u_srch_queue.u_ram.mem),
      .word_tag          (srch_word_tag),
      .word_ue           (srch_word_ue),
      .word_no_ue        (srch_word_no_ue),
      .word_invalid      (srch_word_invalid),
      .read_valid        (u_dut.u_srch_queue.read_valid),
      .read_tag          (u_dut.u_srch_queue.read_tag),
      .read_epoch        (u_dut.u_srch_queue.read_epoch),
      .read_status       (u_dut.u_srch_queue.read_status),
      .read_word         (u_dut.u_srch_queue.rd_entry),
      .read_word_tag     (srch_read_word_tag),
      .read_word_ue      (srch_read_desc.ue),
      .read_word_no_ue   (srch_read_desc.kind == KindPbch),
      .read_word_invalid (1'b0),
      .out_valid         (u_dut.u_srch_queue.out_valid),
      .out_tag           (u_dut.u_srch_queue.out_tag)
  );

  // REPORT MODELS
  logic give;
  logic out_open;
  logic out_source_held;
  logic out_source;
  logic gen_out_beat;
  logic srch_out_beat;
  logic out_prev_valid;
  logic out_prev_ready;
  logic [RptW-1:0] out_prev_data;
  logic out_prev_last;
  logic served_any;
  logic last_served_search;

  assign give = rpt_out.valid && rpt_out.ready;
  assign out_source = out_open ? out_source_held : rpt_out.data[3];
  assign gen_out_beat = give && !out_source;
  assign srch_out_beat = give && out_source;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_open <= 1'b0;
      out_source_held <= 1'b0;
      out_prev_valid <= 1'b0;
      out_prev_ready <= 1'b0;
      out_prev_data <= '0;
      out_prev_last <= 1'b0;
    end else begin
      if (give) begin
        out_open <= !rpt_out.last;
        out_source_held <= out_source;
      end
      out_prev_valid <= rpt_out.valid;
      out_prev_ready <= rpt_out.ready;
      out_prev_data  <= rpt_out.data;
      out_prev_last  <= rpt_out.last;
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
      .valid       (gen_rpt.valid),
      .ready       (gen_rpt.ready),
      .data        (gen_rpt.data),
      .last        (gen_rpt.last),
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
      .valid       (srch_rpt.valid),
      .ready       (srch_rpt.ready),
      .data        (srch_rpt.data),
      .last        (srch_rpt.last),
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
  // Strobes are spaced by StrobeGap, closer than the Interface note allows,
  // which only widens what the proof covers.
  logic [7:0] since_strobe = 8'(StrobeGap);

  always_ff @(posedge clk) begin
    if (slot_strobe) begin
      since_strobe <= 8'd1;
    end else if (since_strobe < 8'(StrobeGap)) begin
      since_strobe <= since_strobe + 1'b1;
    end
  end

  always_comb begin
    a_strobe_gap : assume (!slot_strobe || since_strobe >= 8'(StrobeGap));

    // One APB access at a time and no push to a full queue. A request may
    // come in reset, because hps_regs is reset in the same cycles.
    a_one_request : assume ((32'(gen_push_valid) + 32'(srch_push_valid) + 32'(abort_valid)) <= 1);
    a_gen_not_full : assume (!gen_push_valid || 32'(host.gen_count) < Depth);
    a_srch_not_full : assume (!srch_push_valid || 32'(host.srch_count) < Depth);

    // PDCCH and PBCH generate pushes only, so no payload is copied and
    // generate issue is never held for a copy. The payload store is covered
    // by the unit test.
    a_no_uci : assume ((gen_push_desc.kind == KindPdcch || gen_push_desc.kind == KindPbch) &&
                       gen_push_desc.pay_entry == '0);

    // Host software reloads the counter only with no job queued or in flight
    a_reload_idle :
    assume (!(slot_strobe && slot_load_armed && tl_loaded &&
                              (gen_outstanding != '0 || srch_outstanding != '0)));

    // Report streams of the two pipelines: AXI4-Stream rules, one report per
    // handed job in queue order, source bit in the header
    a_gen_rpt_reset : assume (!reset_prev || !gen_rpt_valid);
    a_gen_rpt_held :
    assume (!(checking && gen_rpt_prev_valid && !gen_rpt_prev_ready) ||
                             (gen_rpt_valid && gen_rpt_data == gen_rpt_prev_data &&
                              gen_rpt_last == gen_rpt_prev_last));
    a_gen_rpt_header :
    assume (!(gen_rpt_valid && !gen_open) ||
                               (!gen_rpt_data[3] && gen_rpt_data[11:4] == gen_headers &&
                                gen_headers != gen_handed));
    a_srch_rpt_reset : assume (!reset_prev || !srch_rpt_valid);
    a_srch_rpt_held :
    assume (!(checking && srch_rpt_prev_valid && !srch_rpt_prev_ready) ||
                              (srch_rpt_valid && srch_rpt_data == srch_rpt_prev_data &&
                               srch_rpt_last == srch_rpt_prev_last));
    a_srch_rpt_header :
    assume (!(srch_rpt_valid && !srch_open) ||
                                (srch_rpt_data[3] && srch_rpt_data[11:4] == srch_headers &&
                                 srch_headers != srch_handed));
  end

  // SLOT TIMELINE
  always_comb begin
    if (checking) begin
      p_load_taken : assert (host.slot_load_taken == (slot_strobe && slot_load_armed));
      p_begin_valid : assert (host.begin_valid == tl_begin_cycle);
      p_begin_slot : assert (!host.begin_valid || host.begin_slot == tl_next_slot);
      p_push_ready : assert (host.gen_push_ready == !tl_busy && host.srch_push_ready == !tl_busy);
      p_abort_ready : assert (host.abort_ready == !tl_busy);
      l_pay_idle : assert (!host.pay_busy && host.pay_free);
      p_slot_start : assert (slot_bus.slot_start == tl_start_cycle);
      p_slot_loaded : assert (slot_bus.slot_loaded == tl_loaded);
      p_slot_value : assert (!tl_loaded || slot_bus.slot == tl_slot);
      p_fill_bank : assert (slot_bus.fill_bank == slot_bus.slot[0]);
      p_kill_valid : assert (slot_bus.kill.valid == (tl_begin_cycle || tl_abort_kill));
      p_kill_overrun :
      assert (!tl_begin_cycle ||
                               (slot_bus.kill.status == StOverrun && slot_bus.kill.gen_en &&
                                slot_bus.kill.gen_slot == tl_next_slot - 1'b1 &&
                                slot_bus.kill.srch_en &&
                                slot_bus.kill.srch_slot == tl_next_slot - SlotW'(2)));
      p_kill_abort :
      assert (!tl_abort_kill ||
                             (slot_bus.kill.status == StAborted && slot_bus.kill.gen_en &&
                              slot_bus.kill.gen_slot == tl_aborted_slot &&
                              slot_bus.kill.srch_en && slot_bus.kill.srch_slot == tl_aborted_slot));
      p_late_event :
      assert (host.late_event == ((gen_push && gen_push_late) || (srch_push && srch_push_late)));
    end
  end

  // REPORT MERGE
  always_comb begin
    p_rpt_reset : assert (!reset_prev || !rpt_out.valid);
    if (checking) begin
      p_rpt_held :
      assert (!(out_prev_valid && !out_prev_ready) ||
                           (rpt_out.valid && rpt_out.data == out_prev_data &&
                            rpt_out.last == out_prev_last));
      p_rpt_gen_beat :
      assert (!gen_out_beat ||
                               (gen_rpt_pending && rpt_out.data == gen_rpt_head_data &&
                                rpt_out.last == gen_rpt_head_last));
      p_rpt_srch_beat :
      assert (!srch_out_beat ||
                                (srch_rpt_pending && rpt_out.data == srch_rpt_head_data &&
                                 rpt_out.last == srch_rpt_head_last));
      p_rpt_held_beats : assert (32'(gen_held) + 32'(srch_held) <= 2);
      p_merge_one : assert (!(gen_take && srch_take));
      p_merge_boundary : assert (!(gen_take && srch_open) && !(srch_take && gen_open));
      p_merge_turn :
      assert (!(served_any && gen_rpt_valid && srch_rpt_valid && !gen_open &&
                               !srch_open && (gen_take || srch_take)) ||
                             (srch_take == !last_served_search));
      p_merge_progress :
      assert (!(out_prev_ready && ((gen_rpt_valid && !srch_open) ||
                                                      (srch_rpt_valid && !gen_open))) ||
                                 gen_take || srch_take);
      p_overrun_event :
      assert (host.overrun_event == (give && !out_open && rpt_out.data[2:0] == StOverrun));
    end
  end

  // LEMMAS
  // White-box facts that make the timeline and merge properties inductive
  localparam int unsigned BeatW = RptW + 1;

  logic [BeatW-1:0] buffer_first;
  logic [BeatW-1:0] buffer_second;
  logic second_source;
  logic [BeatW-1:0] gen_first_rec;
  logic [BeatW-1:0] gen_second_rec;
  logic [BeatW-1:0] srch_first_rec;
  logic [BeatW-1:0] srch_second_rec;
  logic [BeatW-1:0] first_expected;
  logic [BeatW-1:0] second_expected;
  logic [1:0] gen_in_buffer;

  assign buffer_first = u_dut.u_merge.buffer[u_dut.u_merge.head];
  assign buffer_second = u_dut.u_merge.buffer[!u_dut.u_merge.head];
  assign second_source = buffer_first[RptW] ? buffer_second[3] : out_source;
  assign gen_first_rec = {
    u_gen_reports.last_rec[2'(u_gen_reports.given)], u_gen_reports.data_rec[2'(u_gen_reports.given)]
  };
  assign gen_second_rec = {
    u_gen_reports.last_rec[2'(u_gen_reports.given+1'b1)],
    u_gen_reports.data_rec[2'(u_gen_reports.given+1'b1)]
  };
  assign srch_first_rec = {
    u_srch_reports.last_rec[2'(u_srch_reports.given)],
    u_srch_reports.data_rec[2'(u_srch_reports.given)]
  };
  assign srch_second_rec = {
    u_srch_reports.last_rec[2'(u_srch_reports.given+1'b1)],
    u_srch_reports.data_rec[2'(u_srch_reports.given+1'b1)]
  };
  assign first_expected = out_source ? srch_first_rec : gen_first_rec;
  assign second_expected = second_source == out_source ?
      (out_source ? srch_second_rec : gen_second_rec) :
      (second_source ? srch_first_rec : gen_first_rec);
  assign gen_in_buffer = u_dut.u_merge.fill == 2'd0 ? 2'd0 :
      u_dut.u_merge.fill == 2'd1 ? 2'(!out_source) : 2'(!out_source) + 2'(!second_source);

  for (genvar index = 0; index < 4; index++) begin : g_record
    logic [1:0] gen_offset;
    logic [1:0] srch_offset;

    assign gen_offset  = 2'(index) - u_gen_reports.given[1:0];
    assign srch_offset = 2'(index) - u_srch_reports.given[1:0];

    always_comb begin
      if (checking) begin
        l_gen_pending : assert (u_gen_reports.pending[index] == (8'(gen_offset) < gen_held));
        l_srch_pending : assert (u_srch_reports.pending[index] == (8'(srch_offset) < srch_held));
      end
    end
  end

  always_comb begin
    if (checking) begin
      l_slot : assert (u_dut.slot == tl_slot && (tl_loaded || tl_slot == '0));
      l_prev_slot : assert (u_dut.prev_slot == (tl_loaded ? tl_slot - 1'b1 : '0));
      l_epoch_cur : assert (u_dut.epoch_cur == tl_epoch_slot);
      l_epoch_prev : assert (u_dut.epoch_prev == tl_epoch_before);
      l_epoch_now : assert (tl_apply_cycle || epoch == tl_epoch_slot);
      l_epoch_unloaded : assert (tl_loaded || (tl_epoch_slot == '0 && tl_epoch_before == '0));
      l_phase_0 : assert (!u_timeline.phase[0] || since_strobe == 8'd1);
      l_phase_1 : assert (!u_timeline.phase[1] || since_strobe == 8'd2);
      l_phase_2 : assert (!u_timeline.phase[2] || since_strobe == 8'd3);
      l_begin_phase : assert ((u_timeline.begin_phase & ~u_timeline.phase) == '0);

      l_fill :
      assert (u_dut.u_merge.fill <= 2'd2 && 8'(u_dut.u_merge.fill) == gen_held + srch_held);
      l_gen_fill : assert (8'(gen_in_buffer) == gen_held);
      l_tail : assert (u_dut.u_merge.tail == (u_dut.u_merge.head ^ u_dut.u_merge.fill[0]));
      l_first : assert (u_dut.u_merge.fill == 2'd0 || buffer_first == first_expected);
      l_second : assert (u_dut.u_merge.fill != 2'd2 || buffer_second == second_expected);
      l_out_open : assert (u_dut.u_merge.out_open == out_open);
      // The packet left open by the buffered beats is the one open on the input side
      l_chain_empty :
      assert (u_dut.u_merge.fill != 2'd0 ||
                              (out_open == (gen_open || srch_open) &&
                               (!out_open || out_source_held == srch_open)));
      l_chain_one :
      assert (u_dut.u_merge.fill != 2'd1 ||
                            (!buffer_first[RptW] == (gen_open || srch_open) &&
                             (buffer_first[RptW] || out_source == srch_open)));
      l_chain_two :
      assert (u_dut.u_merge.fill != 2'd2 ||
                            (!buffer_second[RptW] == (gen_open || srch_open) &&
                             (buffer_second[RptW] || second_source == srch_open)));
      l_locked :
      assert (u_dut.u_merge.locked == (gen_open || srch_open) && !(gen_open && srch_open));
      l_owner :
      assert (!u_dut.u_merge.locked ||
                        (u_dut.u_merge.owner == srch_open && served_any &&
                         last_served_search == srch_open));
      l_last_served :
      assert (served_any ? u_dut.u_merge.last_served == last_served_search :
                              u_dut.u_merge.last_served == 1'b1);
    end
  end

  // COVER
  always_comb begin
    if (checking) begin
      c_merge_turn :
      cover (gen_rpt_valid && srch_rpt_valid && !gen_open && !srch_open && served_any && gen_take);
      c_rpt_overrun : cover (host.overrun_event);
      c_reload : cover (slot_strobe && slot_load_armed && tl_loaded);
    end
  end

endmodule
