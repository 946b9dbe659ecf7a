// Bound checker of the polar encoder.
module hps_enc_chk
  import hps_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          hps_slot_if.sink  slot_bus,
          hps_cbits_if.sink cbits,
          hps_cw_if.source  codeword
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

  function automatic logic status_moved_ok(input status_e now, input status_e earlier,
                                           input logic killed, input status_e kill_status);
    return now == earlier || (earlier == StOk && killed && now == kill_status);
  endfunction

  logic [UciNMax-1:0] above_n;
  assign above_n = {UciNMax{1'b1}} << (1 << codeword.cons.n_log2);

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !codeword.valid)
  else report_failure("a_reset_quiet");

  // HANDSHAKES
  a_out_held :
  assert property (@(posedge clk) disable iff (!checking)
                   codeword.valid && !codeword.ready |=> codeword.valid &&
                   without_status(
      codeword.job
  ) == $past(
      without_status(codeword.job)
  ) && $stable(
      codeword.cons
  ) && $stable(
      codeword.codeword
  ) && $stable(
      {codeword.blk, codeword.block, codeword.last}
  ) && status_moved_ok(
      codeword.job.meta.status,
      $past(
          codeword.job.meta.status
      ),
      $past(
          slot_bus.kill.valid && slot_bus.kill.gen_en
      ),
      $past(
          slot_bus.kill.status)
  ))
  else report_failure("a_out_held");

  // A codeword of length N leaves every position from N upward clear
  a_codeword_length :
  assert property (@(posedge clk) disable iff (!checking)
                   codeword.valid && codeword.job.meta.status == StOk |->
                   (codeword.codeword & above_n) == '0)
  else report_failure("a_codeword_length");

  // BLOCKS
  a_info_pc_apart :
  assert property (@(posedge clk) disable iff (!checking)
                   cbits.valid && cbits.job.meta.status == StOk |->
                   (cbits.cons.info & cbits.cons.pc) == '0)
  else report_failure("a_info_pc_apart");

  a_pdcch_one_block :
  assert property (@(posedge clk) disable iff (!checking)
                   codeword.valid && codeword.job.desc.kind == KindPdcch |->
                   codeword.last && !codeword.block && codeword.cons.pc == '0)
  else report_failure("a_pdcch_one_block");

  // Block 1 follows block 0 of the same job
  logic second_due;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_due <= 1'b0;
    end else if (codeword.valid && codeword.ready) begin
      second_due <= !codeword.last;
    end
  end

  a_block_order :
  assert property (@(posedge clk) disable iff (!checking)
                   codeword.valid |-> codeword.block == second_due)
  else report_failure("a_block_order");

endmodule
