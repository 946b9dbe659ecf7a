// The order walk of hps_scl_crc writes every store bit that a PDCCH decode of
// A uses before table_ready rises (m72). start_kind is free but for the reserved kind, as hps_scl
// takes it from the command at a start. A of a PDCCH start lies in
// AMin..AMax, as hps_srch_enum dispatches only such sizes and the core's
// port checker asserts (a_cmd_size), and A of a UCI start is zero
// (a_cmd_uci_size). Every other input is free, as is the start state, with
// the reset asserted in the first cycle.
//
// A UCI start makes the table ready at once, and the walk that it begins
// runs on under the ready table. That walk is held to the same timing as
// any other, but its stores are not claimed, because a UCI decode reads no
// window flag from the table (task crc).
//
// Store bit z of a decode of any A is written by the pattern entry whose
// value is CrcBase - 1 - z (payload bits, z < A) or z (CRC bits), so the walk
// writes it in a fixed cycle and lane whatever A is. The invariants below
// name, for every cycle of a walk, the store bits already written and those
// in the write registers, which makes the proof a one-step induction.
module hps_scl_crc_walk_check
  import hps_pkg::*;
  import hps_rom_pkg::*;
  import hps_scl_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            start,
    input logic                            flush,
    input logic    [       AW-1:0]         start_a,
    input kind_e                           start_kind,
    input step_t                           step_read,
    input node_t                           node,
    input store_t  [ ListSize-1:0]         store,
    input logic                            store_change
);

  localparam int unsigned WalkLanes = 8;
  localparam int unsigned WalkCycles = (KMaxIl + WalkLanes - 1) / WalkLanes;

  logic table_ready;
  window_t window;
  logic [ListSize-1:0][CrcW-1:0] syndrome;
  logic settling;

  hps_scl_crc dut (
      .clk, .rst_n, .start, .flush, .start_a, .start_kind, .table_ready, .step_read, .node, .window,
      .store, .store_change, .syndrome, .settling
  );

  logic [StoreW-1:0] written;

  hps_scl_crc_written u_written (
      .clk, .rst_n, .flush, .start,
      .write_valid(dut.write_valid),
      .write_keep (dut.write_keep),
      .write_store(dut.write_store),
      .written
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

  // WALK CYCLE AND LANE OF EVERY STORE BIT
  // The pattern is a permutation of 0..KMaxIl-1. A store bit whose value is
  // missing gets an entry past the walk, so that the proof fails.
  typedef logic [7:0] bit_table_t[StoreW];

  function automatic bit_table_t pattern_entries();
    bit_table_t entries;
    for (int unsigned z = 0; z < StoreW; z++) begin
      int unsigned value;
      value = (z < CrcBase) ? CrcBase - 1 - z : z;
      entries[z] = 8'(WalkLanes * (WalkCycles + 1));
      for (int unsigned entry = 0; entry < KMaxIl; entry++) begin
        if (int'(CRC_IL_PATTERN[entry]) == value) entries[z] = 8'(entry);
      end
    end
    return entries;
  endfunction

  localparam bit_table_t PatternEntry = pattern_entries();

  function automatic logic used_bit(input int unsigned z, input logic [AW-1:0] a);
    return z >= CrcBase || KW'(z) < KW'(a);
  endfunction

  // INVARIANTS OF THE WALK
  // A walk runs for WalkCycles counts from the cycle after its start, and
  // each count's lanes are written one cycle later, the last with
  // write_last. A PDCCH walk, its writes and a ready table belong to a
  // start with A in range, and a ready PDCCH table is not written. A UCI
  // table is ready from the cycle after its start.
  logic walk_bound;
  logic walk_start;
  logic walk_write;
  logic walk_last;
  logic write_source;
  logic walk_a;
  logic ready_quiet;
  logic uci_ready;
  logic write_regs;
  logic walk_written;
  logic ready_written;

  assign walk_bound = !dut.walking || int'(dut.walk_count) < WalkCycles;
  assign walk_start = !(dut.walking && dut.walk_count == '0) || !dut.write_valid;
  assign walk_write = !(dut.walking && dut.walk_count != '0) || dut.write_valid;
  assign walk_last = !dut.write_last
                     || (!dut.walking && dut.write_valid && int'(dut.walk_count) == WalkCycles);
  assign write_source = !dut.write_valid || (dut.walking && dut.walk_count != '0) || dut.write_last;
  assign walk_a = dut.uci || !(dut.walking || dut.write_valid || dut.write_last || table_ready)
                  || (dut.a_q >= AW'(AMin) && dut.a_q <= AW'(AMax)
                      && dut.offset_q == KW'(KMaxIl) - KW'(dut.a_q) - KW'(CrcW));
  assign ready_quiet = dut.uci || !table_ready || (!dut.walking && !dut.write_valid && !dut.write_last);
  assign uci_ready = !dut.uci || table_ready || !(dut.walking || dut.write_valid || dut.write_last);

  // While the walk writes, the write registers hold count walk_count - 1,
  // so each used store bit of that count is in its lane, and every used store
  // bit of an earlier count is written. This holds for a PDCCH walk only.
  always_comb begin
    int count;
    count = int'(dut.walk_count) - 1;
    write_regs = 1'b1;
    walk_written = 1'b1;
    ready_written = 1'b1;
    for (int unsigned z = 0; z < StoreW; z++) begin
      if (!dut.uci && dut.write_valid && used_bit(z, dut.a_q) && int'(PatternEntry[z] / WalkLanes) == count) begin
        write_regs = write_regs && dut.write_keep[PatternEntry[z] % WalkLanes]
                     && dut.write_store[PatternEntry[z] % WalkLanes] == KW'(z);
      end
      if (!dut.uci && dut.write_valid && used_bit(z, dut.a_q) && int'(PatternEntry[z] / WalkLanes) < count) begin
        walk_written = walk_written && written[z];
      end
      if (!dut.uci && table_ready && used_bit(z, dut.a_q)) ready_written = ready_written && written[z];
    end
  end

  always_comb begin
    if (!first) begin
      a_walk_bound : assert (walk_bound);
      a_walk_start : assert (walk_start);
      a_walk_write : assert (walk_write);
      a_walk_last : assert (walk_last);
      a_write_source : assert (write_source);
      a_walk_a : assert (walk_a);
      a_ready_quiet : assert (ready_quiet);
      a_uci_ready : assert (uci_ready);
      a_write_regs : assert (write_regs);
      a_walk_written : assert (walk_written);
      a_ready_written : assert (ready_written);
    end
  end

endmodule
