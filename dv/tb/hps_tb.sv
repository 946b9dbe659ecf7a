// Top-level testbench: runs one case file against the block and its reference model.
// Testbench processes update shared counters and scoreboard state with blocking assignments
/* verilator lint_off BLKSEQ */
/* verilator lint_off MULTIDRIVENPROC */
// Variables start from their declared values; only the block is reset
/* verilator lint_off PROCASSINIT */
// Drivers and the model read only the fields they need
/* verilator lint_off UNUSEDSIGNAL */
module hps_tb;
  import hps_pkg::*;
  import hps_tb_pkg::*;

  localparam int ResetCycles = 8;
  localparam int IdleLimit = 2_000_000;

  // CLOCK, RESET, STROBE
  logic clk = 1'b0;
  logic rst_n;
  logic slot_strobe;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // PORTS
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

  logic s_axis_llr_tvalid;
  logic s_axis_llr_tready;
  logic [LlrTdataW-1:0] s_axis_llr_tdata;
  logic [LlrTuserW-1:0] s_axis_llr_tuser;
  logic s_axis_llr_tlast;

  logic m_axis_sym_tvalid;
  logic m_axis_sym_tready;
  logic [SymTdataW-1:0] m_axis_sym_tdata;
  logic [SymTuserW-1:0] m_axis_sym_tuser;
  logic m_axis_sym_tlast;

  logic m_axis_rpt_tvalid;
  logic m_axis_rpt_tready;
  logic [RptW-1:0] m_axis_rpt_tdata;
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

  // UNIT MONITORS
  hps_tb_mon_gen u_mon_gen (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  hps_tb_mon_rx u_mon_rx (
      .clk  (clk),
      .rst_n(rst_n),
      .cycle(cycle)
  );

  // RUN SETTINGS
  int seed = 1;
  string test_name;
  int sym_stall = 20;  // percent of cycles with tready low
  int rpt_stall = 20;
  int llr_gap = 10;  // percent of cycles without a beat offered
  int tb_errors = 0;
  int decodes = 0;
  longint max_cycles = 50_000_000;
  int strobe_on_addr = -1;  // strobe near the next access there
  int strobe_lead = 0;  // cycles from the strobe to the first access-phase cycle, below 0 after it
  bit trace_llr = 1'b0;
  bit trace_cmd = 1'b0;
  bit print_reports = 1'b1;
  int rpt_stall_forced = -1;  // +rpt_stall=P holds the report sink at P percent

  // BUDGET MEASUREMENT from a measured strobe to the last report beat
  longint measure_start = -1;
  bit measure_armed = 1'b0;  // the next strobe starts the measurement
  longint last_report = -1;
  int measure_decodes[CoreNum];
  longint measure_idle[CoreNum];
  longint report_idle[CoreNum];
  int expect_base[5] = '{0, 0, 0, 0, 0};  // flag reports, shared finishes, hits and UCI payloads found

  // REPORT HEADER STALLED across an abort and a strobe
  bit rpt_in_packet = 1'b0;  // a beat after the header is next
  bit header_waited_abort = 1'b0;
  bit header_waited_strobe = 1'b0;
  int header_stalls = 0;

  // FIRST TRANSFERS AFTER A RESET
  longint reset_release = -1;  // first cycle with rst_n high after a reset
  longint first_apb = -1;
  longint first_llr = -1;

  // MODEL EVENTS AT EVERY EDGE
  // A completed APB access goes to the model before a strobe of the same
  // edge, because an access taken in the cycle before the strobe completes in
  // the strobe cycle and is judged against the old slot.
  logic rst_n_before = 1'b0;
  int drained_errors = 0;
  longint apb_start = 0;
  longint apb_done = -1;  // cycle of the last access the model has taken

  always @(posedge clk) begin
    if (rst_n && psel && !penable) apb_start = cycle;
    if (rst_n && psel && penable && pready) begin
      if (first_apb < 0) first_apb = cycle;
      void'(hps_top_apb(apb_start, cycle, int'(pwrite), int'(paddr), int'(pwdata), int'(pstrb),
                        int'(pslverr), int'(prdata)));
      apb_done = cycle;
    end
    if (!rst_n && rst_n_before) hps_top_reset(cycle);
    if (rst_n && !rst_n_before) begin
      reset_release = cycle;
      first_apb = -1;
      first_llr = -1;
    end
    if (rst_n && s_axis_llr_tvalid && s_axis_llr_tready && first_llr < 0) first_llr = cycle;
    rst_n_before <= rst_n;
    if (rst_n && slot_strobe) hps_top_strobe(cycle);
    if (rst_n && slot_strobe && measure_armed) begin
      measure_armed = 1'b0;
      measure_start = cycle;
      measure_decodes = u_dut.u_core_mon.decodes;
      measure_idle = u_dut.u_core_mon.idle;
    end
    if (trace_llr && (s_axis_llr_tvalid || !rst_n))
      $display("llr cycle %0d rst_n %0d tvalid %0d tready %0d tuser 0x%05x", cycle, rst_n,
               s_axis_llr_tvalid, s_axis_llr_tready, s_axis_llr_tuser);
    if (s_axis_llr_tvalid && s_axis_llr_tready)
      void'(hps_top_llr_beat(
          cycle, int'(s_axis_llr_tdata), int'(s_axis_llr_tuser), int'(s_axis_llr_tlast)
      ));
    if (m_axis_sym_tvalid && m_axis_sym_tready)
      void'(hps_top_sym_beat(
          cycle, int'(m_axis_sym_tdata), int'(m_axis_sym_tuser), int'(m_axis_sym_tlast)
      ));
    track_header_stall();
    if (m_axis_rpt_tvalid && m_axis_rpt_tready && rst_n) track_missing();
    if (m_axis_rpt_tvalid && m_axis_rpt_tready) begin
      void'(hps_top_rpt_beat(cycle, longint'(m_axis_rpt_tdata), int'(m_axis_rpt_tlast)));
      if (m_axis_rpt_tlast) begin
        if (print_reports) $display("%s", hps_top_report_text());
        last_report = cycle;
        report_idle = u_dut.u_core_mon.idle;
      end
    end
    if (rst_n === 1'b1 && rst_n_before === 1'b1) void'(hps_top_irq_sample(cycle, int'(irq === 1'b1)));
    if (u_dut.core_cmd0.valid && u_dut.core_cmd0.ready) decodes++;
    if (u_dut.core_cmd1.valid && u_dut.core_cmd1.ready) decodes++;
    if (hps_top_errors() != drained_errors) begin
      void'(drain_messages($sformatf("cycle %0d", cycle)));
      drained_errors = hps_top_errors();
    end
  end

  // DECODE REPORTS WITH LLRS MISSING
  // Beat 1 of a UCI or PBCH decode report carries the MISSING bits, and a
  // flagged block or job must have PASS clear whatever the model predicts.
  int missing_reports = 0;
  int missing_base = 0;
  int rpt_beat = 0;
  logic [RptW-1:0] rpt_header;

  function automatic void track_missing();
    logic [RptW-1:0] data = m_axis_rpt_tdata;
    logic [1:0] kind = rpt_header[62:61];
    if (rpt_beat == 0) rpt_header = data;
    if (rpt_beat == 1 && rpt_header[3] && rpt_header[2:0] == 3'(StOk)) begin
      if (kind == 2'(KindUci) && (data[39] || data[40])) begin
        missing_reports++;
        if ((data[39] && data[37]) || (data[40] && data[38])) begin
          $error("cycle %0d: UCI decode report seq %0d has a block with both MISSING and PASS set",
                 cycle, rpt_header[11:4]);
          tb_errors++;
        end
      end
      if (kind == 2'(KindPbch) && data[39]) begin
        missing_reports++;
        if (data[31]) begin
          $error("cycle %0d: PBCH decode report seq %0d has both MISSING and PASS set", cycle,
                 rpt_header[11:4]);
          tb_errors++;
        end
      end
    end
    rpt_beat = m_axis_rpt_tlast ? 0 : rpt_beat + 1;
  endfunction

  // A header offered and not taken sees every abort write and strobe until it transfers
  function automatic void track_header_stall();
    bit header = m_axis_rpt_tvalid && !rpt_in_packet;
    if (!rst_n) begin
      rpt_in_packet = 1'b0;
      rpt_beat = 0;
      header_waited_abort = 1'b0;
      header_waited_strobe = 1'b0;
      return;
    end
    if (header && !m_axis_rpt_tready) begin
      if (psel && penable && pready && pwrite && paddr == RegAbort) header_waited_abort = 1'b1;
      if (slot_strobe) header_waited_strobe = 1'b1;
    end
    if (m_axis_rpt_tvalid && m_axis_rpt_tready) begin
      if (header && header_waited_abort && header_waited_strobe) header_stalls++;
      if (header) begin
        header_waited_abort = 1'b0;
        header_waited_strobe = 1'b0;
      end
      rpt_in_packet = !m_axis_rpt_tlast;
    end
  endfunction

  // SINKS WITH RANDOM BACKPRESSURE
  always @(posedge clk) begin
    m_axis_sym_tready <= ($urandom_range(99) >= sym_stall);
    m_axis_rpt_tready <= ($urandom_range(99) >= (rpt_stall_forced >= 0 ? rpt_stall_forced : rpt_stall));
  end

  // WATCHDOG
  always @(posedge clk)
    if (cycle > max_cycles) begin
      $error("watchdog: %0d cycles without finishing the case", cycle);
      tb_errors++;
      finish_run();
    end

  function automatic bit has_key(string key);
    return hps_cmd_has_key(key) != 0;
  endfunction

  // APB DRIVER: inputs change at the falling edge, outputs are sampled at the rising edge
  task automatic apb(input bit write, input int addr, input int data, input int strb,
                     output int rdata, output bit error);
    longint finish;
    bit strobed = 1'b0;
    bit early = strobe_on_addr == addr && strobe_lead >= 2;

    // A strobe two or more cycles ahead goes out before the setup phase, whose
    // inputs then change at the negedge that ends the wait.
    if (early) begin
      @(negedge clk);
      slot_strobe = 1'b1;
      @(negedge clk);
      slot_strobe = 1'b0;
      repeat (strobe_lead - 2) @(negedge clk);
      strobe_on_addr = -1;
    end else begin
      @(negedge clk);
    end
    if (strobe_on_addr == addr && strobe_lead == 1) begin
      slot_strobe = 1'b1;
      strobe_on_addr = -1;
      strobed = 1'b1;
    end
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = ApbAddrW'(addr);
    pwdata = write ? ApbDataW'(data) : '0;
    pstrb = write ? 4'(strb) : 4'b0;
    pprot = 3'b000;
    @(posedge clk);
    @(negedge clk);
    penable = 1'b1;
    if (strobed) begin
      slot_strobe = 1'b0;
      strobed = 1'b0;
    end
    if (strobe_on_addr == addr && strobe_lead == 0) begin
      slot_strobe = 1'b1;
      strobe_on_addr = -1;
      strobed = 1'b1;
    end
    @(posedge clk);
    if (strobed) slot_strobe <= 1'b0;
    if (strobe_on_addr == addr && strobe_lead < 0) begin
      strobe_on_addr = -1;
      fork
        strobe_after_take(-strobe_lead);
      join_none
    end
    while (pready !== 1'b1) @(posedge clk);
    finish = cycle;
    if (trace_cmd)
      $display("cycle %0d apb %s 0x%03x data 0x%08x: 0x%08x%s", cycle, write ? "write" : "read",
               addr, data, prdata, pslverr ? " pslverr" : "");
    rdata = int'(prdata);
    error = pslverr;
    psel <= 1'b0;
    penable <= 1'b0;
    wait (apb_done == finish);
  endtask

  task automatic apb_write(input int addr, input int data);
    int rdata;
    bit error;
    apb(1'b1, addr, data, 15, rdata, error);
  endtask

  // COMMANDS TO REGISTER WRITES
  int uci_word_written[UeNum];  // last UE_UCI value written, per UE

  task automatic do_cfg();
    int ue = hps_cmd_get("ue", 0);
    int base = int'(RegShadowUe) + ue * int'(UeStride);
    int rnti_count = hps_cmd_count("rnti");
    int rnti[4] = '{0, 0, 0, 0};
    int rnti_valid = 0;
    int ctrl;
    int uci;
    for (int r = 0; r < rnti_count && r < 4; r++) begin
      rnti[r] = hps_cmd_item("rnti", r) & 'hFFFF;
      rnti_valid |= 1 << r;
    end
    ctrl = (hps_cmd_get("valid", 1) & 1) | (rnti_valid << 4) | ((hps_cmd_get("nid", 0) & 'h3FF) << 16);
    apb_write(base + int'(UeCtrl), ctrl);
    apb_write(base + int'(UeNrnti), hps_cmd_get("nrnti", 0) & 'hFFFF);
    apb_write(base + int'(UeRnti01), rnti[0] | (rnti[1] << 16));
    apb_write(base + int'(UeRnti23), rnti[2] | (rnti[3] << 16));
    apb_write(base + int'(UeSizes),
              (hps_cmd_item("sizes", 0) & 'hFF) | ((hps_cmd_item("sizes", 1) & 'hFF) << 8));
    // UE_UCI is written when given or when it must go back to zero, so that
    // the PDCCH cases keep their access timing
    uci = (hps_cmd_get("uci_rnti", 0) & 'hFFFF) | ((hps_cmd_get("uci_nid", 0) & 'h3FF) << 16);
    if (has_key("uci_rnti") || has_key("uci_nid") || uci_word_written[ue & 7] != 0) begin
      apb_write(base + int'(UeUci), uci);
      uci_word_written[ue & 7] = uci;
    end
  endtask

  task automatic do_gen();
    int words[GenDescWords];
    int al = hps_cmd_get("al", 1);
    int code = 7;
    int snr;
    int flags;
    for (int c = 0; c < 5; c++) if (al == (1 << c)) code = c;
    for (int w = 0; w < 5; w++) words[w] = hps_cmd_word("dci", w);
    words[5] = (hps_cmd_get("slot", 0) & 'hFFFF) | ((hps_cmd_get("a", 0) & 'hFF) << 16);
    words[6] = (hps_cmd_get("rnti", 0) & 'hFFFF) | ((hps_cmd_get("ue", 0) & 7) << 16) |
        ((code & 7) << 19) | ((hps_cmd_get("cce", 0) & 'h7F) << 22);
    snr = hps_cmd_snr("snr_db", 0) & 'hFFFF;
    flags = (has_key("snr_db") ? 0 : 1) | ((hps_cmd_get("loop", 1) & 1) << 1) |
        ((hps_cmd_get("sym", 1) & 1) << 2);
    words[7] = snr | (flags << 16);
    for (int w = 0; w < GenDescWords; w++) apb_write(int'(RegGenDesc) + 4 * w, words[w]);
    repeat (hps_cmd_get("count", 1)) apb_write(int'(RegGenPush), 0);
  endtask

  task automatic do_ugen();
    int words[GenDescWords];
    int flags;
    for (int w = 0; w < int'(UciPayloadRegs); w++)
      apb_write(int'(RegUciPayload) + 4 * w, hps_cmd_uci_word("uci", w));
    words[5] = (hps_cmd_get("slot", 0) & 'hFFFF) | ((hps_cmd_get("a", 0) & 'h7FF) << 16);
    words[6] = (hps_cmd_get("e", 0) & 'h3FFF) | ((hps_cmd_get("ue", 0) & 7) << 16) |
        ((hps_cmd_get("llr", 0) & 'h7FF) << 19);
    flags = (has_key("snr_db") ? 0 : 1) | ((hps_cmd_get("loop", 1) & 1) << 1) |
        ((hps_cmd_get("sym", 1) & 1) << 2);
    words[7] = (hps_cmd_snr("snr_db", 0) & 'hFFFF) | (flags << 16) | (int'(KindUci) << DescKindLsb);
    for (int w = 5; w < GenDescWords; w++) apb_write(int'(RegGenDesc) + 4 * w, words[w]);
    repeat (hps_cmd_get("count", 1)) apb_write(int'(RegGenPush), 0);
  endtask

  task automatic do_udec();
    apb_write(int'(RegSrchDesc),
              (hps_cmd_get("slot", 0) & 'hFFFF) | ((hps_cmd_get("ue", 0) & 7) << 16) |
              (int'(KindUci) << DescKindLsb));
    apb_write(int'(RegSrchDesc) + 4,
              (hps_cmd_get("a", 0) & 'h7FF) | ((hps_cmd_get("e", 0) & 'h3FFF) << 16));
    apb_write(int'(RegSrchDesc) + 8, hps_cmd_get("llr", 0) & 'h7FF);
    repeat (hps_cmd_get("count", 1)) apb_write(int'(RegSrchPush), 0);
  endtask

  // L_max 4, 8 or 64 as its descriptor code; a case writes code 3 with apb
  function automatic int lmax_code();
    case (hps_cmd_get("lmax", 0))
      4: return int'(Lmax4);
      8: return int'(Lmax8);
      64: return int'(Lmax64);
      default: begin
        $error("line %0d: lmax must be 4, 8 or 64", hps_cmd_line());
        tb_errors++;
        return int'(Lmax8);
      end
    endcase
  endfunction

  // Pushes count times; with err=E each push must answer with pslverr E
  task automatic push(int addr);
    int rdata;
    bit error;
    repeat (hps_cmd_get("count", 1)) begin
      apb(1'b1, addr, 0, 15, rdata, error);
      if (has_key("err") && int'(error) != hps_cmd_get("err", 0)) begin
        $error("line %0d: push gave pslverr %0d, the case expects %0d", hps_cmd_line(), error,
               hps_cmd_get("err", 0));
        tb_errors++;
      end
    end
  endtask

  task automatic do_bgen();
    int words[GenDescWords];
    int flags;
    words[0] = hps_cmd_get("mib", 0) & 'hFF_FFFF;
    words[5] = (hps_cmd_get("slot", 0) & 'hFFFF) | ((hps_cmd_get("sfn4", 0) & 'hF) << 16) |
        ((hps_cmd_get("hrf", 0) & 1) << 20) | ((hps_cmd_get("ssb", 0) & 'h3F) << 21) |
        ((hps_cmd_get("kssb", 0) & 1) << 27) | (lmax_code() << 28);
    words[6] = (hps_cmd_get("pci", 0) & 'h3FF) | ((hps_cmd_get("llr", 0) & 'h7FF) << 19);
    flags = (has_key("snr_db") ? 0 : 1) | ((hps_cmd_get("loop", 1) & 1) << 1) |
        ((hps_cmd_get("sym", 1) & 1) << 2);
    words[7] = (hps_cmd_snr("snr_db", 0) & 'hFFFF) | (flags << 16) |
        (int'(KindPbch) << DescKindLsb);
    apb_write(int'(RegGenDesc), words[0]);
    for (int w = 5; w < GenDescWords; w++) apb_write(int'(RegGenDesc) + 4 * w, words[w]);
    push(int'(RegGenPush));
  endtask

  task automatic do_bdec();
    apb_write(int'(RegSrchDesc), (hps_cmd_get("slot", 0) & 'hFFFF) | (int'(KindPbch) << DescKindLsb));
    apb_write(int'(RegSrchDesc) + 4, (hps_cmd_get("pci", 0) & 'h3FF) | (lmax_code() << 12) |
              ((hps_cmd_get("ssb", 0) & 'hFF) << 16));
    apb_write(int'(RegSrchDesc) + 8, hps_cmd_get("llr", 0) & 'h7FF);
    push(int'(RegSrchPush));
  endtask

  task automatic do_search();
    int words[SrchDescWords];
    string names[5] = '{"al1", "al2", "al4", "al8", "al16"};
    for (int w = 0; w < SrchDescWords; w++) words[w] = 0;
    words[0] = (hps_cmd_get("slot", 0) & 'hFFFF) | ((hps_cmd_get("ue", 0) & 7) << 16);
    for (int c = 0; c < 5; c++) begin
      int count = hps_cmd_count(names[c]);
      words[1] |= (count & 'hF) << (4 * c);
      for (int i = 0; i < count; i++)
        words[2+2*c+i/4] |= (hps_cmd_item(names[c], i) & 'h7F) << (8 * (i % 4));
    end
    for (int w = 0; w < SrchDescWords; w++) apb_write(int'(RegSrchDesc) + 4 * w, words[w]);
    repeat (hps_cmd_get("count", 1)) apb_write(int'(RegSrchPush), 0);
  endtask

  task automatic do_apb();
    int rdata;
    bit error;
    int addr = hps_cmd_get("addr", 0);
    expect_busy("access");
    if (has_key("write")) begin
      apb(1'b1, addr, hps_cmd_get("data", 0), hps_cmd_get("strb", 15), rdata, error);
      if (addr >= int'(RegShadowUe) && addr < int'(RegShadowUe) + UeNum * UeStride &&
          addr % UeStride == int'(UeUci))
        uci_word_written[(addr - int'(RegShadowUe)) / UeStride] = -1;
    end else begin
      apb(1'b0, addr, 0, 0, rdata, error);
      if (has_key("expect") &&
          ((rdata ^ hps_cmd_get("expect", 0)) & hps_cmd_get("mask", -1)) != 0) begin
        $error("line %0d: read of 0x%03x gave 0x%08x, the case expects 0x%08x", hps_cmd_line(),
               addr, rdata, hps_cmd_get("expect", 0));
        tb_errors++;
      end
    end
    if (has_key("err") && int'(error) != hps_cmd_get("err", 0)) begin
      $error("line %0d: access to 0x%03x gave pslverr %0d, the case expects %0d", hps_cmd_line(),
             addr, error, hps_cmd_get("err", 0));
      tb_errors++;
    end
  endtask

  // EXPECTATIONS SINCE THE LAST EXPECT
  task automatic expect_at_least(string key, int seen);
    if (has_key(key) && seen < hps_cmd_get(key, 0)) begin
      $error("line %0d: %s seen %0d times, the case expects at least %0d", hps_cmd_line(), key,
             seen, hps_cmd_get(key, 0));
      tb_errors++;
    end
  endtask

  task automatic do_expect();
    int seen[5];
    if (has_key("decodes") && decodes != hps_cmd_get("decodes", 0)) begin
      $error("line %0d: %0d decodes ran, the case expects %0d", hps_cmd_line(), decodes,
             hps_cmd_get("decodes", 0));
      tb_errors++;
    end
    decodes = 0;
    seen = '{
        hps_top_flag_reports(1), hps_top_flag_reports(2), hps_top_both_finishes(), hps_top_hits(),
        hps_top_udec_found()
    };
    expect_at_least("table_full", seen[0] - expect_base[0]);
    expect_at_least("hits_dropped", seen[1] - expect_base[1]);
    expect_at_least("both_finish", seen[2] - expect_base[2]);
    expect_at_least("hits", seen[3] - expect_base[3]);
    expect_at_least("uci_found", seen[4] - expect_base[4]);
    expect_base = seen;
    // exactly: a MISSING flag on a range that was all valid is an error too
    if (has_key("missing") && missing_reports - missing_base != hps_cmd_get("missing", 0)) begin
      $error("line %0d: %0d decode reports with LLRs missing, the case expects %0d", hps_cmd_line(),
             missing_reports - missing_base, hps_cmd_get("missing", 0));
      tb_errors++;
    end
    missing_base = missing_reports;
    if (has_key("budget")) check_budget(hps_cmd_get("budget", 0));
    // the units leave reset two cycles after the port, so both complete in R + 3
    if (has_key("after_reset") &&
        (reset_release < 0 || first_apb != reset_release + 3 || first_llr != reset_release + 3)) begin
      $error("line %0d: reset ended in cycle %0d, first access completed in %0d, first beat taken in %0d",
             hps_cmd_line(), reset_release, first_apb, first_llr);
      tb_errors++;
    end
  endtask

  // Waits until both cores hold decodes of overlapping candidates (busy), a
  // core decodes a UCI block (udec), both cores decode the two blocks of one
  // UCI job (pair) or both cores decode PBCH hypotheses (bch)
  localparam int BusyWait = 20_000;

  task automatic expect_busy(string what);
    int waited = 0;
    string state = has_key("pair") ? "both cores on the two blocks of one UCI job" :
        has_key("udec") ? "a core on a UCI block" :
        has_key("bch") ? "both cores on PBCH hypotheses" : "both cores on overlapping candidates";
    if (!has_key("busy") && !has_key("udec") && !has_key("pair") && !has_key("bch")) return;
    while (!core_state() && waited < BusyWait) begin
      @(posedge clk);
      waited++;
    end
    if (!core_state()) begin
      $error("line %0d: %s waited %0d cycles without %s", hps_cmd_line(), what, BusyWait, state);
      tb_errors++;
    end
  endtask

  function automatic bit core_state();
    if (has_key("pair")) return u_dut.u_core_mon.uci_pair === 1'b1;
    if (has_key("udec")) return u_dut.u_core_mon.uci_busy === 1'b1;
    if (has_key("bch")) return u_dut.u_core_mon.bch_pair === 1'b1;
    return u_dut.u_core_mon.overlap === 1'b1;
  endfunction

  // The figure runs from the measured strobe to the last report beat after it
  task automatic check_budget(int limit);
    longint figure = last_report - measure_start;
    if (measure_start < 0 || last_report < measure_start) begin
      $error("line %0d: no report after a measured strobe", hps_cmd_line());
      tb_errors++;
      return;
    end
    $display("budget: last report %0d cycles after the strobe, limit %0d", figure, limit);
    for (int core = 0; core < CoreNum; core++)
      $display("budget: core %0d ran %0d decodes, idle %0d cycles", core,
               u_dut.u_core_mon.decodes[core] - measure_decodes[core],
               report_idle[core] - measure_idle[core]);
    if (figure > limit) begin
      $error("line %0d: last report %0d cycles after the strobe, over the %0d cycle budget",
             hps_cmd_line(), figure, limit);
      tb_errors++;
    end
    measure_start = -1;
  endtask

  // STROBES AND RESET
  task automatic strobe_pulse();
    slot_strobe <= 1'b1;
    @(posedge clk);
    slot_strobe <= 1'b0;
  endtask

  // The access is taken the given number of cycles before the strobe, so
  // with one it completes in the strobe cycle
  task automatic strobe_after_take(int cycles);
    repeat (cycles) @(negedge clk);
    slot_strobe = 1'b1;
    @(negedge clk);
    slot_strobe = 1'b0;
  endtask

  task automatic strobe_later(int cycles);
    repeat (cycles) @(posedge clk);
    strobe_pulse();
  endtask

  task automatic do_strobe();
    int count = hps_cmd_get("count", 1);
    int every = hps_cmd_get("every", 64);
    if (has_key("measure")) begin
      measure_armed = 1'b1;
      measure_start = -1;
      last_report = -1;
    end
    if (has_key("on")) begin
      strobe_on_addr = hps_cmd_get("on", 0);
      strobe_lead = hps_cmd_get("lead", 0);
      return;
    end
    if (has_key("after")) begin
      automatic int after = hps_cmd_get("after", 1);
      fork
        strobe_later(after);
      join_none
      return;
    end
    for (int i = 0; i < count; i++) begin
      strobe_pulse();
      if (i + 1 < count) repeat (every - 1) @(posedge clk);
    end
  endtask

  task automatic reset_pulse(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // LLR SOURCE: the equalizer and demapper model, not reset with the block
  int llr_busy = 0;

  task automatic llr_send(int slot, int words, int tag, bit first, bit last);
    for (int b = 0; b < words; b++) begin
      @(negedge clk);
      while ($urandom_range(99) < llr_gap) @(negedge clk);
      s_axis_llr_tvalid = 1'b1;
      s_axis_llr_tdata = LlrTdataW'(hps_top_eq_word(slot, b));
      s_axis_llr_tuser = {first && b == 0, 16'(tag)};
      s_axis_llr_tlast = last && b == words - 1;
      @(posedge clk);
      while (s_axis_llr_tready !== 1'b1) @(posedge clk);
      s_axis_llr_tvalid <= 1'b0;
    end
    llr_busy--;
  endtask

  task automatic do_llr();
    int slot = hps_cmd_get("slot", 0) & 'hFFFF;
    if (has_key("send")) begin
      int words = has_key("words") ? hps_cmd_get("words", 0) : hps_top_eq_words(slot);
      int tag = hps_cmd_get("tag", slot) & 'hFFFF;
      bit first = hps_cmd_get("first", 1) != 0;
      bit last = hps_cmd_get("last", 1) != 0;
      wait (llr_busy == 0);
      llr_busy++;
      fork
        llr_send(slot, words, tag, first, last);
      join_none
    end else begin
      void'(hps_top_eq_stage());
    end
  endtask

  // RUN
  task automatic do_run();
    if (has_key("sym_stall")) sym_stall = hps_cmd_get("sym_stall", 0);
    if (has_key("rpt_stall")) rpt_stall = hps_cmd_get("rpt_stall", 0);
    if (has_key("llr_gap")) llr_gap = hps_cmd_get("llr_gap", 0);
    if (has_key("idle")) begin
      wait_idle(hps_cmd_get("cycles", IdleLimit));
    end else begin
      repeat (hps_cmd_get("cycles", 1)) @(posedge clk);
    end
  endtask

  task automatic wait_idle(int limit);
    int waited = 0;
    while ((hps_top_outstanding() != 0 || llr_busy != 0 || m_axis_sym_tvalid === 1'b1 ||
            m_axis_rpt_tvalid === 1'b1) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    // The run goes on to its summary, which names every outstanding job
    if (waited >= limit) begin
      $display("watchdog: %0d reports still outstanding after %0d cycles", hps_top_outstanding(),
               limit);
      tb_errors++;
    end
  endtask

  // END OF RUN
  function automatic void print_cover();
    for (int i = 0; i < hps_top_cover_points(); i++)
      $display("cover %s %0d", hps_top_cover_name(i), hps_top_cover_count(i));
    $display("cover report_header_stalled %0d", header_stalls);
    $display("cover udec_blocks_both_cores %0d", u_dut.u_core_mon.uci_pairs);
    $display("cover llr_stalled %0d", u_dut.u_chk_llr.stalled_count);
    $display("cover llr_packet_end %0d", u_dut.u_chk_llr.packet_end_count);
    $display("cover sym_stalled %0d", u_dut.u_chk_sym.stalled_count);
    $display("cover sym_packet_end %0d", u_dut.u_chk_sym.packet_end_count);
    $display("cover rpt_stalled %0d", u_dut.u_chk_rpt.stalled_count);
    $display("cover rpt_packet_end %0d", u_dut.u_chk_rpt.packet_end_count);
    $display("cover apb_wait %0d", u_dut.u_chk_apb.wait_count);
    $display("cover apb_error %0d", u_dut.u_chk_apb.error_count);
    $display("cover reset_mid_symbols %0d", u_dut.u_chk_reset.cut_sym_count);
    $display("cover reset_mid_report %0d", u_dut.u_chk_reset.cut_rpt_count);
    $display("cover reset_mid_llr %0d", u_dut.u_chk_reset.cut_llr_count);
    $display("cover reset_apb_held %0d", u_dut.u_chk_reset.held_apb_count);
    $display("cover reset_shortest %0d", u_dut.u_chk_reset.shortest_count);
    $display("cover reset_strobe_r1 %0d", u_dut.u_chk_reset.strobe_r1_count);
    $display("cover reset_strobe_r2 %0d", u_dut.u_chk_reset.strobe_r2_count);
  endfunction

  task automatic finish_run();
    int errors;
    int checks;
    void'(hps_top_finish(cycle));
    void'(drain_messages("finish"));
    for (int i = 0; i < hps_top_note_count(); i++) $display("note: %s", hps_top_note(i));
    print_cover();
    hps_top_noise_close();
    errors = hps_top_errors() + tb_errors + int'($root.hps_tb.u_mon_gen.errors) +
        int'($root.hps_tb.u_mon_rx.errors);
    checks = hps_top_checks() + int'($root.hps_tb.u_mon_gen.checks) +
        int'($root.hps_tb.u_mon_rx.checks);
    $display("test %s seed %0d: %0d cycles, %0d checks", test_name, seed, cycle, checks);
    $display("%0d passed, %0d failed", errors == 0 ? 1 : 0, errors == 0 ? 0 : 1);
    if (errors != 0) $fatal(1, "test %s failed with %0d errors", test_name, errors);
    $finish;
  endtask

  // CASE FILE
  initial begin
    automatic string cases = "dv/tests/cases";
    string noise_file;
    int kind;

    rst_n = 1'b0;
    slot_strobe = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    s_axis_llr_tvalid = 1'b0;
    s_axis_llr_tdata = '0;
    s_axis_llr_tuser = '0;
    s_axis_llr_tlast = 1'b0;
    m_axis_sym_tready = 1'b0;
    m_axis_rpt_tready = 1'b0;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cases=%s", cases));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("rpt_stall=%d", rpt_stall_forced));
    trace_llr = $test$plusargs("trace_llr");
    trace_cmd = $test$plusargs("trace_cmd");
    print_reports = !$test$plusargs("quiet_reports");
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=NAME given");
    void'($urandom(seed));
    sym_stall = $urandom_range(40);
    rpt_stall = $urandom_range(40);
    llr_gap = $urandom_range(30);
    hps_top_init(seed);
    if ($value$plusargs("noise_file=%s", noise_file))
      if (hps_top_noise_open(noise_file) != 0) $fatal(1, "cannot write %s", noise_file);
    if (hps_cmd_open({cases, "/", test_name, ".txt"}, seed) != 0)
      $fatal(1, "%s", hps_cmd_error());

    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    forever begin
      kind = hps_cmd_next();
      if (kind == CmdEnd) break;
      if (trace_cmd) $display("cycle %0d line %0d: %s", cycle, hps_cmd_line(), hps_cmd_text());
      case (kind)
        CmdError: begin
          $error("%s", hps_cmd_error());
          tb_errors++;
          break;
        end
        CmdCfg: do_cfg();
        CmdCommit: apb_write(int'(RegCommit), hps_cmd_get("slot", 0) & 'hFFFF);
        CmdGen: do_gen();
        CmdSearch: do_search();
        CmdUgen: do_ugen();
        CmdUdec: do_udec();
        CmdBgen: do_bgen();
        CmdBdec: do_bdec();
        CmdAbort: begin
          expect_busy("abort");
          apb_write(int'(RegAbort), hps_cmd_get("slot", 0) & 'hFFFF);
        end
        CmdSlotLoad:
        apb_write(int'(RegSlotLoad),
                  (hps_cmd_get("slot", 0) & 'hFFFF) | ((hps_cmd_get("arm", 1) & 1) << 31));
        CmdStrobe: do_strobe();
        CmdRun: do_run();
        CmdLlr: do_llr();
        CmdReset: begin
          automatic int cycles = hps_cmd_get("cycles", 4);
          expect_busy("reset");
          fork
            reset_pulse(cycles);
          join_none
        end
        CmdApb: do_apb();
        CmdExpect: do_expect();
        default: begin
          $error("line %0d: command kind %0d not handled", hps_cmd_line(), kind);
          tb_errors++;
        end
      endcase
    end

    wait_idle(IdleLimit);
    finish_run();
  end

endmodule
