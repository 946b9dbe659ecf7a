// Directed test of the block through its flat ports, from the register map and packet formats.
// Test processes update shared counters and logs with blocking assignments
/* verilator lint_off BLKSEQ */
// Variables start from their declared values; only the block is reset
/* verilator lint_off PROCASSINIT */
module hps_user_tb;

  import "DPI-C" function int hps_user_encode(
    input int p0,
    input int p1,
    input int p2,
    input int p3,
    input int p4,
    input int a,
    input int rnti,
    input int n_rnti,
    input int n_id,
    input int al
  );
  import "DPI-C" function int hps_user_symbol(input int index);

  // REGISTERS
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegStatus = 12'h004;
  localparam logic [11:0] RegIrqStatus = 12'h008;
  localparam logic [11:0] RegIrqEnable = 12'h00C;
  localparam logic [11:0] RegSlot = 12'h010;
  localparam logic [11:0] RegSlotLoad = 12'h014;
  localparam logic [11:0] RegEpoch = 12'h018;
  localparam logic [11:0] RegCommit = 12'h01C;
  localparam logic [11:0] RegAbort = 12'h020;
  localparam logic [11:0] RegGain = 12'h024;
  localparam logic [11:0] RegLlrDropCount = 12'h028;
  localparam logic [11:0] RegOverrunCount = 12'h02C;
  localparam logic [11:0] RegLateCount = 12'h030;
  localparam logic [11:0] RegSequence = 12'h034;
  localparam logic [11:0] RegTableFullCount = 12'h038;
  localparam logic [11:0] RegHitsDroppedCount = 12'h03C;
  localparam logic [11:0] RegGenDesc = 12'h100;
  localparam logic [11:0] RegGenPush = 12'h120;
  localparam logic [11:0] RegSrchDesc = 12'h140;
  localparam logic [11:0] RegSrchPush = 12'h170;
  localparam logic [11:0] RegShadowUe = 12'h400;
  localparam logic [11:0] RegActiveUe = 12'h600;
  localparam logic [11:0] RegUnmapped = 12'h040;

  localparam logic [31:0] IdValue = 32'h4850_5301;
  localparam logic [31:0] GainReset = 32'h0000_00F8;
  localparam logic [31:0] IrqAll = 32'h7F;
  localparam logic [31:0] IrqLlrDrop = 32'h02;
  localparam logic [31:0] IrqLateCommit = 32'h04;
  localparam logic [31:0] IrqOverrun = 32'h08;
  localparam logic [31:0] IrqAddrError = 32'h10;
  localparam logic [31:0] StatusSlotLoaded = 32'h0002_0000;
  localparam logic [31:0] StatusCommitArmed = 32'h0001_0000;
  localparam logic [31:0] StatusSlotLoadArmed = 32'h0004_0000;
  localparam logic [31:0] Arm = 32'h8000_0000;

  // STATUS CODES AND REPORT FIELDS
  localparam int Ok = 0;
  localparam int Aborted = 1;
  localparam int Overrun = 2;
  localparam int Late = 3;
  localparam int FlagTruncated = 8;
  localparam int IrqSettle = 8;  // cycles from an event to irq
  localparam int Timeout = 100_000;

  // THE UE UNDER TEST
  localparam int Ue = 2;
  localparam int Rnti0 = 'h4321;
  localparam int Rnti1 = 'h1234;
  localparam int NRnti = 'h4321;
  localparam int NId = 123;
  localparam int Size0 = 40;
  localparam int Size1 = 60;
  localparam int FirstSlot = 500;
  localparam int Cce = 8;
  localparam int AlCode = 2;
  localparam logic [159:0] Payload = 160'h5A_C31E_7F09;

  // CLOCK AND PORTS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic slot_strobe = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic s_axis_llr_tvalid = 1'b0;
  logic s_axis_llr_tready;
  logic [31:0] s_axis_llr_tdata = '0;
  logic [16:0] s_axis_llr_tuser = '0;
  logic s_axis_llr_tlast = 1'b0;

  logic m_axis_sym_tvalid;
  logic m_axis_sym_tready = 1'b0;
  logic [31:0] m_axis_sym_tdata;
  logic [8:0] m_axis_sym_tuser;
  logic m_axis_sym_tlast;

  logic m_axis_rpt_tvalid;
  logic m_axis_rpt_tready = 1'b0;
  logic [63:0] m_axis_rpt_tdata;
  logic m_axis_rpt_tlast;

  logic irq;

  hps_top u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .slot_strobe      (slot_strobe),
      .psel             (psel),
      .penable          (penable),
      .pwrite           (pwrite),
      .paddr            (paddr),
      .pwdata           (pwdata),
      .pstrb            (pstrb),
      .pprot            (pprot),
      .prdata           (prdata),
      .pready           (pready),
      .pslverr          (pslverr),
      .s_axis_llr_tvalid(s_axis_llr_tvalid),
      .s_axis_llr_tready(s_axis_llr_tready),
      .s_axis_llr_tdata (s_axis_llr_tdata),
      .s_axis_llr_tuser (s_axis_llr_tuser),
      .s_axis_llr_tlast (s_axis_llr_tlast),
      .m_axis_sym_tvalid(m_axis_sym_tvalid),
      .m_axis_sym_tready(m_axis_sym_tready),
      .m_axis_sym_tdata (m_axis_sym_tdata),
      .m_axis_sym_tuser (m_axis_sym_tuser),
      .m_axis_sym_tlast (m_axis_sym_tlast),
      .m_axis_rpt_tvalid(m_axis_rpt_tvalid),
      .m_axis_rpt_tready(m_axis_rpt_tready),
      .m_axis_rpt_tdata (m_axis_rpt_tdata),
      .m_axis_rpt_tlast (m_axis_rpt_tlast),
      .irq              (irq)
  );

  // CHECKS
  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string text);
    checks++;
    if (!condition) begin
      errors++;
      $error("cycle %0d: %s", cycle, text);
    end
  endfunction

  // SINKS
  // Each sink stalls 30 percent of cycles; sym_hold stops the symbol sink
  bit sym_hold = 1'b0;

  always @(negedge clk) begin
    m_axis_sym_tready = !sym_hold && $urandom_range(99) >= 30;
    m_axis_rpt_tready = $urandom_range(99) >= 30;
  end

  // Every symbol beat, in arrival order
  logic [31:0] sym_data[$];
  logic [8:0] sym_user[$];
  bit sym_last[$];

  always @(posedge clk)
    if (rst_n && m_axis_sym_tvalid && m_axis_sym_tready) begin
      sym_data.push_back(m_axis_sym_tdata);
      sym_user.push_back(m_axis_sym_tuser);
      sym_last.push_back(m_axis_sym_tlast);
    end

  // Report packets: all beats in one log, each packet by its first beat and length
  logic [63:0] rpt_beats[$];
  int rpt_start[$];
  int rpt_length[$];
  bit rpt_taken[$];
  int rpt_open = 0;

  always @(posedge clk)
    if (rst_n && m_axis_rpt_tvalid && m_axis_rpt_tready) begin
      rpt_beats.push_back(m_axis_rpt_tdata);
      rpt_open++;
      if (m_axis_rpt_tlast) begin
        rpt_start.push_back(rpt_beats.size() - rpt_open);
        rpt_length.push_back(rpt_open);
        rpt_taken.push_back(1'b0);
        rpt_open = 0;
      end
    end

  // APB MASTER: inputs change at the falling edge
  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output bit error);
    int waited = 0;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : '0;
    pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (pready !== 1'b1 && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    check(pready === 1'b1, $sformatf("access to 0x%03x did not complete", addr));
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    bit error;
    apb(1'b1, addr, data, rdata, error);
    check(!error, $sformatf("write of 0x%03x answered with pslverr", addr));
  endtask

  task automatic read_reg(input logic [11:0] addr, output logic [31:0] data);
    bit error;
    apb(1'b0, addr, '0, data, error);
    check(!error, $sformatf("read of 0x%03x answered with pslverr", addr));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value,
                            input logic [31:0] mask = '1);
    logic [31:0] data;
    read_reg(addr, data);
    check((data & mask) == (value & mask),
          $sformatf("read of 0x%03x gave 0x%08x, expected 0x%08x in bits 0x%08x", addr, data, value,
                    mask));
  endtask

  // STROBE AND WAITS
  task automatic strobe();
    @(negedge clk);
    slot_strobe = 1'b1;
    @(negedge clk);
    slot_strobe = 1'b0;
    repeat (8) @(posedge clk);
  endtask

  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // IRQ_STATUS holds status and irq is high exactly when an enabled bit is set
  task automatic expect_irq(input logic [31:0] status, input logic [31:0] enable);
    wait_cycles(IrqSettle);
    expect_reg(RegIrqStatus, status);
    check(irq === ((status & enable) != 0),
          $sformatf("irq %b with IRQ_STATUS 0x%02x and IRQ_ENABLE 0x%02x", irq, status, enable));
  endtask

  // REPORTS
  // Index of the next report of one queue, waiting for it to arrive
  task automatic next_report(input bit search, output int index);
    int waited = 0;
    index = -1;
    while (index < 0 && waited < Timeout) begin
      for (int r = 0; r < rpt_start.size(); r++)
        if (!rpt_taken[r] && rpt_beats[rpt_start[r]][3] == search) begin
          index = r;
          break;
        end
      if (index < 0) begin
        @(posedge clk);
        waited++;
      end
    end
    check(index >= 0, $sformatf("no %s report within %0d cycles", search ? "search" : "generate",
                                Timeout));
    if (index >= 0) rpt_taken[index] = 1'b1;
  endtask

  // Header fields against the job; returns the hit count
  function automatic int check_header(int index, bit search, int status, int seq, int slot,
                                      int epoch, int flags, string job);
    logic [63:0] header = rpt_beats[rpt_start[index]];
    int hits = int'(header[60:52]);
    check(header[2:0] == 3'(status), $sformatf("%s: status %0d, expected %0d", job, header[2:0],
                                               status));
    check(header[3] == search, $sformatf("%s: report kind %b", job, header[3]));
    check(header[11:4] == 8'(seq), $sformatf("%s: sequence %0d, expected %0d", job, header[11:4],
                                             seq));
    check(header[27:12] == 16'(slot), $sformatf("%s: slot %0d, expected %0d", job, header[27:12],
                                                slot));
    check(header[30:28] == 3'(Ue), $sformatf("%s: UE %0d", job, header[30:28]));
    check(header[47:32] == 16'(epoch), $sformatf("%s: epoch %0d, expected %0d", job,
                                                 header[47:32], epoch));
    check(header[51:48] == 4'(flags), $sformatf("%s: flags 0x%x, expected 0x%x", job,
                                                header[51:48], flags));
    check(header[63:61] == 0 && header[31] == 0, $sformatf("%s: reserved header bits set", job));
    if (!search || status != Ok)
      check(hits == 0, $sformatf("%s: %0d hits", job, hits));
    check(rpt_length[index] == (search ? 1 + 4 * hits : 2),
          $sformatf("%s: %0d beats with %0d hits", job, rpt_length[index], hits));
    return hits;
  endfunction

  // Beat 1 of a generate report
  function automatic void check_gen_beat(int index, int symbols, int a, int rnti, int al_code,
                                         int cce, string job);
    logic [63:0] beat = rpt_beats[rpt_start[index] + 1];
    check(beat[15:0] == 16'(symbols), $sformatf("%s: %0d symbols, expected %0d", job, beat[15:0],
                                                symbols));
    check(beat[31:16] == 16'(rnti) && beat[39:32] == 8'(a) && beat[42:40] == 3'(al_code) &&
          beat[49:43] == 7'(cce) && beat[63:50] == 0,
          $sformatf("%s: beat 1 0x%016x does not echo the descriptor", job, beat));
  endfunction

  // JOBS
  task automatic push_gen(int slot, int a, int al_code, int cce, logic [31:0] flags);
    logic [31:0] words[8];
    for (int w = 0; w < 5; w++) words[w] = Payload[32*w+:32];
    words[5] = 32'(slot) | (32'(a) << 16);
    words[6] = 32'(Rnti0) | (32'(Ue) << 16) | (32'(al_code) << 19) | (32'(cce) << 22);
    words[7] = flags;
    for (int w = 0; w < 8; w++) write_reg(RegGenDesc + 12'(4 * w), words[w]);
    write_reg(RegGenPush, 0);
  endtask

  // One AL 4 candidate at Cce
  task automatic push_search(int slot);
    logic [31:0] words[12];
    for (int w = 0; w < 12; w++) words[w] = '0;
    words[0] = 32'(slot) | (32'(Ue) << 16);
    words[1] = 32'(1) << (4 * AlCode);
    words[2+2*AlCode] = 32'(Cce);
    for (int w = 0; w < 12; w++) write_reg(RegSrchDesc + 12'(4 * w), words[w]);
    write_reg(RegSrchPush, 0);
  endtask

  // Symbols first..first+count-1 of the log against the model's symbols of a job
  function automatic void check_symbols(int first, int count, int seq, string job);
    for (int i = 0; i < count; i++) begin
      int beat = first + i;
      check(sym_data[beat] == 32'(hps_user_symbol(i)),
            $sformatf("%s: symbol %0d is 0x%08x, expected 0x%08x", job, i, sym_data[beat],
                      hps_user_symbol(i)));
      check(sym_user[beat] == 9'(seq), $sformatf("%s: symbol %0d tuser 0x%03x", job, i,
                                                 sym_user[beat]));
    end
  endfunction

  // TEST
  initial begin
    automatic int seed = 1;
    int index;
    int hits;
    int symbols;
    int first;
    int waited;
    automatic int slot = FirstSlot;
    logic [31:0] data;
    logic [31:0] ue_words[5];
    logic [63:0] beat;
    bit error;

    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    // RESET
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    expect_reg(RegId, IdValue);
    expect_reg(RegGain, GainReset);
    expect_reg(RegStatus, 0);
    expect_reg(RegSlot, 0);
    expect_reg(RegEpoch, 0);
    expect_reg(RegSequence, 0);
    expect_reg(RegIrqStatus, 0);
    check(irq === 1'b0, "irq high after reset");

    // CONFIGURATION of one UE, committed with the first slot
    ue_words[0] = 32'h1 | (32'h3 << 4) | (32'(NId) << 16);
    ue_words[1] = 32'(NRnti);
    ue_words[2] = 32'(Rnti0) | (32'(Rnti1) << 16);
    ue_words[3] = 0;
    ue_words[4] = 32'(Size0) | (32'(Size1) << 8);
    for (int w = 0; w < 5; w++) write_reg(RegShadowUe + 12'(32 * Ue + 4 * w), ue_words[w]);
    for (int w = 0; w < 5; w++) expect_reg(RegShadowUe + 12'(32 * Ue + 4 * w), ue_words[w]);
    write_reg(RegIrqEnable, IrqAll);
    write_reg(RegSlotLoad, Arm | 32'(slot));
    write_reg(RegCommit, 32'(slot));
    expect_reg(RegStatus, StatusCommitArmed | StatusSlotLoadArmed);
    strobe();
    expect_reg(RegSlot, 32'(slot));
    expect_reg(RegEpoch, 1);
    expect_reg(RegStatus, StatusSlotLoaded);
    expect_reg(RegCommit, 32'(slot));
    for (int w = 0; w < 5; w++) expect_reg(RegActiveUe + 12'(32 * Ue + 4 * w), ue_words[w]);

    // GENERATE JOB: loopback and symbols without noise
    symbols = hps_user_encode(
        Payload[31:0], Payload[63:32], Payload[95:64], Payload[127:96], Payload[159:128], Size0,
        Rnti0, NRnti, NId, 1 << AlCode) / 2;
    check(symbols == 108 * 4 / 2, $sformatf("the model gives %0d symbols at AL 4", symbols));
    push_gen(slot, Size0, AlCode, Cce, 32'h7_0000);
    expect_reg(RegSequence, 32'h0001);
    next_report(0, index);
    void'(check_header(index, 0, Ok, 0, slot, 1, 0, "generate job"));
    check_gen_beat(index, symbols, Size0, Rnti0, AlCode, Cce, "generate job");
    check(sym_data.size() == symbols, $sformatf("%0d symbol beats, expected %0d", sym_data.size(),
                                                symbols));
    check_symbols(0, symbols, 0, "generate job");
    for (int i = 0; i < sym_last.size(); i++)
      check(sym_last[i] == (i == symbols - 1), $sformatf("tlast %b on symbol %0d", sym_last[i], i));

    // SEARCH JOB of the same slot, run in the next slot
    push_search(slot);
    expect_reg(RegSequence, 32'h0101);
    wait_cycles(100);
    strobe();
    slot++;
    expect_reg(RegSlot, 32'(slot));
    next_report(1, index);
    hits = check_header(index, 1, Ok, 0, slot - 1, 1, 0, "search job");
    check(hits == 1, $sformatf("search job: %0d hits, expected 1", hits));
    if (hits == 1 && rpt_length[index] == 5) begin
      logic [139:0] found;
      beat = rpt_beats[rpt_start[index]+1];
      check(beat[15:0] == 16'(Rnti0) && beat[18:16] == 3'(AlCode) && beat[25:19] == 7'(Cce) &&
            beat[33:26] == 8'(Size0) && beat[34] == 1'b0 && beat[63:51] == 0,
            $sformatf("search job: hit beat 1 0x%016x", beat));
      beat = rpt_beats[rpt_start[index]+2];
      check(beat[15:0] != 0, "search job: decode cycles zero");
      found = {
        rpt_beats[rpt_start[index]+4][27:0],
        rpt_beats[rpt_start[index]+3],
        rpt_beats[rpt_start[index]+2][63:16]
      };
      check(found == Payload[139:0], $sformatf("search job: payload 0x%035x, expected 0x%035x",
                                                found, Payload[139:0]));
      check(rpt_beats[rpt_start[index]+4][63:28] == 0, "search job: hit beat 4 bits 63:28 set");
    end

    // LATE JOBS: a generate job and a search job whose windows have closed
    push_gen(slot - 2, Size0, AlCode, Cce, 32'h7_0000);
    push_search(slot - 2);
    expect_reg(RegLateCount, 2);
    next_report(0, index);
    void'(check_header(index, 0, Late, 1, slot - 2, 1, 0, "late generate job"));
    check_gen_beat(index, 0, Size0, Rnti0, AlCode, Cce, "late generate job");
    next_report(1, index);
    void'(check_header(index, 1, Late, 1, slot - 2, 1, 0, "late search job"));

    // ABORT of a slot whose jobs wait for their windows
    push_gen(slot + 2, Size0, AlCode, Cce, 32'h7_0000);
    push_search(slot + 2);
    expect_reg(RegStatus, StatusSlotLoaded | 32'h0101);
    write_reg(RegAbort, 32'(slot + 2));
    next_report(0, index);
    void'(check_header(index, 0, Aborted, 2, slot + 2, 1, 0, "aborted generate job"));
    check_gen_beat(index, 0, Size0, Rnti0, AlCode, Cce, "aborted generate job");
    next_report(1, index);
    void'(check_header(index, 1, Aborted, 2, slot + 2, 1, 0, "aborted search job"));
    check(sym_data.size() == symbols, "symbols of an aborted job that never started");
    expect_irq(0, IrqAll);

    // OVERRUN of a generate job whose symbol packet is held by the sink
    first = sym_data.size();
    symbols = hps_user_encode(
        Payload[31:0], Payload[63:32], Payload[95:64], Payload[127:96], Payload[159:128], Size0,
        Rnti0, NRnti, NId, 16) / 2;
    push_gen(slot, Size0, 4, 40, 32'h5_0000);
    waited = 0;
    while (sym_data.size() < first + 10 && waited < Timeout) begin
      @(posedge clk);
      waited++;
    end
    sym_hold = 1'b1;
    wait_cycles(50);
    check(m_axis_sym_tvalid === 1'b1, "overrun job: no symbol held at the sink");
    strobe();
    slot++;
    wait_cycles(50);
    sym_hold = 1'b0;
    next_report(0, index);
    void'(check_header(index, 0, Overrun, 3, slot - 1, 1, FlagTruncated, "overrun job"));
    check(sym_data.size() >= first + 2, "overrun job: packet too short");
    if (sym_data.size() >= first + 2) begin
      automatic int carried = sym_data.size() - first - 1;
      check_gen_beat(index, carried, Size0, Rnti0, 4, 40, "overrun job");
      check(carried >= 11 && carried < symbols,
            $sformatf("overrun job: %0d symbols before the cut, the held one included", carried));
      check_symbols(first, carried, 3, "overrun job");
      check(sym_last[$] && sym_user[$] == 9'h103 && sym_data[$] == 0,
            $sformatf("overrun job: last beat tlast %b tuser 0x%03x tdata 0x%08x", sym_last[$],
                      sym_user[$], sym_data[$]));
      for (int i = first; i < sym_data.size() - 1; i++)
        check(!sym_last[i], $sformatf("overrun job: tlast on symbol %0d", i - first));
    end
    expect_reg(RegOverrunCount, 1);
    expect_irq(IrqOverrun, IrqAll);
    write_reg(RegIrqStatus, IrqOverrun);
    expect_irq(0, IrqAll);

    // LATE COMMIT: a target equal to the current slot applies at the next strobe
    write_reg(RegCommit, 32'(slot));
    expect_reg(RegCommit, Arm | 32'(slot));
    wait_cycles(100);
    strobe();
    slot++;
    expect_reg(RegEpoch, 2);
    expect_reg(RegCommit, 32'(slot - 1));
    expect_irq(IrqLateCommit, IrqAll);
    write_reg(RegIrqStatus, IrqLateCommit);

    // LLR BEAT of a past slot: dropped and counted
    @(negedge clk);
    s_axis_llr_tvalid = 1'b1;
    s_axis_llr_tdata = 32'h0102_0304;
    s_axis_llr_tuser = {1'b1, 16'(FirstSlot - 100)};
    s_axis_llr_tlast = 1'b1;
    @(posedge clk);
    waited = 0;
    while (s_axis_llr_tready !== 1'b1 && waited < 1000) begin
      @(posedge clk);
      waited++;
    end
    @(negedge clk);
    s_axis_llr_tvalid = 1'b0;
    s_axis_llr_tlast = 1'b0;
    expect_irq(IrqLlrDrop, IrqAll);
    expect_reg(RegLlrDropCount, 1);

    // UNMAPPED ADDRESS
    apb(1'b0, RegUnmapped, '0, data, error);
    check(error, "read of an unmapped address without pslverr");
    expect_irq(IrqLlrDrop | IrqAddrError, IrqAll);
    write_reg(RegIrqEnable, IrqAddrError);
    expect_irq(IrqLlrDrop | IrqAddrError, IrqAddrError);
    write_reg(RegIrqStatus, IrqAll);
    expect_irq(0, IrqAddrError);

    // COUNTERS
    expect_reg(RegSequence, 32'h0304);
    expect_reg(RegStatus, StatusSlotLoaded);
    expect_reg(RegLateCount, 2);
    expect_reg(RegOverrunCount, 1);
    expect_reg(RegLlrDropCount, 1);
    expect_reg(RegTableFullCount, 0);
    expect_reg(RegHitsDroppedCount, 0);
    write_reg(RegLateCount, 0);
    expect_reg(RegLateCount, 0);
    expect_reg(RegSlot, 32'(slot));

    wait_cycles(200);
    check(rpt_open == 0, "a report packet left open");
    foreach (rpt_taken[r]) check(rpt_taken[r], $sformatf("report %0d not expected", r));

    $display("test user seed %0d: %0d cycles, %0d checks", seed, cycle, checks);
    $display("%0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
    if (errors != 0) $fatal(1, "test user had %0d errors", errors);
    $finish;
  end

  // WATCHDOG
  always @(posedge clk)
    if (cycle > 2_000_000) $fatal(1, "test user ran past 2,000,000 cycles");

endmodule
