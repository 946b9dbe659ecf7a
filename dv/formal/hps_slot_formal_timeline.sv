module hps_slot_formal_timeline
  import hps_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic slot_strobe,

    input logic              slot_load_armed,
    input logic [ SlotW-1:0] slot_load_value,
    input logic [EpochW-1:0] epoch,            // epoch in force
    input logic              abort_take,
    input logic [ SlotW-1:0] abort_slot,

    output logic              busy,          // strobe processing, cycles 0 to 3
    output logic              begins,        // strobe that starts a slot
    output logic              begin_cycle,   // cycle 1, commit and overrun kill
    output logic              apply_cycle,   // cycle 2
    output logic              start_cycle,   // cycle 3, new slot visible
    output logic [ SlotW-1:0] next_slot,
    output logic              loaded,
    output logic [ SlotW-1:0] slot,
    output logic [EpochW-1:0] epoch_slot,    // epoch of the current slot
    output logic [EpochW-1:0] epoch_before,  // epoch in force before the current slot began
    output logic              abort_kill,    // cycle after an abort is taken
    output logic              abort_apply,   // cycle after that
    output logic [ SlotW-1:0] aborted_slot
);

  // STROBE PHASES
  logic [StrobeHoldCycles-2:0] phase;
  logic [StrobeHoldCycles-2:0] begin_phase;

  assign busy = slot_strobe || phase != '0;
  assign begins = slot_strobe && (loaded || slot_load_armed);
  assign begin_cycle = begin_phase[0];
  assign apply_cycle = begin_phase[1];
  assign start_cycle = begin_phase[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
      begin_phase <= '0;
      next_slot <= '0;
    end else begin
      phase <= {phase[StrobeHoldCycles-3:0], slot_strobe};
      begin_phase <= {begin_phase[StrobeHoldCycles-3:0], begins};
      if (begins) begin
        next_slot <= slot_load_armed ? slot_load_value : slot + 1'b1;
      end
    end
  end

  // SLOT AND EPOCHS
  // The counter is sampled at the end of cycle 2, after a commit of cycle 1
  // has moved the epoch, so the new slot and its epoch appear together in cycle 3.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded <= 1'b0;
      slot <= '0;
      epoch_slot <= '0;
      epoch_before <= '0;
    end else if (apply_cycle) begin
      loaded <= 1'b1;
      slot <= next_slot;
      epoch_slot <= epoch;
      epoch_before <= epoch_slot;
    end
  end

  // ABORT PHASES
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_kill   <= 1'b0;
      abort_apply  <= 1'b0;
      aborted_slot <= '0;
    end else begin
      abort_kill  <= abort_take;
      abort_apply <= abort_kill;
      if (abort_take) begin
        aborted_slot <= abort_slot;
      end
    end
  end

endmodule
