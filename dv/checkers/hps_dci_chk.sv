// Bound checker of the DCI preparation unit.
module hps_dci_chk
  import hps_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          hps_slot_if.sink    slot_bus,
          hps_gen_job_if.sink job_in,
          hps_cons_if.client  cons,
          hps_cbits_if.source cbits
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
  assign k_out = (KW + 1)'(cbits.job.desc.a) + (KW + 1)'(CrcW);

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !cbits.valid && !cons.req_valid && !cons.rsp_ready &&
                   !cons.flush)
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
                   cons.req_valid |-> cons.req.k >= KW'(KMin) && cons.req.k <= KW'(KMax) &&
                   EW'(cons.req.k) <= cons.req.e)
  else report_failure("a_req_in_range");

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
                   cbits.valid && cbits.job.meta.status == StOk |->
                   cbits.job.desc.a >= AW'(AMin) && cbits.job.desc.a <= AW'(AMax) &&
                   (cbits.cbits >> k_out) == '0 && $countones(
      cbits.cons.info
  ) == int'(k_out) && cbits.cons.n_log2 >= NLog2W'(NLog2Min) &&
      cbits.cons.n_log2 <= NLog2W'(NLog2Max))
  else report_failure("a_out_shape");

endmodule
