module hps_regs_port_chk
  import hps_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic slot_strobe,

    input logic                psel,
    input logic                penable,
    input logic                pwrite,
    input logic [ApbAddrW-1:0] paddr,
    input logic [ApbDataW-1:0] pwdata,
    input logic                pready,
    input logic                pslverr,

    input logic               gen_push_valid,
    input logic               gen_push_ready,
    input kind_e              gen_push_kind,
    input logic               pay_free,
    input logic               pay_busy,
    input logic               srch_push_valid,
    input logic               srch_push_ready,
    input logic [QueueIdxW:0] gen_count,
    input logic [QueueIdxW:0] srch_count,
    input logic               abort_valid,
    input logic               abort_ready,
    input logic               slot_load_taken,
    input logic               slot_load_armed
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

  localparam int unsigned StrobeGap = 64;

  default clocking cb @(posedge clk);
  endclocking

  // APB4 MASTER RULES
  // In hps_top psel falls with the port reset, two cycles before this unit's
  // reset, so an access can vanish here without completing. The rules that
  // span two cycles are therefore checked two cycles late, where the unit
  // reset disables them, and only after three cycles out of reset.
  logic [2:0] run_q;  // rst_n in each of the last three cycles

  always_ff @(posedge clk) begin
    run_q <= {run_q[1:0], rst_n};
  end

  apb_setup_then_access :
  assert property (disable iff (!checking)
      &run_q && $past(psel && !penable, 3) |-> $past(psel && penable, 2));

  apb_stable_while_waiting :
  assert property (disable iff (!checking)
      &run_q && $past(psel && penable && !pready, 3) |-> $past(psel && penable, 2)
      && $past({pwrite, paddr, pwdata}, 2) == $past({pwrite, paddr, pwdata}, 3));

  // The register file decodes the request it copied before the access phase
  apb_stable_into_access :
  assert property (disable iff (!checking)
      &run_q && $past(psel && !penable, 3)
      |-> $past({pwrite, paddr, pwdata}, 2) == $past({pwrite, paddr, pwdata}, 3));

  // STROBE HISTORY
  // Bit d is a strobe d cycles ago with no reset since
  logic [StrobeHoldCycles:1] strobe_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      strobe_age <= '0;
    end else begin
      strobe_age <= {strobe_age[StrobeHoldCycles-1:1], slot_strobe};
    end
  end

  // APB4 SLAVE
  no_ready_after_reset :
  assert property (!rst_n |=> !pready);

  ready_only_in_access :
  assert property (disable iff (!checking) &run_q && $past(pready, 2) |-> $past(psel && penable, 2));

  error_only_with_ready :
  assert property (disable iff (!checking) pslverr |-> pready);

  // Every access waits at least one cycle, so pready never rises in the
  // first access cycle and never stays high for two
  ready_after_wait :
  assert property (disable iff (!checking) pready |-> $past(psel && penable && !pready));

  ready_one_cycle :
  assert property (disable iff (!checking) pready |=> !pready);

  // An access is never taken in the strobe cycle or the hold cycles after it,
  // so it never completes in the cycle after any of them
  no_ready_after_strobe :
  assert property (disable iff (!checking) pready |-> strobe_age == '0);

  // HOST REQUESTS
  // The register file waits out the same strobe cycles as the sequencer, so a
  // request it raises is always taken at once and completes in the next cycle.
  request_outside_hold :
  assert property (disable iff (!checking) gen_push_valid || srch_push_valid || abort_valid |->
                   !slot_strobe && strobe_age[StrobeHoldCycles-1:1] == '0);

  request_then_ready :
  assert property (disable iff (!checking) gen_push_valid || srch_push_valid || abort_valid |=>
                   pready);

  gen_push_taken :
  assert property (disable iff (!checking) gen_push_valid |-> gen_push_ready);

  srch_push_taken :
  assert property (disable iff (!checking) srch_push_valid |-> srch_push_ready);

  abort_taken :
  assert property (disable iff (!checking) abort_valid |-> abort_ready);

  gen_push_not_full :
  assert property (disable iff (!checking) gen_push_valid |-> 32'(gen_count) < QueueDepth);

  srch_push_not_full :
  assert property (disable iff (!checking) srch_push_valid |-> 32'(srch_count) < QueueDepth);

  // A UCI push needs a free payload entry and no copy in progress
  uci_push_entry_free :
  assert property (disable iff (!checking) gen_push_valid && gen_push_kind == KindUci |->
                   pay_free && !pay_busy);

  // A payload staging write completes only if it was taken with no copy running
  logic pay_write_done;

  assign pay_write_done = pready && pwrite && !pslverr && paddr >= RegUciPayload &&
                          paddr < RegUciPayload + ApbAddrW'(4 * UciPayloadRegs);

  pay_write_outside_copy :
  assert property (disable iff (!checking) &run_q && pay_write_done |-> !$past(pay_busy));

  one_request :
  assert property (disable iff (!checking) $onehot0({gen_push_valid, srch_push_valid, abort_valid}));

  slot_load_taken_armed :
  assert property (disable iff (!checking) slot_load_taken |-> slot_load_armed && slot_strobe);

  // STROBE SPACING
  logic [6:0] since_strobe;
  logic strobe_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_strobe <= '0;
      strobe_seen  <= 1'b0;
    end else if (slot_strobe) begin
      since_strobe <= '0;
      strobe_seen  <= 1'b1;
    end else if (since_strobe != '1) begin
      since_strobe <= since_strobe + 1'b1;
    end
  end

  strobe_spacing :
  assert property (disable iff (!checking) slot_strobe && strobe_seen |-> 32'(since_strobe) >= StrobeGap - 1);

endmodule
