// Command intake, channel buffer halves, flush and decode lifecycle of a core.
module hps_scl_ctrl
  import hps_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    // Generate fields of the broadcast do not concern a core.
    /* verilator lint_off UNUSEDSIGNAL */
    input  kill_t                   kill,
    /* verilator lint_on UNUSEDSIGNAL */
    // COMMAND
    input  logic                    cmd_valid,
    // Only the slot and the kind are read here, the rest is held for the datapath.
    /* verilator lint_off UNUSEDSIGNAL */
    input  dec_cmd_t                cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    cmd_ready,
    // CHANNEL BUFFER
    output logic                    spare_free,
    output logic                    spare_half,
    output logic                    active_half,
    // DATAPATH
    output logic                    start,
    output dec_cmd_t                start_cmd,
    output logic                    flush,
    output logic                    dead,
    output logic                    drop,
    output logic                    sort_flush,
    // COMPLETION
    input  logic                    seq_running,
    input  logic                    seq_done,
    input  logic                    seq_busy,
    input  logic                    fork_busy,
    input  logic                    store_change,
    input  logic                    crc_settling,
    input  logic     [ListSize-1:0] failed,
    output logic                    settled,
    input  logic                    pick_done,
    // RESULT REGISTER
    input  logic                    result_full,
    input  logic                    result_release,
    output logic                    latch,
    output logic     [ DecIdxW-1:0] latch_entry,
    output logic                    latch_generation,
    output logic     [  CycleW-1:0] latch_cycles
);

  logic [1:0] busy;  // per half: holds a pending or active decode
  logic spare;
  logic pending_valid;
  logic pending_half;
  dec_cmd_t pending;
  logic active_valid;
  logic active_held;  // finished, waiting for the result register
  logic active_half_q;
  logic [SlotW-1:0] active_slot;
  logic [DecIdxW-1:0] active_entry;
  logic active_generation;
  logic [CycleW-1:0] cycles;  // count reported if the decode completes now

  logic kill_search;

  assign kill_search = kill.valid && kill.srch_en;

  // COMPLETION
  // A normal end waits for the last penalty, selection, fork check and
  // syndrome. A UCI decode then picks its winner and walks its payload. When
  // every path has failed, the decode ends in the cycle this is seen and every
  // pipeline is dropped.
  logic complete;
  logic active_uci;

  assign dead = seq_running && &failed;
  assign settled = seq_done && !seq_busy && !fork_busy && !store_change && !crc_settling;
  assign complete = (active_uci ? pick_done : settled) || dead;

  // EVENTS
  logic accept;
  logic kill_new;
  logic kill_pending;
  logic kill_active;
  logic finish_first;
  logic active_free;

  always_comb begin
    spare_free = !busy[spare];
    cmd_ready = !pending_valid && !busy[spare];
    accept = cmd_valid && cmd_ready;
    kill_new = accept && kill_search && kill.srch_slot == cmd.slot;
    kill_pending = pending_valid && kill_search && kill.srch_slot == pending.slot;
    kill_active = active_valid && kill_search && kill.srch_slot == active_slot;
    finish_first = active_valid && !active_held && complete && !kill_active;
    latch = active_valid && (active_held || complete) && !kill_active
            && (!result_full || result_release);
    active_free = !active_valid || latch;
    start = pending_valid && !kill_pending && active_free && !kill_active;
  end

  assign flush = kill_active;
  assign drop = kill_active || dead;
  assign sort_flush = drop || start;
  assign start_cmd = pending;
  assign spare_half = spare;
  assign active_half = active_half_q;
  assign latch_entry = active_entry;
  assign latch_generation = active_generation;
  assign latch_cycles = cycles;

  // HALVES
  // The spare pointer moves to the other half whenever its own half is taken
  // and the other is free, so a decode that ends or is flushed frees a half for
  // rate recovery at once.
  logic [1:0] busy_next;

  always_comb begin
    busy_next = busy;
    if (accept && !kill_new) busy_next[spare] = 1'b1;
    if (kill_pending) busy_next[pending_half] = 1'b0;
    if (kill_active || finish_first) busy_next[active_half_q] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy  <= '0;
      spare <= 1'b0;
    end else begin
      busy <= busy_next;
      if (busy_next[spare] && !busy_next[!spare]) spare <= !spare;
    end
  end

  // PENDING COMMAND
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_valid <= 1'b0;
    end else if (accept && !kill_new) begin
      pending_valid <= 1'b1;
    end else if (start || kill_pending) begin
      pending_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      pending <= cmd;
      pending_half <= spare;
    end
  end

  // ACTIVE DECODE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_valid <= 1'b0;
      active_held  <= 1'b0;
    end else if (start) begin
      active_valid <= 1'b1;
      active_held  <= 1'b0;
    end else if (kill_active || latch) begin
      active_valid <= 1'b0;
      active_held  <= 1'b0;
    end else if (finish_first) begin
      active_held <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      active_half_q <= pending_half;
      active_uci <= pending.kind == KindUci;
      active_slot <= pending.slot;
      active_entry <= pending.entry;
      active_generation <= pending.generation;
    end
  end

  // DECODE CYCLES
  // Counted from the cycle after the start up to and including the cycle in
  // which the result is complete. Waiting for the result register is not
  // counted. The register holds the count of the current cycle, so the result
  // latches a flop.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles <= '0;
    end else if (start) begin
      cycles <= CycleW'(1);
    end else if (active_valid && !active_held && !finish_first && cycles != '1) begin
      cycles <= cycles + 1'b1;
    end
  end

endmodule
