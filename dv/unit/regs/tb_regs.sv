// Unit testbench of hps_regs against a register model written from the Interface note.
module tb;
  import hps_pkg::*;
  import regs_tb_pkg::*;

  localparam int unsigned RandomCycles = 20000;
  localparam int unsigned StrobeGap = 64;
  localparam logic [ApbDataW-1:0] IrqAll = ApbDataW'((1 << IrqW) - 1);

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;
  logic slot_strobe;
  longint unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [ApbAddrW-1:0] paddr;
  logic [ApbDataW-1:0] pwdata;
  logic [ApbDataW/8-1:0] pstrb;
  logic [2:0] pprot;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  hps_slot_if slot_bus ();
  hps_host_if host ();
  hps_cfg_if cfg_gen ();
  hps_cfg_if cfg_srch ();
  hps_stop_if stop_bus ();
  hps_csr_if csr ();

  hps_regs u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot_strobe(slot_strobe),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .irq        (irq),
      .slot_bus   (slot_bus.sink),
      .host       (host.regs),
      .cfg_gen    (cfg_gen.bank),
      .cfg_srch   (cfg_srch.bank),
      .stop_bank  (stop_bus.bank),
      .csr        (csr.regs)
  );

  // SEQUENCER STUB
  // Host side of the slot sequencer as the hps_slot note gives it: the begin
  // cycle follows the strobe, the slot starts three cycles after it, and
  // requests wait out the four strobe cycles.
  logic [1:0] stub_hold;
  logic stub_begin;
  logic stub_apply;
  logic [SlotW-1:0] stub_begin_slot;
  logic stub_loaded;
  logic [SlotW-1:0] stub_slot;
  logic [QueueIdxW:0] stub_gen_count;
  logic [QueueIdxW:0] stub_srch_count;
  logic [SeqW-1:0] stub_gen_seq;
  logic [SeqW-1:0] stub_srch_seq;
  logic stub_late;
  logic stub_overrun;
  logic stub_llr_drop;
  logic stub_table_full;
  logic stub_hits_dropped;
  logic stub_pay_free;
  logic stub_pay_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stub_hold <= '0;
      stub_begin <= 1'b0;
      stub_apply <= 1'b0;
      stub_begin_slot <= '0;
      stub_loaded <= 1'b0;
      stub_slot <= '0;
      stub_gen_seq <= '0;
      stub_srch_seq <= '0;
    end else begin
      stub_hold  <= slot_strobe ? 2'd3 : (stub_hold != 0 ? stub_hold - 1'b1 : 2'd0);
      stub_begin <= slot_strobe && (stub_loaded || host.slot_load_armed);
      if (slot_strobe) begin
        stub_begin_slot <= host.slot_load_armed ? host.slot_load_value : stub_slot + 1'b1;
      end
      stub_apply <= stub_begin;
      if (stub_apply) begin
        stub_slot   <= stub_begin_slot;
        stub_loaded <= 1'b1;
      end
      if (host.gen_push_valid && host.gen_push_ready) begin
        stub_gen_seq <= stub_gen_seq + 1'b1;
      end
      if (host.srch_push_valid && host.srch_push_ready) begin
        stub_srch_seq <= stub_srch_seq + 1'b1;
      end
    end
  end

  assign host.gen_push_ready = !(slot_strobe || stub_hold != 0);
  assign host.srch_push_ready = !(slot_strobe || stub_hold != 0);
  assign host.abort_ready = !(slot_strobe || stub_hold != 0);
  assign host.slot_load_taken = slot_strobe && host.slot_load_armed;
  assign host.begin_valid = stub_begin;
  assign host.begin_slot = stub_begin_slot;
  assign host.gen_count = stub_gen_count;
  assign host.srch_count = stub_srch_count;
  assign host.gen_seq = stub_gen_seq;
  assign host.srch_seq = stub_srch_seq;
  assign host.late_event = stub_late;
  assign host.overrun_event = stub_overrun;
  assign host.table_full_event = stub_table_full;
  assign host.hits_dropped_event = stub_hits_dropped;
  assign host.pay_free = stub_pay_free;
  assign host.pay_busy = stub_pay_busy;
  assign csr.llr_drop = stub_llr_drop;
  assign slot_bus.slot = stub_slot;
  assign slot_bus.slot_loaded = stub_loaded;
  assign slot_bus.slot_start = 1'b0;
  assign slot_bus.fill_bank = stub_slot[0];
  assign slot_bus.kill = '0;

  logic [UeW-1:0] gen_ue;
  logic gen_parity;
  logic [UeW-1:0] srch_ue;
  logic srch_parity;

  assign cfg_gen.ue = gen_ue;
  assign cfg_gen.parity = gen_parity;
  assign cfg_srch.ue = srch_ue;
  assign cfg_srch.parity = srch_parity;

  logic stop_parity;
  al_code_t stop_al;
  logic [StopKBinW-1:0] stop_bin;

  assign stop_bus.parity = stop_parity;
  assign stop_bus.al = stop_al;
  assign stop_bus.k_bin = stop_bin;

  // REGISTER MODEL
  // The model takes an access in the first access cycle outside the strobe
  // hold and expects pready, pslverr and prdata for it in the next cycle.
  regs_model model = new();
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned completions = 0;
  longint unsigned last_done = 0;
  logic last_err = 1'b0;
  logic [ApbDataW-1:0] last_rdata = '0;
  logic [1:0] model_hold = '0;
  logic taken = 1'b0;
  logic want_err = 1'b0;
  logic want_read = 1'b0;
  logic [ApbDataW-1:0] want_rdata = '0;
  logic [StopPoints-1:0][PmBaseW-1:0] stop_want = '0;
  logic stop_want_valid = 1'b0;
  string stop_want_row = "";
  logic reset_seen = 1'b0;
  logic access_open = 1'b0;
  longint unsigned access_first = 0;
  longint unsigned strobe_at = 0;
  int unsigned load_event_takes = 0;
  int unsigned clear_event_takes = 0;
  int unsigned pay_waits = 0;
  int unsigned uci_pushes = 0;
  int unsigned uci_search_pushes = 0;
  int unsigned pbch_pushes = 0;
  int unsigned kind_refusals = 0;
  int unsigned pbch_search_pushes = 0;

  function automatic void fail(input string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic void expect_eq(input string what, input logic [1023:0] seen,
                                    input logic [1023:0] want);
    checks++;
    if (seen !== want) begin
      fail($sformatf("%s: seen 0x%0h, expected 0x%0h", what, seen, want));
    end
  endfunction

  always @(posedge clk) begin
    regs_ctx_t ctx;
    logic take;
    logic push_gen;
    logic push_srch;

    ctx.gen_count = stub_gen_count;
    ctx.srch_count = stub_srch_count;
    ctx.gen_seq = stub_gen_seq;
    ctx.srch_seq = stub_srch_seq;
    ctx.slot = stub_slot;
    ctx.loaded = stub_loaded;
    ctx.pay_free = stub_pay_free;

    // Search read port, one cycle after the address; the banks are known
    // from the cycle after the first reset cycle
    if (stop_want_valid) begin
      expect_eq($sformatf("stop threshold (%s)", stop_want_row), stop_bus.threshold, stop_want);
    end
    stop_want = model.stop_row(stop_parity, stop_al, stop_bin);
    stop_want_row = $sformatf("parity %0d al %0d bin %0d", stop_parity, stop_al, stop_bin);
    stop_want_valid = reset_seen;

    if (!rst_n) begin
      // The first reset cycle still completes an access taken before it
      if (reset_seen) expect_eq("pready in reset", pready, taken);
      model.reset();
      model_hold <= '0;
      taken = 1'b0;
      access_open = 1'b0;
      reset_seen = 1'b1;
    end else begin
      // Completion of the access taken in the cycle before
      expect_eq($sformatf("pready (addr 0x%0h)", paddr), pready, taken);
      if (pready) begin
        completions++;
        last_done = cycle;
        last_err  = pslverr;
        expect_eq($sformatf("pslverr (addr 0x%0h write %0d)", paddr, pwrite), pslverr, want_err);
        if (want_read) begin
          last_rdata = prdata;
          expect_eq($sformatf("prdata (addr 0x%0h)", paddr), prdata, want_rdata);
        end
      end

      // Access phase bookkeeping for the strobe tests
      if (slot_strobe) strobe_at = cycle;
      if (!psel || pready) begin
        access_open = 1'b0;
      end else if (penable && !access_open) begin
        access_open  = 1'b1;
        access_first = cycle;
      end

      // Take; payload staging writes and UCI pushes wait out a copy
      take = psel && penable && !pready && !(slot_strobe || model_hold != 0);
      if (take && pwrite && stub_pay_busy &&
          (regs_model::in_payload(paddr) || (paddr == RegGenPush && model.gen_uci()))) begin
        take = 1'b0;
        pay_waits++;
      end
      push_gen = 1'b0;
      push_srch = 1'b0;
      if (take) begin
        want_err   = model.error(paddr, pwrite, ctx);
        want_read  = !pwrite;
        want_rdata = model.read(paddr, ctx);
        push_gen   = pwrite && paddr == RegGenPush && !want_err;
        push_srch  = pwrite && paddr == RegSrchPush && !want_err;
        if (model.kind_refused(paddr, pwrite)) kind_refusals++;
      end

      // Writes that meet a report event in their take cycle
      if (take && pwrite) begin
        if ((paddr == RegTableFullCount && stub_table_full) ||
            (paddr == RegHitsDroppedCount && stub_hits_dropped)) begin
          load_event_takes++;
        end
        if (paddr == RegIrqStatus && (stub_table_full || stub_hits_dropped)) begin
          clear_event_takes++;
        end
      end

      // Host requests
      expect_eq("gen push", host.gen_push_valid && host.gen_push_ready, push_gen);
      expect_eq("srch push", host.srch_push_valid && host.srch_push_ready, push_srch);
      // The unpacked descriptors are checked in every cycle, not only at a
      // push
      expect_eq("gen descriptor", host.gen_push_desc, model.gen_desc());
      expect_eq("srch descriptor", host.srch_push_desc, model.srch_desc());
      if (push_gen) begin
        if (model.gen_uci()) uci_pushes++;
        if (model.gen_kind() == 2'd1) pbch_pushes++;
      end
      if (push_srch) begin
        if (model.srch_uci()) uci_search_pushes++;
        if (model.srch_kind() == 2'd1) pbch_search_pushes++;
      end
      expect_eq("abort", host.abort_valid && host.abort_ready, take && pwrite && paddr == RegAbort);
      if (host.abort_valid && host.abort_ready) begin
        expect_eq("abort slot", host.abort_slot, pwdata[SlotW-1:0]);
      end

      // Outputs of state
      expect_eq("irq", irq, |(model.irq_status & model.irq_enable));
      expect_eq("gain", csr.gain, model.gain);
      expect_eq("epoch", host.epoch, model.epoch);
      expect_eq("slot load armed", host.slot_load_armed, model.load_armed);
      expect_eq("slot load value", host.slot_load_value, model.load_value);
      expect_eq("cfg_gen", cfg_gen.cfg, model.cfg(gen_parity, gen_ue));
      expect_eq("cfg_srch", cfg_srch.cfg, model.cfg(srch_parity, srch_ue));
      checks++;
      if (host.uci_payload !== model.payload()) begin
        fail("uci payload differs from the staging words written");
      end

      // State update
      if (take) begin
        model.access(paddr, pwrite, pwdata, pstrb, ctx);
      end
      if (host.begin_valid) begin
        model.slot_begin(host.begin_slot);
      end
      if (host.slot_load_taken) begin
        model.load_armed = 1'b0;
      end
      model.events(stub_llr_drop, stub_overrun, stub_late, stub_table_full, stub_hits_dropped);
      model_hold <= slot_strobe ? 2'd3 : (model_hold != 0 ? model_hold - 1'b1 : 2'd0);
      taken = take;
    end
  end

  // DRIVERS
  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // One APB access; returns the completion cycle. A reset ends the access.
  task automatic apb(input logic write, input logic [ApbAddrW-1:0] addr,
                     input logic [ApbDataW-1:0] data = '0, input logic [3:0] strb = 4'hF);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
    @(negedge clk);
    penable = 1'b1;
    do begin
      @(posedge clk);
    end while (!(pready && rst_n) && rst_n);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data,
                    input logic [3:0] strb = 4'hF);
    apb(1'b1, addr, data, strb);
  endtask

  task automatic rd(input logic [ApbAddrW-1:0] addr);
    apb(1'b0, addr);
  endtask

  longint unsigned last_strobe = 0;

  task automatic strobe();
    @(negedge clk);
    while (last_strobe != 0 && cycle - last_strobe < StrobeGap + 1) @(negedge clk);
    slot_strobe = 1'b1;
    last_strobe = cycle;
    @(negedge clk);
    slot_strobe = 1'b0;
  endtask

  task automatic do_reset(input int unsigned cycles = 3);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    last_strobe = 0;
  endtask

  // Every mapped and a spread of unmapped word addresses
  function automatic logic [ApbAddrW-1:0] addr_at(input int unsigned index);
    return ApbAddrW'(index * 4);
  endfunction

  task automatic read_all();
    for (int unsigned word = 0; word < (1 << (ApbAddrW - 2)); word++) begin
      if (model.mapped(addr_at(word)) || word % 61 == 0) begin
        rd(addr_at(word));
      end
    end
  endtask

  // SCENARIOS
  logic [ApbAddrW-1:0] unmapped_list[] = '{
      12'h040,
      12'h0FC,
      12'h124,
      12'h13C,
      12'h174,
      12'h17C,
      12'h1FC,
      12'h2D8,
      12'h2FC,
      12'h300,
      12'h3FC,
      12'h418,
      12'h41C,
      12'h4F8,
      12'h500,
      12'h618,
      12'h6FC,
      12'h700,
      12'h80C,
      12'h8FC,
      12'h93C,
      12'h940,
      12'h9A0,
      12'h9FC,
      12'hA0C,
      12'hB3C,
      12'hB40,
      12'hBFC,
      12'hC00,
      12'hFFC
  };

  task automatic check_access_types();
    logic [ApbAddrW-1:0] addr;
    for (int unsigned word = 0; word < (1 << (ApbAddrW - 2)); word++) begin
      addr = addr_at(word);
      if (!model.mapped(
              addr
          ) || addr == RegGenPush || addr == RegSrchPush || addr == RegAbort || addr == RegCommit ||
              addr == RegSlotLoad) begin
        continue;
      end
      wr(addr, 32'hFFFF_FFFF);
      rd(addr);
      wr(addr, 32'hA5C3_5A3C, 4'b0101);
      rd(addr);
      wr(addr, 32'h0000_0000, 4'b1010);
      rd(addr);
    end
    // W1C of sticky bits raised by the stubs
    @(negedge clk);
    stub_llr_drop = 1'b1;
    stub_overrun = 1'b1;
    stub_table_full = 1'b1;
    stub_hits_dropped = 1'b1;
    @(negedge clk);
    stub_llr_drop = 1'b0;
    stub_overrun = 1'b0;
    stub_table_full = 1'b0;
    stub_hits_dropped = 1'b0;
    rd(RegIrqStatus);
    wr(RegIrqStatus, 32'h0000_0002);
    rd(RegIrqStatus);
    wr(RegIrqStatus, 32'hFFFF_FFFF, 4'b0000);
    rd(RegIrqStatus);
    wr(RegIrqStatus, 32'hFFFF_FFFF);
    rd(RegIrqStatus);

    // An event in the cycle of the W1C write that clears its bit, and in the
    // cycle of a counter write
    fork
      wr(RegIrqStatus, IrqAll);
      begin
        repeat (2) @(negedge clk);
        stub_llr_drop = 1'b1;
        @(negedge clk);
        stub_llr_drop = 1'b0;
      end
    join
    rd(RegIrqStatus);
    if (!last_rdata[IrqLlrDrop]) fail("LLR_DROP lost to a W1C write in the same cycle");
    fork
      wr(RegLlrDropCount, 32'h0000_0010);
      begin
        repeat (2) @(negedge clk);
        stub_llr_drop = 1'b1;
        @(negedge clk);
        stub_llr_drop = 1'b0;
      end
    join
    rd(RegLlrDropCount);
    if (last_rdata != 32'h11) fail("event lost to a counter write in the same cycle");
    wr(RegIrqStatus, IrqAll);
  endtask

  task automatic check_errors();
    // Unmapped words in every area, the threshold tables included
    foreach (unmapped_list[index]) begin
      rd(unmapped_list[index]);
      if (!last_err) fail($sformatf("no pslverr reading 0x%0h", unmapped_list[index]));
      wr(unmapped_list[index], 32'h1234_5678);
      if (!last_err) fail($sformatf("no pslverr writing 0x%0h", unmapped_list[index]));
    end
    rd(RegIrqStatus);
    if (!last_rdata[IrqAddrError]) fail("ADDR_ERROR not set");
    wr(RegIrqStatus, IrqAll);

    // Push to a full queue, then to a queue with one free entry
    stub_gen_count  = 7'(QueueDepth);
    stub_srch_count = 7'(QueueDepth);
    wr(RegGenPush, 0);
    if (!last_err) fail("no pslverr on a full generate queue");
    wr(RegSrchPush, 0);
    if (!last_err) fail("no pslverr on a full search queue");
    rd(RegIrqStatus);
    if (!last_rdata[IrqPushFull]) fail("PUSH_FULL not set");
    stub_gen_count  = 7'(QueueDepth - 1);
    stub_srch_count = 7'(QueueDepth - 1);
    wr(RegGenPush, 0);
    if (last_err) fail("pslverr on a generate queue with room");
    wr(RegSrchPush, 0);
    if (last_err) fail("pslverr on a search queue with room");
    stub_gen_count  = '0;
    stub_srch_count = '0;
    rd(RegSequence);
    rd(RegStatus);
  endtask

  // An access whose first access cycle is shift cycles after a strobe. It is
  // taken in that cycle, or in the first cycle after the strobe hold, and
  // completes one cycle after it is taken.
  task automatic access_near_strobe(input int shift, input logic write,
                                    input logic [ApbAddrW-1:0] addr, input logic [31:0] data);
    int access_lead;
    int strobe_lead;
    longint unsigned take_cycle;
    while (last_strobe != 0 && cycle - last_strobe < StrobeGap + 8) @(negedge clk);
    access_lead = (shift >= 1) ? shift - 1 : 0;
    strobe_lead = (shift >= 1) ? 0 : 1 - shift;
    fork
      begin
        repeat (access_lead) @(negedge clk);
        apb(write, addr, data);
      end
      begin
        repeat (strobe_lead) @(negedge clk);
        strobe();
      end
    join
    if (longint'(access_first) - longint'(strobe_at) != shift) begin
      fail($sformatf(
           "access started %0d cycles after the strobe, the case wants %0d",
           longint'(access_first) - longint'(strobe_at),
           shift
           ));
    end
    take_cycle = access_first;
    if (take_cycle >= strobe_at && take_cycle < strobe_at + StrobeHoldCycles) begin
      take_cycle = strobe_at + StrobeHoldCycles;
    end
    if (last_done != take_cycle + 1) begin
      fail($sformatf(
           "access starting %0d cycles after the strobe completed %0d cycles after it",
           shift,
           longint'(last_done) - longint'(strobe_at)
           ));
    end
  endtask

  task automatic write_ue(input int unsigned ue, input logic [31:0] base);
    for (int unsigned word = 0; word < UeWords; word++) begin
      wr(RegShadowUe + ApbAddrW'(UeStride * ue + 4 * word), base ^ (32'h0101_0101 * word));
    end
  endtask

  function automatic logic [ApbAddrW-1:0] stop_addr(input logic [ApbAddrW-1:0] base,
                                                    input int unsigned al, input int unsigned bin,
                                                    input int unsigned point);
    return base + ApbAddrW'(StopAlStride * al + StopBinStride * bin + 4 * point);
  endfunction

  task automatic read_active();
    for (int unsigned ue = 0; ue < UeNum; ue++) begin
      for (int unsigned word = 0; word < UeWords; word++) begin
        rd(RegActiveUe + ApbAddrW'(UeStride * ue + 4 * word));
      end
    end
    for (int unsigned al = 0; al < AlNum; al++) begin
      for (int unsigned bin = 0; bin < StopKBins; bin++) begin
        for (int unsigned point = 0; point < StopPoints; point++) begin
          rd(stop_addr(RegActiveStop, al, bin, point));
        end
      end
    end
    rd(RegEpoch);
    rd(RegCommit);
  endtask

  // Every row of both active tables on the search read port, which the
  // monitor checks one cycle after each address
  task automatic sweep_stop();
    for (int parity = 0; parity < BankNum; parity++) begin
      for (int al = 0; al < (1 << AlCodeW); al++) begin
        for (int bin = 0; bin < StopKBins; bin++) begin
          @(negedge clk);
          stop_parity = 1'(parity);
          stop_al = AlCodeW'(al);
          stop_bin = StopKBinW'(bin);
        end
      end
    end
    @(negedge clk);
  endtask

  task automatic stop_read(input logic parity, input int unsigned al, input int unsigned bin,
                           output logic [StopPoints-1:0][PmBaseW-1:0] row);
    @(negedge clk);
    stop_parity = parity;
    stop_al = AlCodeW'(al);
    stop_bin = StopKBinW'(bin);
    @(negedge clk);
    row = stop_bus.threshold;
  endtask

  task automatic write_stop(input int unsigned al, input logic [15:0] base);
    for (int unsigned bin = 0; bin < StopKBins; bin++) begin
      for (int unsigned point = 0; point < StopPoints; point++) begin
        wr(stop_addr(RegShadowStop, al, bin, point), {16'hDEAD, base + 16'(4 * bin + point)});
      end
    end
  endtask

  task automatic check_commit();
    logic [15:0] epoch_before;
    logic [StopPoints-1:0][PmBaseW-1:0] stop_row;

    // Slot load, then a commit for slot 102
    wr(RegSlotLoad, 32'h8000_0064);
    rd(RegSlotLoad);
    strobe();
    idle(4);
    rd(RegSlot);
    rd(RegSlotLoad);
    for (int unsigned ue = 0; ue < UeNum; ue++) write_ue(ue, 32'h13F1_0000 + ue * 32'h1111);
    write_stop(0, 16'h0100);
    write_stop(3, 16'h0300);
    wr(RegCommit, 32'h0000_0066);
    read_active();
    sweep_stop();
    strobe();  // slot 101
    read_active();
    strobe();  // slot 102 applies
    read_active();
    sweep_stop();
    rd(RegIrqStatus);
    if (last_rdata[IrqLateCommit]) fail("LATE_COMMIT on a commit in time");

    // A second COMMIT replaces the first
    write_ue(3, 32'h0BAD_0003);
    wr(RegCommit, 32'h0000_0069);
    wr(RegCommit, 32'h0000_0067);
    strobe();  // slot 103 applies the replacement
    read_active();

    // A late commit applies at the next slot start and is flagged
    write_ue(5, 32'h0077_0005);
    write_stop(4, 16'h0400);
    wr(RegCommit, 32'h0000_0010);
    strobe();  // slot 104
    read_active();
    sweep_stop();
    rd(RegIrqStatus);
    if (!last_rdata[IrqLateCommit]) fail("LATE_COMMIT not set");
    wr(RegIrqStatus, IrqAll);

    // COMMIT written in the strobe cycle is armed after that strobe
    write_ue(6, 32'h0066_0006);
    rd(RegEpoch);
    epoch_before = last_rdata[15:0];
    access_near_strobe(0, 1'b1, RegCommit, 32'h0000_0069);  // slot 105 starts, target 105
    rd(RegEpoch);
    if (last_rdata[15:0] != epoch_before)
      fail("commit written at the strobe applied at that strobe");
    rd(RegCommit);
    strobe();  // slot 106: late apply
    read_active();

    // Shadow write in the strobe cycle lands after the copy
    wr(RegCommit, 32'h0000_006B);
    access_near_strobe(0, 1'b1, RegShadowUe + 12'h004, 32'h0000_BEEF);  // slot 107 copies
    read_active();
    rd(RegShadowUe + 12'h004);

    // Table writes in the strobe cycle and in the copy cycle belong to the
    // next epoch; the one taken just before the strobe is copied
    wr(RegCommit, 32'h0000_006C);
    access_near_strobe(-1, 1'b1, stop_addr(RegShadowStop, 1, 1, 0), 32'h0000_1111);  // slot 108
    wr(RegCommit, 32'h0000_006D);
    access_near_strobe(0, 1'b1, stop_addr(RegShadowStop, 1, 0, 1), 32'h0000_2222);  // slot 109
    rd(stop_addr(RegActiveStop, 1, 1, 0));
    if (last_rdata != 32'h1111) fail("table write taken before the strobe missed the copy");
    rd(stop_addr(RegActiveStop, 1, 0, 1));
    if (last_rdata == 32'h2222) fail("table write in the strobe cycle reached the copy");
    wr(RegCommit, 32'h0000_006E);
    access_near_strobe(1, 1'b1, stop_addr(RegShadowStop, 4, 2, 2), 32'h0000_3333);  // slot 110
    rd(stop_addr(RegActiveStop, 1, 0, 1));
    if (last_rdata != 32'h2222) fail("table write of the strobe cycle not in the next copy");
    rd(stop_addr(RegActiveStop, 4, 2, 2));
    if (last_rdata == 32'h3333) fail("table write in the copy cycle reached the copy");
    sweep_stop();
    wr(RegCommit, 32'h0000_006F);
    strobe();  // slot 111
    rd(RegEpoch);
    stop_read(last_rdata[0], 4, 2, stop_row);
    if (stop_row[2] != 16'h3333) fail("search read of the new bank misses the copied write");
    stop_read(~last_rdata[0], 4, 2, stop_row);
    if (stop_row[2] == 16'h3333) fail("search read of the old bank sees the new write");
    read_active();
    sweep_stop();
  endtask

  task automatic check_counters();
    wr(RegLlrDropCount, 32'hFFFF_FFFD);
    repeat (5) begin
      @(negedge clk);
      stub_llr_drop = 1'b1;
      stub_late = 1'b1;
      @(negedge clk);
      stub_llr_drop = 1'b0;
      stub_late = 1'b0;
    end
    rd(RegLlrDropCount);
    if (last_rdata != 32'hFFFF_FFFF) fail("LLR_DROP_COUNT does not saturate");
    rd(RegLateCount);
    wr(RegLateCount, 32'h0000_0000);
    rd(RegLateCount);
    wr(RegIrqEnable, IrqAll);
    rd(RegIrqStatus);
    if (!irq) fail("irq low with enabled sticky bits");
    wr(RegIrqStatus, IrqAll);
    if (irq) fail("irq high after clearing");
    wr(RegIrqEnable, 0);
  endtask

  // REPORT FLAG COUNTERS
  task automatic report_events(input logic table_full, input logic hits_dropped);
    @(negedge clk);
    stub_table_full   = table_full;
    stub_hits_dropped = hits_dropped;
    @(negedge clk);
    stub_table_full   = 1'b0;
    stub_hits_dropped = 1'b0;
  endtask

  // A full write whose take cycle carries the given events
  task automatic write_with_events(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data,
                                   input logic table_full, input logic hits_dropped);
    fork
      wr(addr, data);
      begin
        repeat (2) @(negedge clk);
        stub_table_full   = table_full;
        stub_hits_dropped = hits_dropped;
        @(negedge clk);
        stub_table_full   = 1'b0;
        stub_hits_dropped = 1'b0;
      end
    join
  endtask

  task automatic expect_read(input string what, input logic [ApbAddrW-1:0] addr,
                             input logic [ApbDataW-1:0] want);
    rd(addr);
    if (last_rdata != want) begin
      fail($sformatf("%s: read 0x%08h, expected 0x%08h", what, last_rdata, want));
    end
  endtask

  task automatic check_report_counters();
    int unsigned load_takes;
    int unsigned clear_takes;

    wr(RegIrqEnable, 0);
    wr(RegIrqStatus, IrqAll);
    wr(RegTableFullCount, 0);
    wr(RegHitsDroppedCount, 0);

    // Counting, both flags in one header included
    repeat (3) report_events(1'b1, 1'b0);
    repeat (2) report_events(1'b0, 1'b1);
    report_events(1'b1, 1'b1);
    expect_read("TABLE_FULL_COUNT after four events", RegTableFullCount, 32'd4);
    expect_read("HITS_DROPPED_COUNT after three events", RegHitsDroppedCount, 32'd3);
    expect_read("IRQ_STATUS after both flags", RegIrqStatus,
                (32'd1 << IrqTableFull) | (32'd1 << IrqHitsDropped));

    // W1C of one bit leaves the other
    wr(RegIrqStatus, 32'd1 << IrqTableFull);
    expect_read("IRQ_STATUS after clearing TABLE_FULL", RegIrqStatus, 32'd1 << IrqHitsDropped);
    wr(RegIrqStatus, 32'd1 << IrqHitsDropped);
    expect_read("IRQ_STATUS after clearing HITS_DROPPED", RegIrqStatus, 32'd0);

    // Enable gates each bit on its own
    wr(RegIrqEnable, 32'd1 << IrqTableFull);
    report_events(1'b0, 1'b1);
    idle(1);
    if (irq) fail("irq from HITS_DROPPED while only TABLE_FULL is enabled");
    report_events(1'b1, 1'b0);
    idle(1);
    if (!irq) fail("irq low with TABLE_FULL set and enabled");
    wr(RegIrqStatus, 32'd1 << IrqTableFull);
    if (irq) fail("irq high after clearing TABLE_FULL");
    wr(RegIrqEnable, 32'd1 << IrqHitsDropped);
    if (!irq) fail("irq low with HITS_DROPPED set and enabled");
    wr(RegIrqStatus, 32'd1 << IrqHitsDropped);
    if (irq) fail("irq high after clearing HITS_DROPPED");
    wr(RegIrqEnable, 0);

    // Write-load under byte enables, and saturation
    wr(RegTableFullCount, 32'h1234_5678);
    wr(RegTableFullCount, 32'hAB00_0000, 4'b1000);
    expect_read("TABLE_FULL_COUNT after a byte write", RegTableFullCount, 32'hAB34_5678);
    wr(RegTableFullCount, 32'hFFFF_FFFE);
    wr(RegHitsDroppedCount, 32'hFFFF_FFFD);
    repeat (4) report_events(1'b1, 1'b1);
    expect_read("TABLE_FULL_COUNT saturation", RegTableFullCount, 32'hFFFF_FFFF);
    expect_read("HITS_DROPPED_COUNT saturation", RegHitsDroppedCount, 32'hFFFF_FFFF);

    // A write in the cycle of an event takes the written value plus one
    load_takes = load_event_takes;
    write_with_events(RegTableFullCount, 32'h0000_0010, 1'b1, 1'b0);
    expect_read("TABLE_FULL_COUNT written in its event cycle", RegTableFullCount, 32'h0000_0011);
    write_with_events(RegHitsDroppedCount, 32'h0000_0020, 1'b0, 1'b1);
    expect_read("HITS_DROPPED_COUNT written in its event cycle", RegHitsDroppedCount,
                32'h0000_0021);
    write_with_events(RegTableFullCount, 32'hFFFF_FFFF, 1'b1, 1'b1);
    expect_read("TABLE_FULL_COUNT written at the top in its event cycle", RegTableFullCount,
                32'hFFFF_FFFF);
    expect_read("HITS_DROPPED_COUNT counted beside the other write", RegHitsDroppedCount,
                32'h0000_0022);
    write_with_events(RegHitsDroppedCount, 32'h0000_0005, 1'b1, 1'b0);
    expect_read("HITS_DROPPED_COUNT written beside the other event", RegHitsDroppedCount,
                32'h0000_0005);
    load_takes = load_event_takes - load_takes;
    if (load_takes != 3)
      fail($sformatf("%0d counter writes met their event, expected 3", load_takes));

    // A bit set in the cycle of the W1C write that clears it stays set
    clear_takes = clear_event_takes;
    write_with_events(RegIrqStatus, IrqAll, 1'b1, 1'b0);
    expect_read("IRQ_STATUS with TABLE_FULL in the clear cycle", RegIrqStatus,
                32'd1 << IrqTableFull);
    write_with_events(RegIrqStatus, IrqAll, 1'b0, 1'b1);
    expect_read("IRQ_STATUS with HITS_DROPPED in the clear cycle", RegIrqStatus,
                32'd1 << IrqHitsDropped);
    clear_takes = clear_event_takes - clear_takes;
    if (clear_takes != 2)
      fail($sformatf("%0d W1C writes met their event, expected 2", clear_takes));
    wr(RegIrqStatus, IrqAll);
  endtask

  task automatic check_reset();
    // Reset in the wait states of an access held by a strobe
    fork
      apb(1'b1, RegGain, 32'h0000_1234);
      begin
        repeat (2) @(negedge clk);
        slot_strobe = 1'b1;
        @(negedge clk);
        slot_strobe = 1'b0;
        rst_n = 1'b0;
      end
    join
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    last_strobe = 0;
    rd(RegGain);
    if (last_rdata != 32'(GainReset)) fail("GAIN written by an access cut by reset");

    // Reset in the cycle where a taken write completes: the reset clears what
    // the write did
    fork
      apb(1'b1, RegGain, 32'h0000_4321);
      begin
        repeat (3) @(negedge clk);
        rst_n = 1'b0;
        repeat (3) @(negedge clk);
        rst_n = 1'b1;
      end
    join
    rd(RegGain);
    if (last_rdata != 32'(GainReset)) fail("GAIN not at its reset value after reset");
    idle(2);

    // Setup phase in the last reset cycle, access phase in the first cycle
    // after it, completing in the second
    @(negedge clk);
    rst_n = 1'b0;
    idle(2);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = stop_addr(RegActiveStop, 4, 3, 2);
    @(negedge clk);
    rst_n = 1'b1;
    last_strobe = 0;
    penable = 1'b1;
    @(posedge clk);
    if (pready) fail("completion in the first cycle after reset");
    @(posedge clk);
    if (!pready) fail("no completion in the second cycle after reset");
    if (prdata != 32'(StopReset[4][3][2])) fail("threshold not at its reset value after reset");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    read_all();
  endtask

  // UCI STAGING AND PUSHES
  function automatic logic [ApbAddrW-1:0] pay_addr(input int unsigned word);
    return RegUciPayload + ApbAddrW'(4 * word);
  endfunction

  // A write that starts with pay_busy high and the cycles it waited for it
  task automatic write_in_copy(input logic [ApbAddrW-1:0] addr, input logic [ApbDataW-1:0] data,
                               input int unsigned busy_cycles, output int unsigned waited);
    longint unsigned start;
    @(negedge clk);
    stub_pay_busy = 1'b1;
    start = cycle;
    fork
      wr(addr, data);
      begin
        idle(busy_cycles);
        stub_pay_busy = 1'b0;
      end
    join
    waited = int'(last_done - start);
  endtask

  task automatic stage_uci(input logic [15:0] slot, input logic [10:0] a, input logic [13:0] e,
                           input logic [2:0] ue, input logic [10:0] llr_word);
    wr(RegGenDesc + 12'h014, {5'h1F, a, slot});
    wr(RegGenDesc + 12'h018, {2'b11, llr_word, ue, 2'b11, e});
    wr(RegGenDesc + 12'h01C, {2'b10, 11'h6BC, 3'b101, 16'hFF38});
  endtask

  task automatic check_uci();
    int unsigned waited;
    int unsigned pushes_before;

    // Staging words read back as written, under byte enables
    for (int unsigned word = 0; word < UciPayloadRegs; word++) begin
      wr(pay_addr(word), 32'h9E37_79B9 * (word + 1));
    end
    for (int unsigned word = 0; word < UciPayloadRegs; word += 7) rd(pay_addr(word));
    wr(pay_addr(53), 32'h0000_0000, 4'b0110);
    expect_read("UCI_PAYLOAD53 after a byte write", pay_addr(53),
                (32'h9E37_79B9 * 54) & 32'hFF00_00FF);

    // Both descriptor forms, with and without a free entry
    stub_pay_free = 1'b1;
    pushes_before = uci_pushes;
    stage_uci(16'h1234, 11'd1706, 14'd8192, 3'd5, 11'd2047);
    for (int word = 0; word < 5; word++) wr(RegGenDesc + ApbAddrW'(4 * word), 32'hFFFF_FFFF);
    wr(RegGenPush, 0);
    if (last_err) fail("pslverr on a UCI push with a free entry");
    if (uci_pushes != pushes_before + 1) fail("UCI push not raised");
    stub_pay_free = 1'b0;
    wr(RegIrqStatus, IrqAll);
    wr(RegGenPush, 0);
    if (!last_err) fail("no pslverr on a UCI push without a free entry");
    if (uci_pushes != pushes_before + 1) fail("UCI push raised without a free entry");
    expect_read("PUSH_FULL after a UCI push without an entry", RegIrqStatus, 32'd1 << IrqPushFull);
    wr(RegIrqStatus, IrqAll);
    stub_gen_count = 7'(QueueDepth);
    stub_pay_free  = 1'b1;
    wr(RegGenPush, 0);
    if (!last_err) fail("no pslverr on a UCI push to a full queue");
    stub_gen_count = '0;
    wr(RegGenDesc + 12'h01C, 32'h0007_0000);
    stub_pay_free = 1'b0;
    wr(RegGenPush, 0);
    if (last_err) fail("pslverr on a PDCCH push without a free payload entry");
    stub_pay_free = 1'b1;

    // Waits during a copy: payload writes and UCI pushes wait, the rest not
    write_in_copy(pay_addr(3), 32'h0BAD_CAFE, 9, waited);
    if (waited < 9) fail($sformatf("payload write completed %0d cycles into a copy", waited));
    write_in_copy(RegGenDesc + 12'h014, 32'h0000_0021, 9, waited);
    if (waited > 4) fail("descriptor write waited for a copy");
    write_in_copy(RegGenPush, 0, 9, waited);
    if (waited > 4) fail("PDCCH push waited for a copy");
    stage_uci(16'h0007, 11'd12, 14'd18, 3'd0, 11'd0);
    pushes_before = uci_pushes;
    write_in_copy(RegGenPush, 0, 12, waited);
    if (waited < 12) fail($sformatf("UCI push completed %0d cycles into a copy", waited));
    if (uci_pushes != pushes_before + 1) fail("UCI push lost after waiting for a copy");
    fork
      rd(pay_addr(3));
      begin
        stub_pay_busy = 1'b1;
        idle(6);
        stub_pay_busy = 1'b0;
      end
    join
    if (last_rdata != 32'h0BAD_CAFE) fail("payload word written after a copy reads back wrong");

    // A copy that ends in the strobe hold: the write waits for both
    fork
      write_in_copy(pay_addr(20), 32'h1111_2222, 4, waited);
      begin
        idle(3);
        strobe();
      end
    join

    // UCI decode pushes: junk in every unused bit, no payload entry needed,
    // no wait for a copy, and the full-queue rule of PDCCH pushes
    for (int word = 3; word < int'(SrchDescWords); word++) begin
      wr(RegSrchDesc + ApbAddrW'(4 * word), 32'hFFFF_FFFF);
    end
    wr(RegSrchDesc, 32'hBFFF_FFFF);
    wr(RegSrchDesc + 12'h004, 32'hFFFF_FFFF);
    wr(RegSrchDesc + 12'h008, 32'hFFFF_FFFF);
    pushes_before = uci_search_pushes;
    wr(RegSrchPush, 0);
    if (last_err) fail("pslverr on a UCI decode push");
    wr(RegSrchDesc, 32'h8005_4321);
    wr(RegSrchDesc + 12'h004, 32'hC000_F800 | (32'd8192 << 16) | 32'd1706);
    wr(RegSrchDesc + 12'h008, 32'hFFFF_F800 | 32'd1234);
    stub_pay_free = 1'b0;
    wr(RegSrchPush, 0);
    if (last_err) fail("pslverr on a UCI decode push without a free payload entry");
    stub_pay_free = 1'b1;
    wr(RegSrchDesc + 12'h004, (32'd18 << 16) | 32'd12);
    wr(RegSrchDesc + 12'h008, 32'd0);
    write_in_copy(RegSrchPush, 0, 9, waited);
    if (waited > 4) fail("UCI decode push waited for a copy");
    if (uci_search_pushes != pushes_before + 3) fail("UCI decode push not raised");
    wr(RegIrqStatus, IrqAll);
    stub_srch_count = 7'(QueueDepth);
    wr(RegSrchPush, 0);
    if (!last_err) fail("no pslverr on a UCI decode push to a full queue");
    if (uci_search_pushes != pushes_before + 3) fail("UCI decode push raised to a full queue");
    expect_read("PUSH_FULL after a UCI decode push to a full queue", RegIrqStatus,
                32'd1 << IrqPushFull);
    wr(RegIrqStatus, IrqAll);
    stub_srch_count = 7'(QueueDepth - 1);
    wr(RegSrchPush, 0);
    if (last_err) fail("pslverr on a UCI decode push to a queue with room");
    stub_srch_count = '0;
    wr(RegSrchDesc, 32'h0005_0010);
    wr(RegSrchPush, 0);
    if (last_err) fail("pslverr on a PDCCH search push");

    // The UCI word of the UE record, through a commit
    wr(RegShadowUe + ApbAddrW'(UeStride * 6) + UeUci, 32'hFFFF_FFFF);
    expect_read("UE_UCI keeps its fields", RegShadowUe + ApbAddrW'(UeStride * 6) + UeUci,
                32'h03FF_FFFF);
    wr(RegShadowUe + ApbAddrW'(UeStride * 6) + UeUci, 32'h0155_4321);
    rd(RegSlot);
    wr(RegCommit, {16'd0, last_rdata[15:0] + 16'd1});
    strobe();
    idle(6);
    expect_read("active UE_UCI after the commit", RegActiveUe + ApbAddrW'(UeStride * 6) + UeUci,
                32'h0155_4321);
    for (int parity = 0; parity < BankNum; parity++) begin
      @(negedge clk);
      gen_ue = 3'd6;
      gen_parity = 1'(parity);
      srch_ue = 3'd6;
      srch_parity = 1'(parity);
      idle(1);
    end

    // Staging words are reset, and taken in the first access after reset
    @(negedge clk);
    rst_n = 1'b0;
    idle(2);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = pay_addr(20);
    @(negedge clk);
    rst_n = 1'b1;
    last_strobe = 0;
    penable = 1'b1;
    @(posedge clk);
    if (pready) fail("completion in the first cycle after reset");
    @(posedge clk);
    if (!pready || prdata != 0) fail("payload word not read as zero right after reset");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    wr(RegShadowUe + UeUci, 32'h0000_1357);
    rd(RegShadowUe + UeUci);
  endtask

  // PBCH STAGING AND REFUSED KINDS
  // Every unused bit of the staging words is set, so that a field taken from
  // the wrong bits shows in the unpacked descriptor.
  task automatic stage_pbch(input logic [15:0] slot, input logic [23:0] mib,
                            input logic [3:0] sfn4, input logic hrf, input logic [5:0] ssb,
                            input logic kssb, input logic [1:0] lmax, input logic [9:0] cell_id,
                            input logic [10:0] llr_word);
    wr(RegGenDesc, {8'hA5, mib});
    for (int word = 1; word < 5; word++) wr(RegGenDesc + ApbAddrW'(4 * word), 32'hFFFF_FFFF);
    wr(RegGenDesc + 12'h014, {2'b11, lmax, kssb, ssb, hrf, sfn4, slot});
    wr(RegGenDesc + 12'h018, {2'b11, llr_word, 9'h1FF, cell_id});
    wr(RegGenDesc + 12'h01C, {2'b01, 11'h7FF, 3'b011, 16'h8001});
  endtask

  task automatic check_pbch();
    gen_desc_t want_gen;
    srch_desc_t want_srch;
    int unsigned waited;
    int unsigned pushes_before;

    // Generate form: fields from their own bits, every other field zero
    stage_pbch(16'hBEEF, 24'h1A2B3C, 4'hA, 1'b1, 6'd37, 1'b0, 2'd2, 10'd1007, 11'd1832);
    want_gen = '0;
    want_gen.kind = KindPbch;
    want_gen.slot = 16'hBEEF;
    want_gen.pbch.mib = 24'h1A2B3C;
    want_gen.pbch.sfn4 = 4'hA;
    want_gen.pbch.hrf = 1'b1;
    want_gen.pbch.ssb = 6'd37;
    want_gen.pbch.lmax = Lmax64;
    want_gen.pbch.cell_id = 10'd1007;
    want_gen.llr_word = 11'd1832;
    want_gen.snr = 16'h8001;
    want_gen.noise_off = 1'b1;
    want_gen.loopback = 1'b1;
    want_gen.sym_out = 1'b0;
    @(negedge clk);
    expect_eq("PBCH generate descriptor", host.gen_push_desc, want_gen);
    expect_read("GEN_DESC0 of the PBCH form", RegGenDesc, 32'hA51A_2B3C);
    expect_read("GEN_DESC5 of the PBCH form", RegGenDesc + 12'h014,
                {2'b11, 2'd2, 1'b0, 6'd37, 1'b1, 4'hA, 16'hBEEF});
    expect_read("GEN_DESC6 of the PBCH form", RegGenDesc + 12'h018,
                {2'b11, 11'd1832, 9'h1FF, 10'd1007});
    expect_read("GEN_DESC7 of the PBCH form", RegGenDesc + 12'h01C, 32'h7FFB_8001);
    stage_pbch(16'h0001, 24'hFFFFFF, 4'h5, 1'b0, 6'd63, 1'b1, 2'd3, 10'd0, 11'd0);
    want_gen.slot = 16'h0001;
    want_gen.pbch.mib = 24'hFFFFFF;
    want_gen.pbch.sfn4 = 4'h5;
    want_gen.pbch.hrf = 1'b0;
    want_gen.pbch.ssb = 6'd63;
    want_gen.pbch.kssb = 1'b1;
    want_gen.pbch.lmax = LmaxReserved;
    want_gen.pbch.cell_id = 10'd0;
    want_gen.llr_word = 11'd0;
    @(negedge clk);
    expect_eq("PBCH generate descriptor, second", host.gen_push_desc, want_gen);

    // A PBCH generate push needs no payload entry and never waits for a copy
    pushes_before = pbch_pushes;
    stub_pay_free = 1'b0;
    write_in_copy(RegGenPush, 0, 9, waited);
    if (last_err) fail("pslverr on a PBCH generate push without a free payload entry");
    if (waited > 4) fail("PBCH generate push waited for a copy");
    stub_pay_free = 1'b1;
    if (pbch_pushes != pushes_before + 1) fail("PBCH generate push not raised");
    wr(RegIrqStatus, IrqAll);
    stub_gen_count = 7'(QueueDepth);
    wr(RegGenPush, 0);
    if (!last_err) fail("no pslverr on a PBCH generate push to a full queue");
    expect_read("PUSH_FULL after a PBCH push to a full queue", RegIrqStatus, 32'd1 << IrqPushFull);
    wr(RegIrqStatus, IrqAll);
    stub_gen_count = '0;

    // Decode form: staged, unpacked and pushed like a UCI decode job
    for (int word = 3; word < int'(SrchDescWords); word++) begin
      wr(RegSrchDesc + ApbAddrW'(4 * word), 32'hFFFF_FFFF);
    end
    wr(RegSrchDesc, {2'b01, 14'h3FFF, 16'h4321});
    wr(RegSrchDesc + 12'h004, {8'hFF, 8'hA5, 2'b11, 2'd1, 2'b11, 10'd301});
    wr(RegSrchDesc + 12'h008, {21'h1FFFFF, 11'd1024});
    want_srch = '0;
    want_srch.kind = KindPbch;
    want_srch.slot = 16'h4321;
    want_srch.pbch.cell_id = 10'd301;
    want_srch.pbch.lmax = Lmax8;
    want_srch.pbch.mask = 8'hA5;
    want_srch.llr_word = 11'd1024;
    @(negedge clk);
    expect_eq("PBCH decode descriptor", host.srch_push_desc, want_srch);
    expect_read("SRCH_DESC1 of the PBCH form", RegSrchDesc + 12'h004, 32'hFFA5_DD2D);

    // A PBCH decode push, then the reserved kinds, with and without room
    pushes_before = kind_refusals;
    for (int full = 0; full < 2; full++) begin
      int unsigned decode_pushes;
      stub_gen_count  = full ? 7'(QueueDepth) : '0;
      stub_srch_count = full ? 7'(QueueDepth) : '0;
      decode_pushes = pbch_search_pushes;
      wr(RegSrchPush, 0);
      if (full) begin
        if (!last_err || pbch_search_pushes != decode_pushes) begin
          fail("PBCH decode push to a full queue taken");
        end
        expect_read("PUSH_FULL alone after a PBCH decode push to a full queue", RegIrqStatus,
                    32'd1 << IrqPushFull);
      end else begin
        if (last_err || pbch_search_pushes != decode_pushes + 1) fail("PBCH decode push refused");
        expect_read("no status bit after a PBCH decode push", RegIrqStatus, 32'd0);
      end
      wr(RegIrqStatus, IrqAll);
      wr(RegSrchDesc, {2'b11, 14'h0000, 16'h0003});
      wr(RegSrchPush, 0);
      if (!last_err) fail("no pslverr on a search push of the reserved kind");
      expect_read("ADDR_ERROR alone after a reserved search push", RegIrqStatus,
                  32'd1 << IrqAddrError);
      wr(RegIrqStatus, IrqAll);
      wr(RegGenDesc + 12'h01C, {2'b11, 30'h0007_0000});
      stub_pay_free = 1'b0;
      write_in_copy(RegGenPush, 0, 9, waited);
      stub_pay_free = 1'b1;
      if (!last_err) fail("no pslverr on a generate push of the reserved kind");
      if (waited > 4) fail("generate push of the reserved kind waited for a copy");
      expect_read("ADDR_ERROR alone after a reserved generate push", RegIrqStatus,
                  32'd1 << IrqAddrError);
      wr(RegIrqStatus, IrqAll);
      wr(RegSrchDesc, {2'b01, 14'h0000, 16'h0004});
    end
    stub_gen_count  = '0;
    stub_srch_count = '0;
    if (kind_refusals != pushes_before + 4) fail("refused pushes not seen by the model");
    rd(RegSequence);

    // The kinds that are built still push afterwards
    wr(RegSrchDesc, 32'h0005_0010);
    wr(RegSrchPush, 0);
    if (last_err) fail("pslverr on a PDCCH search push after refusals");
    wr(RegGenDesc + 12'h01C, {2'b01, 30'h0007_0000});
    wr(RegGenPush, 0);
    if (last_err) fail("pslverr on a PBCH generate push after refusals");
  endtask

  // Mostly UCI and PBCH, so that pushes of every kind and refusals are common
  function automatic logic [1:0] random_gen_kind();
    int unsigned pick;
    pick = $urandom_range(0, 9);
    if (pick < 2) return 2'd0;
    if (pick < 4) return 2'd1;
    if (pick < 9) return 2'd2;
    return 2'd3;
  endfunction

  function automatic logic [1:0] random_srch_kind();
    int unsigned pick;
    pick = $urandom_range(0, 9);
    if (pick < 3) return 2'd0;
    if (pick < 4) return 2'd1;
    if (pick < 9) return 2'd2;
    return 2'd3;
  endfunction

  task automatic random_traffic(input int unsigned cycles);
    longint unsigned stop;
    logic [ApbAddrW-1:0] addr;
    int unsigned pick;
    stop = cycle + cycles;
    fork
      begin
        while (cycle < stop) begin
          pick = $urandom_range(0, 99);
          if (pick < 60) begin
            do addr = addr_at($urandom_range(0, 1023)); while (!model.mapped(addr) && pick < 55);
          end else if (pick < 75) begin
            addr = RegShadowUe + ApbAddrW'($urandom_range(0, 255) & 32'hFC);
          end else if (pick < 85) begin
            addr = RegShadowStop + ApbAddrW'($urandom_range(0, 16'h3FF) & 32'h3FC);
          end else if (pick < 90) begin
            addr = RegUciPayload + ApbAddrW'($urandom_range(0, 16'hFF) & 32'hFC);
          end else if (pick < 92) begin
            wr(RegSrchDesc, {random_srch_kind(), 30'($urandom())});
            addr = RegSrchPush;
          end else if (pick < 96) begin
            wr(RegGenDesc + 12'h01C, {random_gen_kind(), 30'($urandom())});
            addr = RegGenPush;
          end else if (pick < 97) begin
            // A push of the refused kind, on either queue
            if ($urandom_range(0, 1) != 0) begin
              wr(RegSrchDesc, {2'd3, 30'($urandom())});
              addr = RegSrchPush;
            end else begin
              wr(RegGenDesc + 12'h01C, {2'd3, 30'($urandom())});
              addr = RegGenPush;
            end
          end else begin
            addr = ApbAddrW'($urandom_range(0, 16'h17F) & 32'hFFC);
          end
          if (addr == RegSlotLoad && $urandom_range(0, 3) != 0) continue;
          apb($urandom_range(0, 1), addr, $urandom(), 4'($urandom_range(0, 15)));
          if ($urandom_range(0, 3) == 0) idle($urandom_range(1, 4));
        end
      end
      begin
        while (cycle < stop) begin
          idle($urandom_range(StrobeGap, 3 * StrobeGap));
          strobe();
        end
      end
      begin
        while (cycle < stop) begin
          @(negedge clk);
          stub_llr_drop = ($urandom_range(0, 15) == 0);
          stub_overrun = ($urandom_range(0, 31) == 0);
          stub_late = ($urandom_range(0, 31) == 0);
          stub_table_full = ($urandom_range(0, 31) == 0);
          stub_hits_dropped = ($urandom_range(0, 31) == 0);
          gen_ue = UeW'($urandom());
          srch_ue = UeW'($urandom());
          gen_parity = 1'($urandom());
          srch_parity = 1'($urandom());
          stop_parity = 1'($urandom());
          stop_al = AlCodeW'($urandom_range(0, 5));
          stop_bin = StopKBinW'($urandom());
          if ($urandom_range(0, 63) == 0) begin
            stub_gen_count  = 7'($urandom_range(60, 64));
            stub_srch_count = 7'($urandom_range(60, 64));
          end
          if ($urandom_range(0, 31) == 0) stub_pay_free = $urandom_range(0, 3) != 0;
          if (stub_pay_busy ? $urandom_range(0, 7) == 0 : $urandom_range(0, 63) == 0) begin
            stub_pay_busy = !stub_pay_busy;
          end
        end
        stub_pay_busy = 1'b0;
        stub_llr_drop = 1'b0;
        stub_overrun = 1'b0;
        stub_late = 1'b0;
        stub_table_full = 1'b0;
        stub_hits_dropped = 1'b0;
      end
    join
  endtask


  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n = 1'b0;
    slot_strobe = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    stub_gen_count = '0;
    stub_srch_count = '0;
    stub_late = 1'b0;
    stub_overrun = 1'b0;
    stub_llr_drop = 1'b0;
    stub_table_full = 1'b0;
    stub_hits_dropped = 1'b0;
    stub_pay_free = 1'b1;
    stub_pay_busy = 1'b0;
    gen_ue = '0;
    srch_ue = '0;
    gen_parity = 1'b0;
    srch_parity = 1'b0;
    stop_parity = 1'b0;
    stop_al = '0;
    stop_bin = '0;
    idle(3);
    rst_n = 1'b1;

    $display("reset values");
    read_all();
    $display("access types");
    check_access_types();
    $display("error responses");
    check_errors();
    $display("accesses near a strobe");
    for (int shift = -2; shift <= int'(StrobeHoldCycles) + 1; shift++) begin
      access_near_strobe(shift, 1'(shift), RegGain, 32'h0000_0100 + 32'(shift));
      access_near_strobe(shift, 1'b0, RegSlot, 0);
      access_near_strobe(shift, 1'b1, RegGenPush, 0);
      access_near_strobe(shift, 1'b1, RegAbort, 32'h0000_0ABC);
      access_near_strobe(shift, 1'b1, stop_addr(RegShadowStop, 2, 1, 1),
                         32'h0000_0200 + 32'(shift));
    end
    $display("commit");
    check_commit();
    $display("counters and interrupt");
    check_counters();
    $display("report flag counters and interrupt");
    check_report_counters();
    $display("uci staging and pushes");
    check_uci();
    $display("pbch staging, pushes and refused kinds");
    check_pbch();
    $display("reset in traffic");
    check_reset();
    $display("random traffic");
    random_traffic(RandomCycles);
    $display("reset in random traffic");
    fork
      random_traffic(2000);
      begin
        idle($urandom_range(200, 1500));
        rst_n = 1'b0;
        idle(3);
        rst_n = 1'b1;
      end
    join
    read_all();

    if (completions < 1000) fail($sformatf("only %0d accesses completed", completions));
    if (pay_waits < 100 || uci_pushes < 20 || uci_search_pushes < 20) begin
      fail($sformatf("only %0d copy waits, %0d UCI pushes and %0d UCI decode pushes", pay_waits,
                     uci_pushes, uci_search_pushes));
    end
    if (pbch_pushes < 10 || pbch_search_pushes < 2 || kind_refusals < 20) begin
      fail($sformatf("only %0d PBCH pushes, %0d PBCH decode pushes and %0d refused pushes",
                     pbch_pushes, pbch_search_pushes, kind_refusals));
    end
    if (errors == 0) begin
      $display("PASS tb_regs: %0d checks, %0d accesses, seed %0d", checks, completions, seed);
    end else begin
      $display("FAIL tb_regs: %0d errors in %0d checks, seed %0d", errors, checks, seed);
    end
    $finish;
  end

  initial begin
    #4000000;
    $error("watchdog: test did not finish");
    $finish;
  end

endmodule
