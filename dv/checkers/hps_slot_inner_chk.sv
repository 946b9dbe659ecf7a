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
    input logic              srch_issue
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!checking);

  // WINDOWS AND EPOCHS
  gen_in_window :
  assert property (gen_valid && gen_job.meta.status == StOk |->
                   slot_loaded && gen_job.desc.slot == slot && gen_job.meta.epoch == epoch_cur &&
                   gen_job.meta.cfg.valid);

  srch_in_window :
  assert property (srch_valid && srch_job.meta.status == StOk |->
                   slot_loaded && srch_job.desc.slot == slot - 1'b1 &&
                   srch_job.meta.epoch == epoch_prev && srch_job.meta.cfg.valid);

  no_issue_in_strobe :
  assert property (strobe_busy |-> !gen_issue && !srch_issue);

  // A job that leaves a queue entry in a kill cycle would miss that kill
  no_issue_in_kill :
  assert property (kill.valid |-> !gen_issue && !srch_issue);

endmodule
