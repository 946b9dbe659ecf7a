// Job and report invariants of the block, bound into hps_top.
// Testbench processes update shared counters and scoreboard state with blocking assignments
/* verilator lint_off BLKSEQ */
// Variables start from their declared values; only the block is reset
/* verilator lint_off PROCASSINIT */
// Monitors read only the fields they check
/* verilator lint_off UNUSEDSIGNAL */
module hps_tb_inv_chk
  import hps_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [ApbAddrW-1:0] paddr,
    input logic [ApbDataW-1:0] pwdata,
    input logic                pready,
    input logic                pslverr,
    input logic                m_axis_rpt_tvalid,
    input logic                m_axis_rpt_tready,
    input logic [    RptW-1:0] m_axis_rpt_tdata,
    input logic                m_axis_rpt_tlast,
    input logic                slot_start,
    input logic                slot_loaded,
    input logic [   SlotW-1:0] slot,
    input logic [  EpochW-1:0] epoch
);

  // Every pushed job yields one report, in push order, with the epoch it was
  // pushed under or the epoch of its own slot. An abort taken before the
  // job's slot starts ends it unstamped, so an ABORTED report of it must
  // carry the push epoch.
  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [EpochW-1:0] epoch;
    logic ended;  // aborted before its slot started
  } pushed_t;

  pushed_t pushed[2][$];
  int pushes[2];
  int reports[2];
  logic [SlotW-1:0] staged_slot[2];
  logic [EpochW-1:0] slot_epoch[logic [SlotW-1:0]];
  logic in_packet;

  function automatic void report(string text);
    $error("%s", text);
    hps_tb_pkg::hps_top_assert_fail(text);
  endfunction

  wire apb_done = psel && penable && pready && pwrite;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pushed[0].delete();
      pushed[1].delete();
      pushes <= '{0, 0};
      reports <= '{0, 0};
      in_packet <= 1'b0;
    end else begin
      if (slot_start) slot_epoch[slot] = epoch;
      if (apb_done && paddr == RegGenDesc + 12'h014) staged_slot[0] <= pwdata[SlotW-1:0];
      if (apb_done && paddr == RegSrchDesc) staged_slot[1] <= pwdata[SlotW-1:0];
      if (apb_done && !pslverr && paddr == RegGenPush) begin
        pushed[0].push_back('{slot: staged_slot[0], epoch: epoch, ended: 1'b0});
        pushes[0] <= pushes[0] + 1;
      end
      if (apb_done && !pslverr && paddr == RegSrchPush) begin
        pushed[1].push_back('{slot: staged_slot[1], epoch: epoch, ended: 1'b0});
        pushes[1] <= pushes[1] + 1;
      end
      if (m_axis_rpt_tvalid && m_axis_rpt_tready) begin
        if (!in_packet) take_header(m_axis_rpt_tdata);
        in_packet <= !m_axis_rpt_tlast;
      end
      if (apb_done && paddr == RegAbort) mark_ended(pwdata[SlotW-1:0]);
    end
  end

  // JOBS WAITING FOR THEIR SLOT
  // The current slot is read in the completion cycle, which never falls in
  // cycles 1 to 4 of strobe processing, so it is still the slot of the take.
  // Slots only move forward while jobs are queued, so a job whose slot is
  // still ahead has not seen it start.
  function automatic void mark_ended(logic [SlotW-1:0] aborted_slot);
    logic signed [SlotW-1:0] ahead;
    for (int q = 0; q < 2; q++)
      for (int i = 0; i < pushed[q].size(); i++) begin
        ahead = $signed(pushed[q][i].slot - slot);
        if (pushed[q][i].slot == aborted_slot && (!slot_loaded || ahead > 0))
          pushed[q][i].ended = 1'b1;
      end
  endfunction

  task automatic take_header(logic [RptW-1:0] header);
    int queue = int'(header[3]);
    string name = header[3] ? "search" : "generate";
    logic [SeqW-1:0] seq = header[11:4];
    logic [SlotW-1:0] job_slot = header[27:12];
    logic [EpochW-1:0] job_epoch = header[47:32];
    pushed_t job;
    if (pushed[queue].size() == 0) begin
      report($sformatf("invariant: %s report seq %0d without an outstanding job",
             name, seq));
      return;
    end
    job = pushed[queue].pop_front();
    if (seq != SeqW'(reports[queue]))
      report($sformatf("invariant: %s report seq %0d, report %0d since reset expected",
             name, seq, reports[queue]));
    if (job_slot != job.slot)
      report($sformatf("invariant: %s report seq %0d for slot %0d, the job was pushed for slot %0d",
             name, seq, job_slot, job.slot));
    if (job.ended && header[2:0] == 3'(StAborted)) begin
      if (job_epoch != job.epoch)
        report($sformatf("invariant: %s report seq %0d aborted before slot %0d started carries epoch %0d, not its push epoch %0d",
               name, seq, job.slot, job_epoch, job.epoch));
    end else if (job_epoch != job.epoch && !(slot_epoch.exists(job.slot) && job_epoch == slot_epoch[job.slot])) begin
      report($sformatf("invariant: %s report seq %0d carries epoch %0d, neither its push epoch %0d nor its slot's",
             name, seq, job_epoch, job.epoch));
    end
    reports[queue] <= reports[queue] + 1;
  endtask

  final begin
    if (pushed[0].size() != 0 || pushed[1].size() != 0)
      report($sformatf("invariant: %0d generate and %0d search jobs never reported", pushed[0].size(),
             pushed[1].size()));
  end

endmodule
