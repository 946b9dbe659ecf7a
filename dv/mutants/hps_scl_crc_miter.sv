// Sequential miter of the CRC unit of the decoder core against a mutant copy
// (hps_scl_crc_gate), for m72. Both copies take the same inputs and start
// from the same state, with the reset asserted in the first cycle.
//
// M72: write_valid is set, not cleared, by a reset, flush or start, so the
//      mutant writes the order table once in the cycle after one, from the
//      lane registers of the cycle before. The walk that a start begins then
//      writes every store bit that a PDCCH decode uses before table_ready
//      rises. A UCI start makes the table ready at once while the walk still
//      runs, but its windows have every hit and unmasked flag clear, so the
//      table is never read in a UCI decode.
//
// The outputs must match in every cycle after the first, except the offset
// of a store bit whose hit flag is clear: hps_scl_path reads window.offset[z]
// only under window.hit[z] (the store update), so that offset is never used.
//
// Environment, as hps_scl drives the unit:
// - start_kind is free but for the reserved kind. hps_scl takes it from the
//   command at a start. A PBCH start has A 32.
// - A of a PDCCH start lies in AMin..AMax. hps_srch_enum dispatches no
//   candidate of another size (bad_size), and the core's port checker
//   asserts it on every command (a_cmd_size). A of a UCI start is zero, as
//   the port checker asserts (a_cmd_uci_size).
// - A window of a node with information bits is loaded only while the table
//   is ready. hps_scl_seq starts such a node only with table_ready, and a
//   start, flush or dead decode that clears table_ready also clears the step
//   that would load the window. The task seq of m72.sby proves this on
//   hps_scl_seq and hps_scl_crc connected as in hps_scl.
//
// Once the table of a PDCCH decode is ready, every store bit that the decode
// uses has been written by the walk since its start (task walk,
// hps_scl_crc_walk_check.sv, assumed here), and a write of the design is
// also a write of the mutant, so those bits are equal in the two tables.
// The state relation below makes the proof a one-step induction (smtbmc
// with bitwuzla, depth 1). Every check holds in the first cycle too, where
// both copies hold the same state, so the checks are not gated by that
// cycle. Ungated, the induction hypothesis equates the registers of the two
// copies outright, so the solver can merge them. Gated, the induction had
// not ended after 19 minutes.
module hps_scl_crc_miter
  import hps_pkg::*;
  import hps_rom_pkg::*;
  import hps_scl_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             start,
    input logic                             flush,
    input logic    [      AW-1:0]           start_a,
    input kind_e                            start_kind,
    input step_t                            step_read,
    input node_t                            node,
    input store_t  [ListSize-1:0]           store,
    input logic                             store_change
);

  localparam int unsigned WalkLanes = 8;
  localparam int unsigned WalkCycles = (KMaxIl + WalkLanes - 1) / WalkLanes;

  // OUTPUTS OF BOTH COPIES
  logic table_ready_gold;
  logic table_ready_gate;
  window_t window_gold;
  window_t window_gate;
  logic [ListSize-1:0][CrcW-1:0] syndrome_gold;
  logic [ListSize-1:0][CrcW-1:0] syndrome_gate;
  logic settling_gold;
  logic settling_gate;

  hps_scl_crc gold (
      .clk, .rst_n, .start, .flush, .start_a, .start_kind,
      .table_ready (table_ready_gold),
      .step_read, .node,
      .window      (window_gold),
      .store, .store_change,
      .syndrome    (syndrome_gold),
      .settling    (settling_gold)
  );

  hps_scl_crc_gate gate (
      .clk, .rst_n, .start, .flush, .start_a, .start_kind,
      .table_ready (table_ready_gate),
      .step_read, .node,
      .window      (window_gate),
      .store, .store_change,
      .syndrome    (syndrome_gate),
      .settling    (settling_gate)
  );

  // RESET AT THE START
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  always_comb if (first) assume (!rst_n);

  // ENVIRONMENT
  always_comb begin
    if (start && start_kind == KindPdcch) assume (start_a >= AW'(AMin) && start_a <= AW'(AMax));
    if (start && start_kind == KindUci) assume (start_a == '0);
    // A PBCH hypothesis is a PDCCH command of A 32, and no command carries
    // the reserved kind
    if (start && start_kind == KindPbch) assume (start_a == AW'(PbchA));
    if (start) assume (start_kind != KindReserved);
  end

  always_comb begin
    if (step_read.valid && step_read.sink != SinkStore && node.info_count != '0) begin
      assume (table_ready_gold);
    end
  end

  // The cycle after a reset, flush or start, in which the mutant writes
  logic after_clear = 1'b0;
  always_ff @(posedge clk) after_clear <= !rst_n || flush || start;

  // A window loaded since a UCI start, after which no flag may be set. A load
  // in the cycle of the start still belongs to the decode before.
  logic window_load;
  logic uci_loaded = 1'b0;

  assign window_load = step_read.valid && step_read.sink != SinkStore;

  always_ff @(posedge clk) uci_loaded <= !start && (uci_loaded || window_load);

  // USED STORE BITS of a decode of A
  function automatic logic used_bit(input int unsigned z, input logic [AW-1:0] a);
    return z >= CrcBase || KW'(z) < KW'(a);
  endfunction

  // STATE RELATION
  // Every register of the unit but the mutant's write_valid, the order table
  // and the window offsets is equal in the two copies.
  logic same_state;

  always_comb begin
    same_state = gold.uci == gate.uci
              && gold.a_q == gate.a_q
              && gold.offset_q == gate.offset_q
              && gold.crc_const == gate.crc_const
              && gold.walking == gate.walking
              && gold.walk_count == gate.walk_count
              && gold.kept_count == gate.kept_count
              && gold.write_last == gate.write_last
              && gold.table_ready == gate.table_ready
              && gold.write_keep == gate.write_keep
              && gold.write_store == gate.write_store
              && gold.write_index == gate.write_index
              && gold.window.hit == gate.window.hit
              && gold.window.unmasked == gate.window.unmasked
              && gold.partial == gate.partial
              && gold.crc_part == gate.crc_part
              && gold.settling == gate.settling;
  end

  // The mutant writes in the cycle after a clear, where the design does not
  logic same_write;

  assign same_write = after_clear ? (gate.write_valid && !gold.write_valid)
                                  : (gate.write_valid == gold.write_valid);

  // A window offset matters only under its hit flag
  logic same_offset;

  always_comb begin
    same_offset = 1'b1;
    for (int z = 0; z < StoreW; z++) begin
      if (gold.window.hit[z]) same_offset = same_offset && gold.window.offset[z] == gate.window.offset[z];
    end
  end

  // While the table of a PDCCH decode is ready, every used entry is equal
  logic same_table;

  always_comb begin
    same_table = 1'b1;
    for (int z = 0; z < StoreW; z++) begin
      if (used_bit(z, gold.a_q)) same_table = same_table && gold.order_table[z] == gate.order_table[z];
    end
  end

  // STORE BITS WRITTEN BY THE DESIGN'S WALK
  // Set by a write of the design, cleared with its walk. The task walk
  // proves that every used store bit is written once the table of a PDCCH
  // decode is ready,
  // and that is assumed here. A write of the design is a write of the mutant
  // too, so a written store bit is equal in the two tables.
  logic [StoreW-1:0] written;

  hps_scl_crc_written u_written (
      .clk, .rst_n, .flush, .start,
      .write_valid(gold.write_valid),
      .write_keep (gold.write_keep),
      .write_store(gold.write_store),
      .written
  );

  logic ready_written;
  logic written_clear;
  logic same_written;

  always_comb begin
    ready_written = 1'b1;
    same_written = 1'b1;
    for (int z = 0; z < StoreW; z++) begin
      if (gold.table_ready && !gold.uci && used_bit(z, gold.a_q)) ready_written = ready_written && written[z];
      if (written[z]) same_written = same_written && gold.order_table[z] == gate.order_table[z];
    end
  end

  always_comb if (!first) assume (ready_written);

  // Nothing is written yet in the cycle after a clear, where the mutant writes
  assign written_clear = !after_clear || written == '0;

  // OUTPUTS
  logic same_outputs;

  assign same_outputs = table_ready_gold == table_ready_gate
                     && window_gold.hit == window_gate.hit
                     && window_gold.unmasked == window_gate.unmasked
                     && syndrome_gold == syndrome_gate
                     && settling_gold == settling_gate;

  // In the first cycle both copies hold the same (any) state
  logic same_start;

  always_comb begin
    same_start = same_state && gold.write_valid == gate.write_valid
                 && gold.window.offset == gate.window.offset;
    for (int z = 0; z < StoreW; z++) begin
      same_start = same_start && gold.order_table[z] == gate.order_table[z];
    end
  end

  always_comb if (first) assume (same_start);

  // CHECKS
  always_comb begin
    a_state : assert (same_state);
    a_write : assert (same_write);
    a_offset : assert (same_offset);
    a_table : assert (!gold.table_ready || gold.uci || same_table);
    a_uci_window : assert (!gold.uci || !uci_loaded || (window_gold.hit == '0 && window_gold.unmasked == '0));
    a_written_clear : assert (written_clear);
    a_same_written : assert (same_written);
    a_outputs : assert (same_outputs);
  end

endmodule
