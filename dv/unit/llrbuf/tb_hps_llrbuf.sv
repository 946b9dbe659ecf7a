// Unit testbench of hps_llrbuf: stream framing, loopback, clears and read ports.
`timescale 1ns / 1ps

module tb;
  import hps_pkg::*;

  localparam int unsigned CycleLimit = 2_000_000;
  localparam int unsigned Ports = LlrReadPorts;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // INTERFACES AND DUT
  hps_slot_if slot_bus ();
  hps_csr_if csr ();
  hps_llr_wr_if loop_wr ();
  hps_llr_rd_if rd0 ();
  hps_llr_rd_if rd1 ();
  hps_llr_rd_if rd2 ();
  hps_llr_rd_if rd3 ();

  logic s_axis_llr_tvalid;
  logic s_axis_llr_tready;
  logic [LlrTdataW-1:0] s_axis_llr_tdata;
  logic [LlrTuserW-1:0] s_axis_llr_tuser;
  logic s_axis_llr_tlast;

  hps_llrbuf u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_bus         (slot_bus.sink),
      .csr              (csr.llrbuf),
      .s_axis_llr_tvalid(s_axis_llr_tvalid),
      .s_axis_llr_tready(s_axis_llr_tready),
      .s_axis_llr_tdata (s_axis_llr_tdata),
      .s_axis_llr_tuser (s_axis_llr_tuser),
      .s_axis_llr_tlast (s_axis_llr_tlast),
      .loop_wr          (loop_wr.sink),
      .rd0              (rd0.slave),
      .rd1              (rd1.slave),
      .rd2              (rd2.slave),
      .rd3              (rd3.slave)
  );

  logic [Ports-1:0] rd_en;
  logic [Ports-1:0] rd_bank;
  logic [WordAddrW-1:0] rd_addr[Ports];
  logic [Ports-1:0] rd_data_valid;
  logic [Ports-1:0] rd_word_valid;
  logic [WordW-1:0] rd_data[Ports];

  assign rd0.en = rd_en[0];
  assign rd1.en = rd_en[1];
  assign rd2.en = rd_en[2];
  assign rd3.en = rd_en[3];
  assign rd0.bank = rd_bank[0];
  assign rd1.bank = rd_bank[1];
  assign rd2.bank = rd_bank[2];
  assign rd3.bank = rd_bank[3];
  assign rd0.addr = rd_addr[0];
  assign rd1.addr = rd_addr[1];
  assign rd2.addr = rd_addr[2];
  assign rd3.addr = rd_addr[3];
  assign rd_data_valid = {rd3.data_valid, rd2.data_valid, rd1.data_valid, rd0.data_valid};
  assign rd_word_valid = {rd3.word_valid, rd2.word_valid, rd1.word_valid, rd0.word_valid};
  assign rd_data[0] = rd0.data;
  assign rd_data[1] = rd1.data;
  assign rd_data[2] = rd2.data;
  assign rd_data[3] = rd3.data;

  // REFERENCE MODEL
  // Bank contents and valid bits as the Interface note defines them, with
  // each update applied on the edge where the buffer makes it visible.
  int mem  [2][BankWords];
  bit vld  [2][BankWords];
  bit open;
  int word;
  bit held;

  typedef struct {
    int bank;
    int addr;
    int data;
  } write_t;
  typedef struct {
    int bank;
    int first;
    int last;
  } clear_t;
  typedef struct {
    longint due;
    bit valid;
    int data;
  } read_t;

  write_t pending_write[$];
  write_t new_write[$];
  clear_t pending_clear[$];
  clear_t new_clear[$];
  read_t reads[Ports][$];
  bit drop_last_cycle;

  // STIMULUS STATE
  typedef struct {
    int slot;
    bit first;
    bit last;
    int data;
  } beat_t;
  beat_t beats[$];
  beat_t held_beat;

  longint cycle;
  int errors;
  int cur_slot;
  int p_valid;
  int p_loop;
  int p_read;
  int p_clear;
  int drops_seen;
  int drops_expected;
  int words_written;
  int reads_checked;
  int reads_nonzero;
  int reads_valid;
  int reads_not_valid;
  bit hold_reset;
  bit rst_n_seen;
  bit rst_n_seen_before;
  bit expect_first_accept;
  bit loaded_after_reset;
  bit sweep_active;
  int sweep_word;
  int loop_force;
  int held_future;
  int held_loop;
  int held_at_start;
  int held_then_loop;
  int resets_with_held;

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int pack(int data);
    int packed_word = 0;
    for (int lane = 0; lane < 4; lane++) begin
      packed_word |= ((data >> (8 * lane)) & 63) << (6 * lane);
    end
    return packed_word;
  endfunction

  function automatic int slot_ahead(int tag, int slot);
    int diff = (tag - slot) & 16'hFFFF;
    return diff >= 32768 ? diff - 65536 : diff;
  endfunction

  // MONITOR, MODEL AND DRIVERS
  always @(posedge clk) begin
    cycle++;
    if (cycle > CycleLimit) $fatal(1, "cycle limit reached");

    // tready is low in the first cycle after reset and high in the second
    if (rst_n && rst_n_seen && !rst_n_seen_before && expect_first_accept) begin
      if (!(s_axis_llr_tvalid && s_axis_llr_tready))
        fail("beat in the second cycle after reset not accepted");
      expect_first_accept = 1'b0;
    end
    rst_n_seen_before = rst_n_seen;
    rst_n_seen = rst_n;

    // Read data due in this cycle
    for (int port = 0; port < Ports; port++) begin
      automatic bit due = reads[port].size() != 0 && reads[port][0].due == cycle;
      if (rst_n && rd_data_valid[port] != due)
        fail($sformatf("port %0d data_valid %0b", port, rd_data_valid[port]));
      if (due) begin
        if (rst_n && int'(rd_data[port]) != reads[port][0].data)
          fail($sformatf("port %0d read %h, expected %h", port, rd_data[port], reads[port][0].data
               ));
        if (rst_n && rd_word_valid[port] != reads[port][0].valid)
          fail($sformatf("port %0d valid bit %0b, expected %0b", port, rd_word_valid[port],
                         reads[port][0].valid));
        if (reads[port][0].data != 0) reads_nonzero++;
        if (reads[port][0].valid) reads_valid++;
        else reads_not_valid++;
        reads_checked++;
        void'(reads[port].pop_front());
      end
    end

    // Drop pulse of the previous cycle
    if (rst_n && csr.llr_drop != drop_last_cycle) fail("llr_drop pulse mismatch");
    if (rst_n && csr.llr_drop) drops_seen++;
    drop_last_cycle = 1'b0;

    if (!rst_n) begin
      if (held) resets_with_held++;
      held = 1'b0;
      open = 1'b0;
      word = 0;
      pending_write.delete();
      pending_clear.delete();
      for (int port = 0; port < Ports; port++) reads[port].delete();
      for (int b = 0; b < 2; b++) begin
        for (int w = 0; w < BankWords; w++) vld[b][w] = 1'b0;
      end
    end else begin
      automatic bit stage_valid = held;
      automatic beat_t stage = held_beat;

      if (s_axis_llr_tready != (!held && rst_n_seen_before))
        fail($sformatf("tready %0b with a beat held %0b", s_axis_llr_tready, held));

      if (slot_bus.slot_start) open = 1'b0;

      // Loopback write
      if (loop_wr.valid && loop_wr.ready) begin
        new_write.push_back('{int'(slot_bus.fill_bank), int'(loop_wr.addr), int'(loop_wr.data)});
      end

      // Stream beat, the held one or the one transferred in this cycle
      if (s_axis_llr_tvalid && s_axis_llr_tready) begin
        stage_valid = 1'b1;
        stage = '{
            int'(s_axis_llr_tuser[SlotW-1:0]),
            s_axis_llr_tuser[SlotW],
            s_axis_llr_tlast,
            int'(s_axis_llr_tdata)
        };
        if (beats.size() != 0) void'(beats.pop_front());
      end

      if (stage_valid) begin
        automatic int ahead = slot_ahead(stage.slot, int'(slot_bus.slot));
        automatic bit future = slot_bus.slot_loaded && ahead > 0;
        if (future || loop_wr.valid) begin
          if (!held && future) held_future++;
          if (!held && !future) held_loop++;
          if (held && !future) held_then_loop++;
          held = 1'b1;
          held_beat = stage;
        end else begin
          automatic bit write = 1'b0;
          automatic int addr = 0;
          if (held && slot_bus.slot_start) held_at_start++;
          held = 1'b0;
          if (slot_bus.slot_loaded && ahead == 0) begin
            if (stage.first) begin
              write = 1'b1;
              addr  = 0;
              open  = !stage.last;
              word  = 1;
            end else begin
              if (open && word < BankWords) begin
                write = 1'b1;
                addr  = word;
                word++;
              end
              if (stage.last) open = 1'b0;
            end
          end
          if (write) begin
            new_write.push_back('{int'(slot_bus.fill_bank), addr, pack(stage.data)});
            words_written++;
          end else begin
            drop_last_cycle = 1'b1;
            drops_expected++;
          end
        end
      end

      // Reads issued in this cycle see the state before this edge
      for (int port = 0; port < Ports; port++) begin
        if (rd_en[port]) begin
          automatic int b = int'(rd_bank[port]);
          automatic int a = int'(rd_addr[port]);
          reads[port].push_back('{cycle + LlrReadLatency, vld[b][a], vld[b][a] ? mem[b][a] : 0});
        end
      end

      // Updates on this edge: writes, then the bank clear, then range clears
      foreach (pending_write[k]) begin
        mem[pending_write[k].bank][pending_write[k].addr] = pending_write[k].data;
        vld[pending_write[k].bank][pending_write[k].addr] = 1'b1;
      end
      if (slot_bus.slot_start) begin
        for (int w = 0; w < BankWords; w++) vld[slot_bus.fill_bank][w] = 1'b0;
      end
      foreach (pending_clear[k]) begin
        for (int w = pending_clear[k].first; w <= pending_clear[k].last; w++)
        vld[pending_clear[k].bank][w] = 1'b0;
      end
      pending_write = new_write;
      new_write.delete();
      if (loop_wr.clear_valid) begin
        new_clear.push_back('{int'(loop_wr.clear_bank), int'(loop_wr.clear_first),
                            int'(loop_wr.clear_last)});
      end
      pending_clear = new_clear;
      new_clear.delete();
    end

    // Stream driver; a stalled beat is held
    if (!(s_axis_llr_tvalid && !s_axis_llr_tready)) begin
      if (s_axis_llr_tvalid && s_axis_llr_tready && beats.size() == 0) begin
        s_axis_llr_tvalid <= 1'b0;
      end else if (beats.size() != 0 && (chance(p_valid) || (!rst_n && expect_first_accept))) begin
        s_axis_llr_tvalid <= 1'b1;
        s_axis_llr_tdata  <= beats[0].data;
        s_axis_llr_tuser  <= {beats[0].first, SlotW'(beats[0].slot)};
        s_axis_llr_tlast  <= beats[0].last;
      end else begin
        s_axis_llr_tvalid <= 1'b0;
      end
    end
    if (!rst_n && !expect_first_accept) s_axis_llr_tvalid <= 1'b0;

    // Loopback driver into the fill bank
    loop_wr.valid <= rst_n && (loop_force != 0 || chance(p_loop));
    if (loop_force != 0) loop_force--;
    loop_wr.addr <= WordAddrW'($urandom);
    loop_wr.data <= WordW'($urandom);
    loop_wr.clear_valid <= rst_n && chance(p_clear);
    begin
      automatic int first = $urandom % BankWords;
      automatic int span = chance(50) ? $urandom % 40 : $urandom % BankWords;
      loop_wr.clear_first <= WordAddrW'(first);
      loop_wr.clear_last  <= WordAddrW'((first + span) >= BankWords ? BankWords - 1 : first + span);
      loop_wr.clear_bank  <= 1'($urandom);
    end

    // Reads of the search bank, random or a sweep of every word
    for (int port = 0; port < Ports; port++) begin
      rd_en[port]   <= rst_n && (sweep_active || chance(p_read));
      rd_bank[port] <= !slot_bus.fill_bank;
      rd_addr[port] <= sweep_active ? WordAddrW'(sweep_word + port) : WordAddrW'($urandom);
    end
    if (sweep_active) begin
      sweep_word = sweep_word + Ports;
      if (sweep_word >= BankWords) sweep_active = 1'b0;
    end

    rst_n <= !hold_reset;
  end

  // STIMULUS HELPERS
  task automatic packet(int slot, int count, bit with_first);
    for (int b = 0; b < count; b++) begin
      beats.push_back('{slot, with_first && b == 0, b == count - 1, int'($urandom)});
    end
  endtask

  task automatic wait_beats(int limit, int left = 0);
    for (int n = 0; n < limit; n++) begin
      @(posedge clk);
      if (beats.size() <= left) return;
    end
    fail("stream beats not taken");
  endtask

  task automatic next_slot();
    cur_slot++;
    slot_bus.slot <= SlotW'(cur_slot);
    slot_bus.fill_bank <= cur_slot[0];
    slot_bus.slot_start <= 1'b1;
    slot_bus.slot_loaded <= 1'b1;
    @(posedge clk);
    slot_bus.slot_start <= 1'b0;
  endtask

  // Reads every word of the search bank once, on all four ports
  task automatic sweep_search_bank();
    sweep_word   = 0;
    sweep_active = 1'b1;
    while (sweep_active) @(posedge clk);
    repeat (LlrReadLatency + 1) @(posedge clk);
  endtask

  task automatic expect_waiting(int cycles);
    for (int n = 0; n < cycles; n++) begin
      @(posedge clk);
      if (s_axis_llr_tvalid && s_axis_llr_tready) fail("future beat accepted early");
    end
  endtask

  // TEST SEQUENCE
  initial begin
    errors = 0;
    cycle = 0;
    cur_slot = 700;
    p_valid = 100;
    p_loop = 0;
    p_read = 0;
    p_clear = 0;
    hold_reset = 1'b1;
    rst_n_seen = 1'b0;
    rst_n_seen_before = 1'b0;
    expect_first_accept = 1'b0;
    s_axis_llr_tvalid = 1'b0;
    s_axis_llr_tdata = '0;
    s_axis_llr_tuser = '0;
    s_axis_llr_tlast = 1'b0;
    loop_wr.valid = 1'b0;
    loop_wr.clear_valid = 1'b0;
    rd_en = '0;
    slot_bus.slot_start = 1'b0;
    slot_bus.slot_loaded = 1'b0;
    slot_bus.slot = '0;
    slot_bus.fill_bank = 1'b0;
    slot_bus.kill = '0;
    drop_last_cycle = 1'b0;
    sweep_active = 1'b0;
    loop_force = 0;

    repeat (3) @(posedge clk);
    hold_reset = 1'b0;
    repeat (2) @(posedge clk);

    // Before the slot is loaded every beat is dropped
    $display("phase: not loaded");
    packet(cur_slot, 20, 1'b1);
    wait_beats(1000);

    // A full packet, then beats past word 2047
    $display("phase: full packet");
    next_slot();
    packet(cur_slot, BankWords + 5, 1'b1);
    wait_beats(10000);
    next_slot();
    sweep_search_bank();

    // Future packet is held at its first beat until its slot, past packet is dropped
    $display("phase: future and past slots");
    packet(cur_slot + 1, 30, 1'b1);
    wait_beats(10, 29);
    expect_waiting(200);
    next_slot();
    wait_beats(1000);
    packet(cur_slot - 1, 10, 1'b1);
    packet(cur_slot - 300, 5, 1'b1);
    wait_beats(1000);
    next_slot();
    sweep_search_bank();

    // Remainder of a packet after the strobe, and a first beat in mid-packet
    $display("phase: remainder and restart");
    packet(cur_slot, 400, 1'b1);
    repeat (150) @(posedge clk);
    next_slot();
    packet(cur_slot, 5, 1'b0);
    wait_beats(2000);
    packet(cur_slot, 100, 1'b1);
    packet(cur_slot, 50, 1'b1);
    beats[120].first = 1'b1;
    packet(cur_slot, 10, 1'b0);
    wait_beats(2000);
    next_slot();
    sweep_search_bank();

    // First beats of later slots under tvalid gaps, held across one or two
    // strobes, with loopback writes at the slot start and during the packet
    $display("phase: held beats");
    p_valid = 30;
    for (int round = 0; round < 8; round++) begin
      automatic int ahead = 1 + round % 2;
      automatic int length = 20 + $urandom % 40;
      packet(cur_slot + ahead, length, 1'b1);
      wait_beats(1000, length - 1);
      expect_waiting(20 + $urandom % 100);
      if (ahead == 2) begin
        next_slot();
        expect_waiting(20);
      end
      if (round >= 4) begin
        @(negedge clk);
        loop_force = round - 3;
        @(posedge clk);
      end
      next_slot();
      repeat (3 + $urandom % 8) @(posedge clk);
      @(negedge clk);
      loop_force = 1 + $urandom % 3;
      wait_beats(2000);
      next_slot();
      sweep_search_bank();
    end

    // Loopback collisions, range clears and reads under traffic
    $display("phase: loopback and clears");
    p_valid = 80;
    p_loop  = 30;
    p_read  = 60;
    p_clear = 3;
    for (int round = 0; round < 12; round++) begin
      automatic int ahead = chance(30) ? 40 : 0;
      packet(cur_slot, 300 + $urandom % 1800, 1'b1);
      if (ahead != 0) packet(cur_slot + 1, ahead, 1'b1);
      wait_beats(20000, ahead);
      repeat ($urandom % 100) @(posedge clk);
      next_slot();
    end
    p_loop  = 0;
    p_clear = 0;
    sweep_search_bank();

    // Reset in mid-packet, then a beat in the first cycle after reset
    $display("phase: reset");
    for (int round = 0; round < 6; round++) begin
      loaded_after_reset = !round[0];
      p_valid = 100;
      packet(cur_slot, 500, 1'b1);
      repeat (100 + $urandom % 200) @(posedge clk);
      // Rounds 4 and 5 reset with a beat of the next slot held
      if (round >= 4) begin
        beats.delete();
        repeat (2) @(posedge clk);
        packet(cur_slot + 1, 20, 1'b1);
        wait_beats(10, 19);
        repeat (5) @(posedge clk);
      end
      hold_reset = 1'b1;
      repeat (2) @(posedge clk);
      beats.delete();
      slot_bus.slot_loaded <= loaded_after_reset;
      repeat (2) @(posedge clk);
      // A first beat at once, or a stale remainder before the next first beat
      if (round < 2) packet(cur_slot, 1, 1'b1);
      packet(cur_slot, 5, 1'b0);
      packet(cur_slot, 64, 1'b1);
      expect_first_accept = 1'b1;
      hold_reset = 1'b0;
      repeat (4) @(posedge clk);
      if (expect_first_accept) fail("first beat after reset not offered");
      wait_beats(2000);
      next_slot();
      sweep_search_bank();
    end

    repeat (10) @(posedge clk);
    if (held_future == 0 || held_loop == 0 || held_at_start == 0 || held_then_loop == 0
        || resets_with_held == 0)
      fail($sformatf(
           "held beats: %0d future, %0d loopback, %0d at a slot start, %0d loopback after hold, %0d at reset",
           held_future,
           held_loop,
           held_at_start,
           held_then_loop,
           resets_with_held
           ));
    if (reads_valid == 0 || reads_not_valid == 0)
      fail($sformatf("reads of %0d valid and %0d not valid words", reads_valid, reads_not_valid));
    if (drops_seen != drops_expected)
      fail($sformatf("%0d drop pulses, %0d expected", drops_seen, drops_expected));
    $display("words %0d, drops %0d, reads %0d (%0d non-zero, %0d of words not valid)",
             words_written, drops_seen, reads_checked, reads_nonzero, reads_not_valid);
    $display(
        "held beats: %0d future, %0d loopback, %0d at a slot start, %0d loopback after hold, %0d at reset",
        held_future, held_loop, held_at_start, held_then_loop, resets_with_held);
    if (errors == 0) $display("PASS tb_hps_llrbuf");
    else $display("FAIL tb_hps_llrbuf: %0d errors", errors);
    $finish;
  end

endmodule
