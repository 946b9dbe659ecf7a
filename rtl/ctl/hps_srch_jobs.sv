// Job table of the search controller, kept in report order.
module hps_srch_jobs
  import hps_pkg::*;
  import hps_srch_pkg::*;
#(
    parameter  int unsigned Jobs     = SrchJobs,
    parameter  int unsigned OrdinalW = OrdW,
    localparam int unsigned JobIdxW  = $clog2(Jobs)
) (
    input logic  clk,
    input logic  rst_n,
    input kill_t kill,

    // INTAKE
    output logic                    space,
    output logic      [JobIdxW-1:0] tail_index,
    input  logic      [   Jobs-1:0] walk_held,
    input  logic                    accept_valid,
    input  srch_job_t               accept_job,

    // EVENTS
    input logic               skip_valid,
    input logic [JobIdxW-1:0] skip_job,
    input logic               created_valid,
    input logic [JobIdxW-1:0] created_job,
    input logic               full_valid,
    input logic [JobIdxW-1:0] full_job,
    input logic               done_valid,
    input logic [JobIdxW-1:0] done_job,
    input logic               walked_valid,
    input logic [JobIdxW-1:0] walked_job,
    input logic               hit_valid,
    input logic [JobIdxW-1:0] hit_job,
    input logic               drop_valid,
    input logic [JobIdxW-1:0] drop_job,
    input logic               invalid_valid,
    input logic [JobIdxW-1:0] invalid_job,
    input logic               blk_valid,
    input logic [JobIdxW-1:0] blk_job,
    input uci_blk_t           blk,
    input logic               store_take,
    input logic [JobIdxW-1:0] store_job,
    input logic [UciStoreIdxW-1:0] store_index,
    input logic               bch_valid,
    input logic [JobIdxW-1:0] bch_job,
    input bch_hypothesis_t    bch_hypothesis,

    // STATE FOR THE OTHER PARTS
    output status_e [Jobs-1:0]                         status,
    output logic    [Jobs-1:0]                         table_full,
    output logic    [Jobs-1:0][RntiNum-1:0]            rnti_valid,
    output logic    [Jobs-1:0][RntiNum-1:0][RntiW-1:0] rnti,
    output logic    [Jobs-1:0][     AW-1:0]            size0,
    output uci_job_t [Jobs-1:0]                        uci,

    // HEAD FOR THE REPORT
    output logic                       head_ready,
    output logic       [  JobIdxW-1:0] head_index,
    output status_e                    head_status,
    output logic       [     SeqW-1:0] head_seq,
    output logic       [    SlotW-1:0] head_slot,
    output logic       [      UeW-1:0] head_ue,
    output logic       [   EpochW-1:0] head_epoch,
    output rpt_flags_t                 head_flags,
    output logic       [HitCountW-1:0] head_hits,
    output kind_e                      head_kind,
    output uci_job_t                   head_uci,
    output logic                       head_store_held,
    output pbch_dec_t                  head_pbch,
    output bch_verdict_t               head_bch,
    input  logic                       release_valid
);

  // JOB STATE
  logic [Jobs-1:0] occupied;
  logic [Jobs-1:0] enum_done;
  logic [Jobs-1:0] skipped;
  logic [Jobs-1:0] hits_dropped;
  logic [Jobs-1:0][OrdinalW-1:0] created;
  logic [Jobs-1:0][OrdinalW-1:0] walked;
  logic [Jobs-1:0][HitCountW-1:0] hits;
  logic [Jobs-1:0][SeqW-1:0] seq;
  logic [Jobs-1:0][EpochW-1:0] epoch;
  logic [Jobs-1:0][SlotW-1:0] slot;
  logic [Jobs-1:0][UeW-1:0] ue;
  kind_e [Jobs-1:0] kind;
  logic [Jobs-1:0] store_held;
  logic [JobIdxW-1:0] head;
  logic [JobIdxW-1:0] tail;

  // PBCH JOB STATE
  pbch_dec_t [Jobs-1:0] pbch;
  logic [Jobs-1:0] bch_pass;
  logic [Jobs-1:0] bch_missing;
  logic [Jobs-1:0][PbchHypCountW-1:0] bch_passed;
  logic [Jobs-1:0][PbchNuW-1:0] bch_nu;
  logic [Jobs-1:0][PmBaseW-1:0] bch_metric;
  logic [Jobs-1:0][CycleW-1:0] bch_cycles;
  logic [Jobs-1:0][PbchA-1:0] bch_bits;

  assign space = !occupied[tail] && !walk_held[tail];
  assign tail_index = tail;

  // INTAKE STATUS
  status_e accept_status;

  always_comb begin
    accept_status = accept_job.meta.status;
    if (accept_status == StOk && kill_hits(kill, accept_job.desc.slot)) begin
      accept_status = kill.status;
    end
  end

  // PBCH WINNER
  // A hypothesis replaces the job's best when it passes with a smaller metric,
  // or an equal one and a lower nu, because the two cores can finish out of
  // nu order.
  logic bch_better;

  always_comb begin
    bch_better = bch_hypothesis.pass && (!bch_pass[bch_job]
        || bch_hypothesis.metric < bch_metric[bch_job]
        || (bch_hypothesis.metric == bch_metric[bch_job] && bch_hypothesis.nu < bch_nu[bch_job]));
  end

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied <= '0;
      enum_done <= '0;
      skipped <= '0;
      table_full <= '0;
      hits_dropped <= '0;
      created <= '0;
      walked <= '0;
      hits <= '0;
      store_held <= '0;
      bch_pass <= '0;
      bch_missing <= '0;
      bch_passed <= '0;
      status <= '{default: StOk};
      head <= '0;
      tail <= '0;
    end else begin
      for (int unsigned job = 0; job < Jobs; job++) begin
        if (occupied[job] && status[job] == StOk && kill_hits(kill, slot[job])) begin
          status[job] <= kill.status;
        end
      end

      if (skip_valid) begin
        skipped[skip_job] <= 1'b1;
      end
      if (created_valid) begin
        created[created_job] <= created[created_job] + 1'b1;
      end
      if (full_valid) begin
        table_full[full_job] <= 1'b1;
      end
      if (done_valid) begin
        enum_done[done_job] <= 1'b1;
      end
      if (walked_valid) begin
        walked[walked_job] <= walked[walked_job] + 1'b1;
      end
      if (hit_valid) begin
        hits[hit_job] <= hits[hit_job] + 1'b1;
      end
      if (drop_valid) begin
        hits_dropped[drop_job] <= 1'b1;
      end

      // A kill in the cycle of the check wins over INVALID.
      if (invalid_valid && status[invalid_job] == StOk && !kill_hits(kill, slot[invalid_job])) begin
        status[invalid_job] <= StInvalid;
      end
      if (store_take) begin
        store_held[store_job] <= 1'b1;
      end
      if (bch_valid) begin
        bch_passed[bch_job] <= bch_passed[bch_job] + PbchHypCountW'(bch_hypothesis.pass);
        if (bch_hypothesis.missing) begin
          bch_missing[bch_job] <= 1'b1;
        end
        if (bch_better) begin
          bch_pass[bch_job] <= 1'b1;
        end
      end

      if (release_valid) begin
        occupied[head] <= 1'b0;
        head <= head + 1'b1;
      end

      if (accept_valid) begin
        occupied[tail] <= 1'b1;
        status[tail] <= accept_status;
        enum_done[tail] <= 1'b0;
        skipped[tail] <= 1'b0;
        table_full[tail] <= 1'b0;
        hits_dropped[tail] <= 1'b0;
        created[tail] <= '0;
        walked[tail] <= '0;
        hits[tail] <= '0;
        store_held[tail] <= 1'b0;
        bch_pass[tail] <= 1'b0;
        bch_missing[tail] <= 1'b0;
        bch_passed[tail] <= '0;
        tail <= tail + 1'b1;
      end
    end
  end

  // JOB DATA
  always_ff @(posedge clk) begin
    if (accept_valid) begin
      seq[tail] <= accept_job.meta.seq;
      epoch[tail] <= accept_job.meta.epoch;
      slot[tail] <= accept_job.desc.slot;
      ue[tail] <= accept_job.desc.ue;
      rnti_valid[tail] <= accept_job.meta.cfg.rnti_valid;
      rnti[tail] <= accept_job.meta.cfg.rnti;
      size0[tail] <= accept_job.meta.cfg.size[0];
      kind[tail] <= accept_job.desc.kind;
      uci[tail].a <= accept_job.desc.a;
      uci[tail].e <= accept_job.desc.e;
      uci[tail].llr_word <= accept_job.desc.llr_word;
    end
    if (blk_valid) begin
      uci[blk_job].blk <= blk;
    end
    if (store_take) begin
      uci[store_job].store <= store_index;
    end
    if (accept_valid) begin
      pbch[tail] <= accept_job.desc.pbch;
    end
    if (bch_valid && bch_better) begin
      bch_nu[bch_job] <= bch_hypothesis.nu;
      bch_metric[bch_job] <= bch_hypothesis.metric;
      bch_cycles[bch_job] <= bch_hypothesis.cycles;
      bch_bits[bch_job] <= bch_hypothesis.bits;
    end
  end

  // HEAD
  assign head_index = head;
  assign head_status = status[head];
  assign head_seq = seq[head];
  assign head_slot = slot[head];
  assign head_ue = ue[head];
  assign head_epoch = epoch[head];
  assign head_hits = hits[head];
  assign head_kind = kind[head];
  assign head_uci = uci[head];
  assign head_store_held = store_held[head];
  assign head_pbch = pbch[head];
  assign head_bch = '{
          pass: bch_pass[head],
          missing: bch_missing[head],
          passed: bch_passed[head],
          nu: bch_nu[head],
          metric: bch_metric[head],
          cycles: bch_cycles[head],
          bits: bch_bits[head]
      };
  assign head_flags = '{
          truncated: 1'b0,
          hits_dropped: hits_dropped[head],
          table_full: table_full[head],
          skipped: skipped[head]
      };
  assign head_ready = occupied[head] && enum_done[head]
      && (status[head] != StOk || walked[head] == created[head]);

endmodule
