module hps_slot_inner_chk
  import hps_pkg::*;
(
    input logic clk,
    // Checking starts with the port checker bound beside this one
    input logic checking,

    // SLOT BUS
    input logic             slot_loaded,
    input logic [SlotW-1:0] slot,
    input kill_t            kill,

    // DISPATCH
    input logic      gen_valid,
    input gen_job_t  gen_job,
    input logic      srch_valid,
    input srch_job_t srch_job,

    // INTERNAL
    input logic [EpochW-1:0] epoch_cur,
    input logic [EpochW-1:0] epoch_prev,
    input logic              strobe_busy,
    input logic              gen_issue,
    input logic              srch_issue,

    // UCI PAYLOADS
    input logic [$clog2(UciPayloadEntries+1)-1:0] held_count,
    input logic [     UciPayloadEntries-1:0] pay_held,
    input logic [     UciPayloadEntries-1:0] pay_take,
    input logic                              copy_busy,
    input logic [        UciPayloadIdxW-1:0] copy_entry,
    input logic                              rd_en,
    input logic [        UciPayloadIdxW-1:0] rd_entry,
    input logic                              release_valid,
    input logic [        UciPayloadIdxW-1:0] release_entry
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!checking);

  // WINDOWS AND EPOCHS
  // A PBCH job reads no UE record and carries a zero snapshot
  gen_in_window :
  assert property (gen_valid && gen_job.meta.status == StOk |->
                   slot_loaded && gen_job.desc.slot == slot && gen_job.meta.epoch == epoch_cur &&
                   (gen_job.desc.kind == KindPbch || gen_job.meta.cfg.valid));

  srch_in_window :
  assert property (srch_valid && srch_job.meta.status == StOk |->
                   slot_loaded && srch_job.desc.slot == slot - 1'b1 &&
                   srch_job.meta.epoch == epoch_prev &&
                   (srch_job.desc.kind == KindPbch || srch_job.meta.cfg.valid));

  gen_pbch_no_snapshot :
  assert property (gen_valid && gen_job.desc.kind == KindPbch |-> gen_job.meta.cfg == '0);

  srch_pbch_no_snapshot :
  assert property (srch_valid && srch_job.desc.kind == KindPbch |-> srch_job.meta.cfg == '0);

  no_issue_in_strobe :
  assert property (strobe_busy |-> !gen_issue && !srch_issue);

  // UCI PAYLOADS
  take_is_free :
  assert property ((pay_take & pay_held) == '0);

  take_one_entry :
  assert property ($onehot0(pay_take));

  release_is_held :
  assert property (release_valid |-> pay_held[release_entry]);

  read_is_held :
  assert property (rd_en |-> pay_held[rd_entry]);

  copy_apart_from_read :
  assert property (copy_busy && rd_en |-> rd_entry != copy_entry);

  copy_entry_held :
  assert property (copy_busy |-> pay_held[copy_entry]);

  held_matches_pushes :
  assert property (32'($countones(pay_held)) == 32'(held_count));

  no_gen_issue_in_copy :
  assert property (copy_busy |-> !gen_issue);

  // A job that leaves a queue entry in a kill cycle would miss that kill
  no_issue_in_kill :
  assert property (kill.valid |-> !gen_issue && !srch_issue);

endmodule
