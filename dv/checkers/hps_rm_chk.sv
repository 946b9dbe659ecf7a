// Bound checker of the rate matcher.
module hps_rm_chk
  import hps_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          hps_slot_if.sink  slot_bus,
          hps_cw_if.sink    codeword,
          hps_sym_if.source sym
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

  localparam int unsigned PairsW = UciEW;

  // PAIR COUNT
  logic [PairsW-1:0] pairs_q;
  logic [PairsW-1:0] pairs_due;
  logic beat_taken;

  assign beat_taken = sym.valid && sym.ready;
  assign pairs_due = sym.beat.job.desc.kind == KindUci ? PairsW'(sym.beat.job.desc.e >> 1) :
      PairsW'(e_of_al(sym.beat.job.desc.al) >> 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pairs_q <= '0;
    end else if (beat_taken) begin
      pairs_q <= sym.beat.last ? '0 : pairs_q + PairsW'(sym.beat.has_symbol);
    end
  end

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !sym.valid)
  else report_failure("a_reset_quiet");

  // HANDSHAKE
  a_beat_held :
  assert property (@(posedge clk) disable iff (!checking)
                   sym.valid && !sym.ready |=> sym.valid && $stable(
      sym.beat
  ))
  else report_failure("a_beat_held");

  // BEATS
  a_pair_ok_only :
  assert property (@(posedge clk) disable iff (!checking)
                   sym.valid && sym.beat.has_symbol |-> sym.beat.job.meta.status == StOk)
  else report_failure("a_pair_ok_only");

  a_closing_is_last :
  assert property (@(posedge clk) disable iff (!checking)
                   sym.valid && !sym.beat.has_symbol |->
                   sym.beat.last && sym.beat.job.meta.status != StOk && sym.beat.bits == '0)
  else report_failure("a_closing_is_last");

  a_pairs_per_job :
  assert property (@(posedge clk) disable iff (!checking)
                   sym.valid && sym.beat.has_symbol |->
                   pairs_q < pairs_due && (sym.beat.last == (pairs_q + PairsW'(1) == pairs_due)))
  else report_failure("a_pairs_per_job");

  // A closing beat ends a job before its last pair
  a_closing_cuts :
  assert property (@(posedge clk) disable iff (!checking)
                   sym.valid && !sym.beat.has_symbol && sym.beat.job.meta.status != StInvalid &&
                   sym.beat.job.meta.status != StLate |-> pairs_q < pairs_due || pairs_due == '0)
  else report_failure("a_closing_cuts");

  a_job_steady :
  assert property (@(posedge clk) disable iff (!checking)
                   beat_taken && !sym.beat.last |=> !sym.valid ||
                   (sym.beat.job.meta.seq == $past(
      sym.beat.job.meta.seq
  ) && sym.beat.job.desc == $past(
      sym.beat.job.desc
  )))
  else report_failure("a_job_steady");

  // CODEWORD BLOCKS
  // Block 1 of a job is taken while its block 0 is read out, and no block 0 of
  // the next job is taken before the job's last pair has left.
  logic second_due;
  logic job_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_due <= 1'b0;
      job_open   <= 1'b0;
    end else begin
      if (codeword.valid && codeword.ready) begin
        second_due <= !codeword.last;
      end
      if (codeword.valid && codeword.ready && !second_due) begin
        job_open <= 1'b1;
      end else if (beat_taken && sym.beat.last) begin
        job_open <= 1'b0;
      end
    end
  end

  a_block_taken_in_order :
  assert property (@(posedge clk) disable iff (!checking)
                   codeword.valid && codeword.ready |-> codeword.block == second_due)
  else report_failure("a_block_taken_in_order");

  a_one_job_at_a_time :
  assert property (@(posedge clk) disable iff (!checking)
                   codeword.valid && codeword.ready && !second_due |-> !job_open)
  else report_failure("a_one_job_at_a_time");

  a_second_block_waits :
  assert property (@(posedge clk) disable iff (!checking)
                   second_due && !codeword.valid |-> codeword.ready)
  else report_failure("a_second_block_waits");

endmodule
