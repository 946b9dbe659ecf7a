// Bound checker of the DCI preparation unit.
module hps_dci_chk
  import hps_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
          hps_slot_if.sink       slot_bus,
          hps_gen_job_if.sink    job_in,
          hps_pay_if.reader      pay,
          hps_gen_cons_if.client cons,
          hps_cbits_if.source    cbits,
          hps_bch_if.client      bch
);

  // START OF CHECKING
  // In hps_top the unit reset is a registered copy of the port reset and
  // holds no known value until the port reset has reached it. Its first two
  // values can make a one-cycle pulse, so checking starts after two reset
  // cycles in a row.
  logic reset_prev = 1'b0;
  logic reset_seen = 1'b0;
  logic checking;

  always_ff @(posedge clk) begin
    reset_prev <= !rst_n;
    if (!rst_n && reset_prev) begin
      reset_seen <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen;

  // Failures are counted so that a testbench can refuse to pass after one
  int unsigned failures = 0;

  function automatic void report_failure(input string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  function automatic gen_job_t without_status(input gen_job_t held);
    gen_job_t plain = held;
    plain.meta.status = StOk;
    return plain;
  endfunction

  // A status only changes from OK to the status of a kill broadcast in the cycle earlier
  function automatic logic status_moved_ok(input status_e now, input status_e earlier,
                                           input logic killed, input status_e kill_status);
    return now == earlier || (earlier == StOk && killed && now == kill_status);
  endfunction

  logic [KW:0] k_out;
  logic out_uci;
  logic out_ok;
  logic out_take;
  assign k_out = (KW + 1)'(cbits.job.desc.a) + (KW + 1)'(CrcW);
  assign out_uci = cbits.job.desc.kind == KindUci;
  assign out_ok = cbits.valid && cbits.job.meta.status == StOk;
  assign out_take = cbits.valid && cbits.ready;

  // PAYLOAD ENTRY TRACKING
  // A UCI job owes one release of its entry from its acceptance on
  logic owe_q;
  logic [UciPayloadIdxW-1:0] owed_entry_q;
  logic job_uci_q;
  logic accept;

  assign accept = job_in.valid && job_in.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owe_q <= 1'b0;
      job_uci_q <= 1'b0;
    end else if (accept) begin
      owe_q <= job_in.job.desc.kind == KindUci;
      owed_entry_q <= job_in.job.desc.pay_entry;
      job_uci_q <= job_in.job.desc.kind == KindUci;
    end else if (pay.release_valid) begin
      owe_q <= 1'b0;
    end
  end

  // MASK REQUEST TRACKING
  // A mask owed by hps_bch, from the request's acceptance to the response
  logic mask_owed_q;
  logic job_pbch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_owed_q <= 1'b0;
    end else if (bch.req_valid && bch.req_ready) begin
      mask_owed_q <= 1'b1;
    end else if (bch.rsp_valid && bch.rsp_ready) begin
      mask_owed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_pbch_q <= 1'b0;
    end else if (accept) begin
      job_pbch_q <= job_in.job.desc.kind == KindPbch;
    end
  end

  // BLOCK ORDER TRACKING
  // After a first block without last, the next beat is block 1 of the same job
  logic open_q;
  logic [SeqW-1:0] open_seq_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (out_take) begin
      open_q <= !cbits.last;
      open_seq_q <= cbits.job.meta.seq;
    end
  end

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !cbits.valid && !cons.req_valid && !cons.rsp_ready &&
                   !cons.flush && !pay.release_valid)
  else report_failure("a_reset_quiet");

  // JOB INPUT
  a_job_held :
  assert property (@(posedge clk) disable iff (!checking)
                   job_in.valid && !job_in.ready |=> job_in.valid &&
                   without_status(
      job_in.job
  ) == $past(
      without_status(job_in.job)
  ) && status_moved_ok(
      job_in.job.meta.status,
      $past(
          job_in.job.meta.status
      ),
      $past(
          slot_bus.kill.valid && slot_bus.kill.gen_en
      ),
      $past(
          slot_bus.kill.status)
  ))
  else report_failure("a_job_held");

  // CONSTRUCTION CLIENT
  a_req_held :
  assert property (@(posedge clk) disable iff (!checking)
                   cons.req_valid && !cons.req_ready |=> (cons.req_valid && $stable(
      cons.req
  )) || cons.flush)
  else report_failure("a_req_held");

  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!checking)
                   cons.flush |-> !cons.req_valid && !cons.rsp_ready)
  else report_failure("a_flush_quiet");

  a_flush_single :
  assert property (@(posedge clk) disable iff (!checking) cons.flush |=> !cons.flush)
  else report_failure("a_flush_single");

  // A construction result is taken at once or flushed, so the shared unit never waits on us
  a_rsp_never_waits :
  assert property (@(posedge clk) disable iff (!checking) cons.rsp_valid |-> cons.rsp_ready || cons.flush)
  else report_failure("a_rsp_never_waits");

  // Only descriptors that pass the check reach construction
  a_req_in_range :
  assert property (@(posedge clk) disable iff (!checking)
                   cons.req_valid && cons.req.kind == KindPdcch |->
                   cons.req.k >= UciKW'(KMin) && cons.req.k <= UciKW'(KMax) &&
                   UciEW'(cons.req.k) <= cons.req.e)
  else report_failure("a_req_in_range");

  a_uci_req_in_range :
  assert property (@(posedge clk) disable iff (!checking)
                   cons.req_valid && cons.req.kind == KindUci |->
                   cons.req.k >= UciKW'(UciAMin + UciCrcShortW) &&
                   (UciEW + 1)'(cons.req.k) + (UciEW + 1)'(cons.req.k < UciKW'(UciAShortCrc + UciCrcShortW) ?
                    UciPcNum : 0) <= (UciEW + 1)'(cons.req.e))
  else report_failure("a_uci_req_in_range");

  // PBCH JOBS
  // A job is accepted only with no mask requested or owed, so a response
  // always belongs to the job in hand
  a_accept_mask_idle :
  assert property (@(posedge clk) disable iff (!checking) accept |-> !bch.req_valid && !mask_owed_q)
  else report_failure("a_accept_mask_idle");

  a_mask_pbch_only :
  assert property (@(posedge clk) disable iff (!checking) $rose(bch.req_valid) |-> job_pbch_q)
  else report_failure("a_mask_pbch_only");

  a_mask_taken :
  assert property (@(posedge clk) disable iff (!checking) bch.rsp_valid |-> bch.rsp_ready)
  else report_failure("a_mask_taken");

  a_pbch_req_shape :
  assert property (@(posedge clk) disable iff (!checking)
                   cons.req_valid && cons.req.kind == KindPbch |->
                   cons.req.k == UciKW'(PbchK) && cons.req.e == UciEW'(PbchE))
  else report_failure("a_pbch_req_shape");

  // A PBCH job leaves as the PDCCH job of A 32 at AL 8 with no RNTI mask
  a_pbch_out_shape :
  assert property (@(posedge clk) disable iff (!checking)
                   cbits.valid && cbits.job.desc.kind == KindPbch |->
                   cbits.job.desc.a == UciAW'(PbchA) && cbits.job.desc.al == al_code_t'(PbchAlCode) &&
                   cbits.job.desc.rnti == '0)
  else report_failure("a_pbch_out_shape");

  // PAYLOAD PORT
  a_read_owed :
  assert property (@(posedge clk) disable iff (!checking)
                   pay.rd_en |-> owe_q && !pay.release_valid && pay.rd_entry == owed_entry_q &&
                   pay.rd_word < UciPayloadWordIdxW'(UciPayloadWords))
  else report_failure("a_read_owed");

  a_release_owed :
  assert property (@(posedge clk) disable iff (!checking)
                   pay.release_valid |-> owe_q && pay.release_entry == owed_entry_q)
  else report_failure("a_release_owed");

  // A job is accepted only once the last UCI job has released its entry
  a_release_before_next :
  assert property (@(posedge clk) disable iff (!checking) accept && owe_q |-> pay.release_valid)
  else report_failure("a_release_before_next");

  a_pdcch_no_payload :
  assert property (@(posedge clk) disable iff (!checking)
                   !job_uci_q |-> !pay.rd_en && !pay.release_valid)
  else report_failure("a_pdcch_no_payload");

  // BITS OUTPUT
  a_out_held :
  assert property (@(posedge clk) disable iff (!checking)
                   cbits.valid && !cbits.ready |=> cbits.valid &&
                   without_status(
      cbits.job
  ) == $past(
      without_status(cbits.job)
  ) && $stable(
      cbits.cbits
  ) && $stable(
      cbits.cons
  ) && $stable(
      {cbits.blk, cbits.block, cbits.last}
  ) && status_moved_ok(
      cbits.job.meta.status,
      $past(
          cbits.job.meta.status
      ),
      $past(
          slot_bus.kill.valid && slot_bus.kill.gen_en
      ),
      $past(
          slot_bus.kill.status)
  ))
  else report_failure("a_out_held");

  a_out_shape :
  assert property (@(posedge clk) disable iff (!checking)
                   out_ok && !out_uci |->
                   cbits.job.desc.a >= UciAW'(AMin) && cbits.job.desc.a <= UciAW'(AMax) &&
                   (cbits.cbits >> k_out) == '0 && $countones(
      cbits.cons.info
  ) == int'(k_out) && cbits.cons.pc == '0 && cbits.cons.n_log2 >= NLog2W'(NLog2Min) &&
      cbits.cons.n_log2 <= NLog2W'(NLog2Max))
  else report_failure("a_out_shape");

  a_pdcch_one_beat :
  assert property (@(posedge clk) disable iff (!checking)
                   cbits.valid && !out_uci |-> cbits.last && !cbits.block && cbits.blk == '0)
  else report_failure("a_pdcch_one_beat");

  a_uci_shape :
  assert property (@(posedge clk) disable iff (!checking)
                   out_ok && out_uci |->
                   cbits.blk.k >= UciKW'(UciAMin + UciCrcShortW) && (cbits.cbits >> cbits.blk.k) == '0 &&
                   $countones(
      cbits.cons.info
  ) == int'(cbits.blk.k) && cbits.cons.n_log2 >= NLog2W'(NLog2Min) &&
      cbits.cons.n_log2 <= NLog2W'(UciNLog2Max) && cbits.last == (!cbits.blk.two_blocks || cbits.block))
  else report_failure("a_uci_shape");

  a_filler_zero :
  assert property (@(posedge clk) disable iff (!checking)
                   out_ok && out_uci && cbits.blk.filler && !cbits.block |-> !cbits.cbits[0])
  else report_failure("a_filler_zero");

  a_second_block :
  assert property (@(posedge clk) disable iff (!checking)
                   cbits.valid && open_q |-> cbits.block && cbits.last && cbits.job.meta.seq == open_seq_q)
  else report_failure("a_second_block");

endmodule
