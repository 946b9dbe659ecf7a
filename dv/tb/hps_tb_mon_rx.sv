// Monitors of the control and search units, each checked against its own model function.
// Testbench processes update shared counters and scoreboard state with blocking assignments
/* verilator lint_off BLKSEQ */
// Variables start from their declared values; only the block is reset
/* verilator lint_off PROCASSINIT */
// Monitors read only the fields they check
/* verilator lint_off UNUSEDSIGNAL */
module hps_tb_mon_rx
  import hps_pkg::*;
  import hps_tb_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input longint cycle
);

  int errors = 0;
  int checks = 0;

  function automatic void expect_true(bit condition, string unit, string text);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s: %s (cycle %0d)", unit, text, cycle);
    end
  endfunction

  function automatic logic mon_bit(int word, int bit_index);
    int value = hps_mon_get(word);
    return value[bit_index];
  endfunction

  function automatic ue_cfg_t cfg_of_words(int ctrl, int nrnti, int rnti01, int rnti23,
                                           int sizes, int uci);
    ue_cfg_t cfg;
    cfg.valid = ctrl[0];
    cfg.rnti_valid = ctrl[7:4];
    cfg.n_id = ctrl[25:16];
    cfg.n_rnti = nrnti[15:0];
    cfg.rnti[0] = rnti01[15:0];
    cfg.rnti[1] = rnti01[31:16];
    cfg.rnti[2] = rnti23[15:0];
    cfg.rnti[3] = rnti23[31:16];
    cfg.size[0] = sizes[7:0];
    cfg.size[1] = sizes[15:8];
    cfg.uci_rnti = uci[15:0];
    cfg.uci_nid = uci[25:16];
    return cfg;
  endfunction

  // HPS_SLOT: dispatch order, configuration snapshot, report merge
  logic [SeqW-1:0] next_seq[2];
  bit seq_known[2];

  task automatic check_dispatch(int queue, job_meta_t meta, kind_e kind);
    ue_cfg_t cfg;
    string name = queue == 0 ? "generate" : "search";
    if (seq_known[queue])
      expect_true(meta.seq == next_seq[queue], "hps_slot",
                  $sformatf("%s dispatch of seq %0d, seq %0d expected", name, meta.seq,
                            next_seq[queue]));
    next_seq[queue] = meta.seq + 1'b1;
    seq_known[queue] = 1'b1;
    // a PBCH job reads no UE record, so its snapshot is not defined
    if (meta.status != StOk || kind == KindPbch) return;
    if (hps_mon_cfg(int'(meta.epoch), queue == 0 ? int'(hps_tb.u_dut.gen_job.job.desc.ue) :
                                                  int'(hps_tb.u_dut.srch_job.job.desc.ue)) != 0)
    begin
      expect_true(0, "hps_slot", $sformatf("%s seq %0d carries epoch %0d, unknown to the model",
                                           name, meta.seq, meta.epoch));
      return;
    end
    cfg = cfg_of_words(hps_mon_get(0), hps_mon_get(1), hps_mon_get(2), hps_mon_get(3),
                       hps_mon_get(4), hps_mon_get(5));
    expect_true(cfg.valid && meta.cfg == cfg, "hps_slot",
                $sformatf("%s seq %0d: snapshot 0x%0h, epoch %0d holds 0x%0h", name, meta.seq,
                          meta.cfg, meta.epoch, cfg));
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_known = '{1'b0, 1'b0};
    end else begin
      if (hps_tb.u_dut.gen_job.valid && hps_tb.u_dut.gen_job.ready)
        check_dispatch(0, hps_tb.u_dut.gen_job.job.meta, hps_tb.u_dut.gen_job.job.desc.kind);
      if (hps_tb.u_dut.srch_job.valid && hps_tb.u_dut.srch_job.ready) begin
        hps_top_dispatch(1, int'(hps_tb.u_dut.srch_job.job.meta.seq), cycle);
        check_dispatch(1, hps_tb.u_dut.srch_job.job.meta, hps_tb.u_dut.srch_job.job.desc.kind);
      end
    end
  end

  // Unit reports: a search report is past an abort once its header is offered
  bit srch_rpt_open = 1'b0;
  bit srch_rpt_told = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      srch_rpt_open <= 1'b0;
      srch_rpt_told <= 1'b0;
    end else begin
      if (hps_tb.u_dut.srch_rpt.valid && !srch_rpt_open && !srch_rpt_told) begin
        hps_top_unit_report(1, int'(hps_tb.u_dut.srch_rpt.data[11:4]),
                            int'(hps_tb.u_dut.srch_rpt.data[2:0]), cycle);
        srch_rpt_told <= 1'b1;
      end
      if (hps_tb.u_dut.srch_rpt.valid && hps_tb.u_dut.srch_rpt.ready) begin
        srch_rpt_open <= !hps_tb.u_dut.srch_rpt.last;
        if (!srch_rpt_open) srch_rpt_told <= 1'b0;
      end
    end
  end

  // The merge passes whole packets of both sources unchanged
  typedef struct packed {
    logic [RptW-1:0] data;
    logic last;
  } rpt_beat_t;
  rpt_beat_t merge_in[2][$];
  int merge_source = -1;

  always @(posedge clk) begin
    if (!rst_n) begin
      merge_in[0].delete();
      merge_in[1].delete();
      merge_source = -1;
    end else begin
      if (hps_tb.u_dut.gen_rpt.valid && hps_tb.u_dut.gen_rpt.ready)
        merge_in[0].push_back('{data: hps_tb.u_dut.gen_rpt.data, last: hps_tb.u_dut.gen_rpt.last});
      if (hps_tb.u_dut.srch_rpt.valid && hps_tb.u_dut.srch_rpt.ready)
        merge_in[1].push_back('{data: hps_tb.u_dut.srch_rpt.data, last: hps_tb.u_dut.srch_rpt.last}
        );
      if (hps_tb.u_dut.rpt_out.valid && hps_tb.u_dut.rpt_out.ready) check_merge();
    end
  end

  task automatic check_merge();
    rpt_beat_t beat;
    int source = merge_source;
    if (source < 0) source = int'(hps_tb.u_dut.rpt_out.data[3]);
    if (merge_in[source].size() == 0) begin
      expect_true(0, "hps_slot", $sformatf("report beat 0x%016h sent before its unit offered it",
                                           hps_tb.u_dut.rpt_out.data));
      return;
    end
    beat = merge_in[source].pop_front();
    expect_true(beat.data == hps_tb.u_dut.rpt_out.data && beat.last == hps_tb.u_dut.rpt_out.last,
                "hps_slot", $sformatf("report beat 0x%016h last %0d, the %s unit sent 0x%016h last %0d",
                                      hps_tb.u_dut.rpt_out.data, hps_tb.u_dut.rpt_out.last,
                                      source != 0 ? "search" : "generate", beat.data, beat.last));
    merge_source = hps_tb.u_dut.rpt_out.last ? -1 : source;
  endtask

  // HPS_REGS: gain setting seen by the generate chain
  int apb_quiet = 0;

  always @(posedge clk) begin
    apb_quiet <= hps_tb.psel ? 0 : apb_quiet + 1;
    if (rst_n && apb_quiet > 2 && hps_tb.u_dut.csr.gain !== GainW'(hps_top_gain()))
      expect_true(0, "hps_regs", $sformatf("GAIN output 0x%04x, register holds 0x%04x",
                                           hps_tb.u_dut.csr.gain, hps_top_gain()));
  end

  // HPS_LLRBUF: read data against the sealed bank of the model
  typedef struct packed {
    logic en;
    logic bank;
    logic [WordAddrW-1:0] addr;
    logic [SlotW-1:0] slot;
  } read_t;
  read_t reads[LlrReadPorts][LlrReadLatency];

  function automatic read_t read_request(int port);
    read_t request;
    logic [SlotW-1:0] current = hps_tb.u_dut.slot_bus.slot;
    case (port)
      0: request = '{hps_tb.u_dut.llr_rd0.en, hps_tb.u_dut.llr_rd0.bank, hps_tb.u_dut.llr_rd0.addr, 0};
      1: request = '{hps_tb.u_dut.llr_rd1.en, hps_tb.u_dut.llr_rd1.bank, hps_tb.u_dut.llr_rd1.addr, 0};
      2: request = '{hps_tb.u_dut.llr_rd2.en, hps_tb.u_dut.llr_rd2.bank, hps_tb.u_dut.llr_rd2.addr, 0};
      default:
      request = '{hps_tb.u_dut.llr_rd3.en, hps_tb.u_dut.llr_rd3.bank, hps_tb.u_dut.llr_rd3.addr, 0};
    endcase
    request.slot = request.bank == current[0] ? current : current - 1'b1;
    return request;
  endfunction

  function automatic void check_read(int port, read_t request, logic valid, logic [WordW-1:0] data);
    int expected;
    expect_true(valid == request.en, "hps_llrbuf",
                $sformatf("port %0d data_valid %0d, %0d cycles after en %0d", port, valid,
                          LlrReadLatency, request.en));
    if (!request.en) return;
    expect_true(request.slot != hps_tb.u_dut.slot_bus.slot || !hps_tb.u_dut.slot_bus.slot_loaded,
                "hps_llrbuf", $sformatf("port %0d reads the fill bank", port));
    expected = hps_mon_bank_word(int'(request.bank), int'(request.addr), int'(request.slot));
    if (expected < 0) return;
    expect_true(data == WordW'(expected), "hps_llrbuf",
                $sformatf("port %0d word %0d of slot %0d: 0x%06x, model 0x%06x", port,
                          request.addr, request.slot, data, expected));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < LlrReadPorts; p++)
        for (int d = 0; d < LlrReadLatency; d++) reads[p][d] = '0;
    end else begin
      check_read(0, reads[0][LlrReadLatency-1], hps_tb.u_dut.llr_rd0.data_valid,
                 hps_tb.u_dut.llr_rd0.data);
      check_read(1, reads[1][LlrReadLatency-1], hps_tb.u_dut.llr_rd1.data_valid,
                 hps_tb.u_dut.llr_rd1.data);
      check_read(2, reads[2][LlrReadLatency-1], hps_tb.u_dut.llr_rd2.data_valid,
                 hps_tb.u_dut.llr_rd2.data);
      check_read(3, reads[3][LlrReadLatency-1], hps_tb.u_dut.llr_rd3.data_valid,
                 hps_tb.u_dut.llr_rd3.data);
      for (int p = 0; p < LlrReadPorts; p++) begin
        for (int d = LlrReadLatency - 1; d > 0; d--) reads[p][d] = reads[p][d-1];
        reads[p][0] = read_request(p);
      end
    end
  end

  // HPS_SRCH: decode commands carry a correct construction and bank
  always @(posedge clk)
    if (rst_n && hps_tb.u_dut.dec_cmd.valid && hps_tb.u_dut.dec_cmd.ready) check_dec_cmd();

  task automatic check_dec_cmd();
    dec_cmd_t cmd = hps_tb.u_dut.dec_cmd.cmd;
    int code;
    expect_true(cmd.bank == cmd.slot[0], "hps_srch",
                $sformatf("entry %0d of slot %0d reads bank %0d", cmd.entry, cmd.slot, cmd.bank));
    if (cmd.kind == KindUci) begin
      check_udec_cmd(cmd);
      return;
    end
    if (cmd.kind == KindPbch && !check_bdec_cmd(cmd)) return;
    code = hps_mon_cons(int'(cmd.a) + CrcW, LlrPerCce << cmd.al);
    expect_true(code >= 0 && int'(cmd.cons.n_log2) == (code >> 8) && int'(cmd.cons.mode) == (code & 3),
                "hps_srch", $sformatf("entry %0d: construction n %0d mode %0d for A %0d AL code %0d",
                                      cmd.entry, cmd.cons.n_log2, cmd.cons.mode, cmd.a, cmd.al));
    for (int p = 0; p < (1 << cmd.cons.n_log2) && p < NMax; p++)
      if (cmd.cons.info[p] != mon_bit(p / 32, p%32)) begin
        expect_true(0, "hps_srch", $sformatf("entry %0d: information set differs at u_%0d",
                                             cmd.entry, p));
        break;
      end

    // checkpoints from the active threshold table of the window's epoch
    if (hps_mon_stop(int'(cmd.slot), int'(cmd.al), int'(cmd.a) + CrcW) < 0) begin
      expect_true(0, "hps_srch", $sformatf("entry %0d: epoch of slot %0d unknown to the model",
                                           cmd.entry, cmd.slot));
      return;
    end
    for (int c = 0; c < StopPoints; c++)
      expect_true(int'(cmd.stop.threshold[c]) == hps_mon_get(c) &&
                      int'(cmd.stop.index[c]) == hps_mon_get(StopPoints + c), "hps_srch",
                  $sformatf("entry %0d (al %0d a %0d) checkpoint %0d: index %0d threshold %0d, model %0d %0d",
                            cmd.entry, 1 << cmd.al, cmd.a, c, cmd.stop.index[c],
                            cmd.stop.threshold[c], hps_mon_get(StopPoints + c), hps_mon_get(c)));
  endtask

  // A UCI block command carries the sizes, construction and scrambling of its job
  task automatic check_udec_cmd(dec_cmd_t cmd);
    int code = hps_mon_udec(int'(cmd.slot), int'(cmd.uci.llr_start), int'(cmd.uci.e),
                            int'(cmd.uci.block), int'(cmd.c_init));
    if (code == -1) begin
      expect_true(0, "hps_srch", $sformatf(
                  "entry %0d: UCI block %0d of slot %0d at LLR %0d, E_r %0d, c_init 0x%08x matches no UCI decode job",
                  cmd.entry, cmd.uci.block, cmd.slot, cmd.uci.llr_start, cmd.uci.e, cmd.c_init));
      return;
    end
    expect_true(int'(cmd.cons.n_log2) == ((code >> 8) & 'hF) && int'(cmd.cons.mode) == (code & 3) &&
                    cmd.uci.long_crc == (hps_mon_get(321) == 11),
                "hps_srch", $sformatf("entry %0d: UCI block n %0d mode %0d CRC11 %0d, model n %0d mode %0d CRC %0d",
                                      cmd.entry, cmd.cons.n_log2, cmd.cons.mode, cmd.uci.long_crc,
                                      (code >> 8) & 'hF, code & 3, hps_mon_get(321)));
    expect_true(cmd.al == '0 && cmd.cce == '0 && cmd.a == '0 && cmd.stop == '0, "hps_srch",
                $sformatf("entry %0d: UCI command with PDCCH fields set", cmd.entry));
    for (int p = 0; p < NMax; p++)
      if (cmd.cons.info[p] != mon_bit(p / 32, p % 32) || cmd.cons.pc[p] != mon_bit(32 + p / 32, p % 32))
      begin
        expect_true(0, "hps_srch", $sformatf("entry %0d: UCI information or parity-check set differs at u_%0d",
                                             cmd.entry, p));
        break;
      end
  endtask

  // A PBCH hypothesis is the PDCCH command of A 32 at AL 8 for a decode job of
  // its window whose mask names its nu. The construction and checkpoints are
  // then checked as for PDCCH.
  function automatic bit check_bdec_cmd(dec_cmd_t cmd);
    int lmax = hps_mon_bdec(int'(cmd.slot), int'(cmd.uci.llr_start), int'(cmd.c_init), int'(cmd.nu));
    expect_true(lmax != -1, "hps_srch", $sformatf(
                "entry %0d: PBCH hypothesis nu %0d of slot %0d at LLR %0d, cell %0d matches no PBCH decode job",
                cmd.entry, cmd.nu, cmd.slot, cmd.uci.llr_start, cmd.c_init));
    if (lmax == -1) return 1'b0;
    expect_true(int'(cmd.al) == PbchAlCode && int'(cmd.a) == PbchA, "hps_srch",
                $sformatf("entry %0d: PBCH hypothesis with AL code %0d and A %0d", cmd.entry, cmd.al,
                          cmd.a));
    return 1'b1;
  endfunction

  // HPS_RR: the channel LLRs written for each decode
  logic [LlrW-1:0] chbuf[CoreNum][NMax];
  logic [NMax-1:0] chbuf_written[CoreNum];

  // Writes are kept until the core takes its command, because only the
  // command's kind tells whether clear and wr_accumulate apply
  typedef struct packed {
    logic clear;
    logic en;
    logic accumulate;
    logic [LlrReadPorts-1:0] mask;
    logic [LlrReadPorts-1:0][NAddrW-1:0] addr;
    logic [LlrReadPorts-1:0][LlrW-1:0] data;
  } chbuf_write_t;
  chbuf_write_t chbuf_writes[CoreNum][$];

  task automatic collect_chbuf(int core, logic clear, logic en, logic accumulate,
                               logic [LlrReadPorts-1:0] mask,
                               logic [LlrReadPorts-1:0][NAddrW-1:0] addr,
                               logic [LlrReadPorts-1:0][LlrW-1:0] data);
    if (clear || en) chbuf_writes[core].push_back('{clear, en, accumulate, mask, addr, data});
  endtask

  // A UCI accumulate write adds in port order and saturates after every addition
  task automatic replay_chbuf(int core, kind_e kind);
    int sum;
    chbuf_write_t write;
    chbuf_written[core] = '0;
    while (chbuf_writes[core].size() != 0) begin
      write = chbuf_writes[core].pop_front();
      if (kind == KindUci && write.clear) begin
        expect_true(!write.en, "hps_rr",
                    $sformatf("core %0d: channel memory clear and write in one cycle", core));
        for (int p = 0; p < NMax; p++) chbuf[core][p] = '0;
        chbuf_written[core] = '1;
      end
      if (!write.en) continue;
      for (int i = 0; i < LlrReadPorts; i++) begin
        if (!write.mask[i]) continue;
        if (kind == KindUci && write.accumulate) begin
          sum = int'($signed(chbuf[core][write.addr[i]])) + int'($signed(write.data[i]));
          if (sum > 127) sum = 127;
          if (sum < -127) sum = -127;
          chbuf[core][write.addr[i]] = LlrW'(sum);
        end else begin
          chbuf[core][write.addr[i]] = write.data[i];
        end
        chbuf_written[core][write.addr[i]] = 1'b1;
      end
    end
  endtask

  task automatic check_rr(int core, dec_cmd_t cmd);
    int n;
    int value;
    if (cmd.kind == KindUci) begin
      check_urr(core, cmd);
      return;
    end
    if (cmd.kind == KindPbch) begin
      check_brr(core, cmd);
      return;
    end
    n = hps_mon_rate_recover(int'(cmd.slot), int'(cmd.al), int'(cmd.cce), int'(cmd.a),
                             int'(cmd.c_init));
    if (n < 0) return;
    expect_true(n == (1 << cmd.cons.n_log2), "hps_rr",
                $sformatf("core %0d entry %0d: N %0d, model %0d", core, cmd.entry,
                          1 << cmd.cons.n_log2, n));
    for (int p = 0; p < n; p++) begin
      value = hps_mon_get(p / 4);
      if (!chbuf_written[core][p] || chbuf[core][p] != value[8*(p%4)+:8]) begin
        expect_true(0, "hps_rr", $sformatf(
                    "core %0d entry %0d (al %0d cce %0d a %0d): LLR at %0d is %0d%s, model %0d",
                    core, cmd.entry, 1 << cmd.al, cmd.cce, cmd.a, p, $signed(chbuf[core][p]),
                    chbuf_written[core][p] ? "" : " (not written)", $signed(value[8*(p%4)+:8])));
        return;
      end
    end
    checks++;
  endtask

  task automatic check_urr(int core, dec_cmd_t cmd);
    int code = hps_mon_udec(int'(cmd.slot), int'(cmd.uci.llr_start), int'(cmd.uci.e),
                            int'(cmd.uci.block), int'(cmd.c_init));
    int n = 1 << ((code >> 8) & 'hF);
    int value;
    if (code < 0) return;
    for (int p = 0; p < n; p++) begin
      value = hps_mon_get(64 + p / 4);
      if (!chbuf_written[core][p] || chbuf[core][p] != value[8*(p%4)+:8]) begin
        expect_true(0, "hps_rr", $sformatf(
                    "core %0d entry %0d (UCI block %0d of udec seq %0d, E_r %0d): LLR at %0d is %0d%s, model %0d",
                    core, cmd.entry, cmd.uci.block, hps_mon_get(322), cmd.uci.e, p,
                    $signed(chbuf[core][p]), chbuf_written[core][p] ? "" : " (not written)",
                    $signed(value[8*(p%4)+:8])));
        return;
      end
    end
    checks++;
  endtask

  // A PBCH hypothesis writes its N = 512 positions as a PDCCH candidate does
  task automatic check_brr(int core, dec_cmd_t cmd);
    int value;
    int lmax = hps_mon_bdec(int'(cmd.slot), int'(cmd.uci.llr_start), int'(cmd.c_init), int'(cmd.nu));
    if (lmax < 0) return;
    expect_true((1 << cmd.cons.n_log2) == PdcchNMax, "hps_rr",
                $sformatf("core %0d entry %0d: PBCH hypothesis of N %0d", core, cmd.entry,
                          1 << cmd.cons.n_log2));
    for (int p = 0; p < int'(PdcchNMax); p++) begin
      value = hps_mon_get(p / 4);
      if (!chbuf_written[core][p] || chbuf[core][p] != value[8*(p%4)+:8]) begin
        expect_true(0, "hps_rr", $sformatf(
                    "core %0d entry %0d (PBCH nu %0d of bdec seq %0d, cell %0d): LLR at %0d is %0d%s, model %0d",
                    core, cmd.entry, cmd.nu, hps_mon_get(128), cmd.c_init, p, $signed(chbuf[core][p]),
                    chbuf_written[core][p] ? "" : " (not written)", $signed(value[8*(p%4)+:8])));
        return;
      end
    end
    checks++;
  endtask

  // HPS_SCL: every result against a decode of the same channel LLRs
  typedef struct packed {
    logic [DecIdxW-1:0] entry;
    logic generation;
    kind_e kind;
    dec_uci_t uci;
    logic [UciKW:0] k;  // K_r of a UCI block
    logic [AW-1:0] a;
    logic [NLog2W-1:0] n_log2;
    logic [NMax-1:0] info;
    logic [NMax-1:0][LlrW-1:0] llr;
    logic [SlotW-1:0] slot;
    stop_cfg_t stop;
  } decode_t;
  decode_t pending[CoreNum][$];

  task automatic start_decode(int core, dec_cmd_t cmd);
    decode_t decode;
    replay_chbuf(core, cmd.kind);
    check_rr(core, cmd);
    decode.entry = cmd.entry;
    decode.generation = cmd.generation;
    decode.kind = cmd.kind;
    decode.uci = cmd.uci;
    decode.k = '0;
    for (int p = 0; p < NMax; p++) decode.k += (UciKW + 1)'(cmd.cons.info[p]);
    decode.a = cmd.a;
    decode.n_log2 = cmd.cons.n_log2;
    decode.info = cmd.cons.info;
    decode.slot = cmd.slot;
    decode.stop = cmd.stop;
    for (int p = 0; p < NMax; p++) decode.llr[p] = chbuf[core][p];
    pending[core].push_back(decode);
  endtask

  task automatic check_result(int core, core_result_t result);
    decode_t decode;
    int k;
    int failed;
    forever begin
      if (pending[core].size() == 0) begin
        expect_true(0, "hps_scl", $sformatf("core %0d result for entry %0d without a command",
                                            core, result.entry));
        return;
      end
      decode = pending[core].pop_front();
      if (decode.entry == result.entry && decode.generation == result.generation) break;
    end
    if (decode.kind == KindUci) begin
      check_uci_result(core, decode, result);
      return;
    end
    expect_true(!result.uci_pass && result.uci_metric == '0 &&
                    result.uci_bits == '0, "hps_scl",
                $sformatf("core %0d entry %0d: %s result with UCI fields set", core, decode.entry,
                          decode.kind == KindPbch ? "PBCH" : "PDCCH"));
    k = int'(decode.a) + CrcW;
    hps_mon_clear();
    for (int w = 0; w < NMax / 4; w++)
      hps_mon_put(w, int'({decode.llr[4*w+3], decode.llr[4*w+2], decode.llr[4*w+1], decode.llr[4*w]}));
    for (int w = 0; w < 16; w++) hps_mon_put(128 + w, int'(decode.info[32*w+:32]));
    for (int c = 0; c < StopPoints; c++)
      hps_mon_put(144 + c, int'({8'd0, decode.stop.index[c], decode.stop.threshold[c]}));
    // a PBCH hypothesis is decoded with the CRC constant of no leading ones
    if ((decode.kind == KindPbch ? hps_mon_bdecode() :
         hps_mon_decode(int'(decode.a), int'(decode.n_log2))) != 0) begin
      expect_true(0, "hps_scl", $sformatf("core %0d entry %0d: command the model cannot decode",
                                          core, decode.entry));
      return;
    end
    expect_true(int'(result.cycles) == hps_mon_get(9 * ListSize), "hps_scl",
                $sformatf("core %0d entry %0d: %0d decode cycles, model %0d", core, decode.entry,
                          result.cycles, hps_mon_get(9 * ListSize)));
    for (int l = 0; l < ListSize; l++) begin
      failed = hps_mon_get(9 * l);
      expect_true(result.failed[l] == failed[0], "hps_scl",
                  $sformatf("core %0d entry %0d path %0d: failed %0d, model %0d", core,
                            decode.entry, l, result.failed[l], failed));
      if (failed != 0 || result.failed[l]) continue;
      expect_true(int'(result.metric[l]) == hps_mon_get(9 * l + 1) &&
                      int'(result.syndrome[l]) == hps_mon_get(9 * l + 2), "hps_scl",
                  $sformatf("core %0d entry %0d path %0d: metric %0d syndrome 0x%06x, model %0d 0x%06x",
                            core, decode.entry, l, result.metric[l], result.syndrome[l],
                            hps_mon_get(9 * l + 1), hps_mon_get(9 * l + 2)));
      for (int i = 0; i < k; i++)
        if (result.bits[l][i] != mon_bit(9 * l + 3 + i / 32, i % 32)) begin
          expect_true(0, "hps_scl", $sformatf("core %0d entry %0d path %0d: bit %0d differs",
                                              core, decode.entry, l, i));
          break;
        end
    end
  endtask

  task automatic check_uci_result(int core, decode_t decode, core_result_t result);
    int k = int'(decode.k);
    hps_mon_clear();
    for (int w = 0; w < NMax / 4; w++)
      hps_mon_put(w, int'({decode.llr[4*w+3], decode.llr[4*w+2], decode.llr[4*w+1], decode.llr[4*w]}));
    if (hps_mon_udecode(k, int'(decode.uci.e), decode.uci.long_crc ? 11 : 6) != 0) begin
      expect_true(0, "hps_scl", $sformatf("core %0d entry %0d: UCI block of K_r %0d E_r %0d the model cannot decode",
                                          core, decode.entry, k, decode.uci.e));
      return;
    end
    expect_true(result.failed == '0 && result.metric == '0 &&
                    result.syndrome == '0 && result.bits == '0, "hps_scl",
                $sformatf("core %0d entry %0d: UCI result with PDCCH fields set", core, decode.entry));
    expect_true(int'(result.uci_pass) == hps_mon_get(0) && int'(result.uci_metric) == hps_mon_get(1) &&
                    int'(result.cycles) == hps_mon_get(2), "hps_scl",
                $sformatf("core %0d entry %0d UCI block %0d: pass %0d metric %0d cycles %0d, model %0d %0d %0d",
                          core, decode.entry, decode.uci.block, result.uci_pass, result.uci_metric,
                          result.cycles, hps_mon_get(0), hps_mon_get(1), hps_mon_get(2)));
    for (int i = 0; i < int'(UciKMax); i++)
      if (result.uci_bits[i] != (i < k ? mon_bit(3 + i / 32, i % 32) : 1'b0)) begin
        expect_true(0, "hps_scl", $sformatf("core %0d entry %0d UCI block %0d: bit %0d differs",
                                            core, decode.entry, decode.uci.block, i));
        break;
      end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      chbuf_written = '{default: '0};
      chbuf_writes[0].delete();
      chbuf_writes[1].delete();
      pending[0].delete();
      pending[1].delete();
    end else begin
      if (hps_tb.u_dut.result0.valid && hps_tb.u_dut.result0.ready)
        check_result(0, hps_tb.u_dut.result0.result);
      if (hps_tb.u_dut.result1.valid && hps_tb.u_dut.result1.ready)
        check_result(1, hps_tb.u_dut.result1.result);
      if (hps_tb.u_dut.core_cmd0.valid && hps_tb.u_dut.core_cmd0.ready)
        start_decode(0, hps_tb.u_dut.core_cmd0.cmd);
      if (hps_tb.u_dut.core_cmd1.valid && hps_tb.u_dut.core_cmd1.ready)
        start_decode(1, hps_tb.u_dut.core_cmd1.cmd);
      collect_chbuf(0, hps_tb.u_dut.chbuf0.clear, hps_tb.u_dut.chbuf0.wr_en,
                    hps_tb.u_dut.chbuf0.wr_accumulate, hps_tb.u_dut.chbuf0.wr_mask,
                    hps_tb.u_dut.chbuf0.wr_addr, hps_tb.u_dut.chbuf0.wr_data);
      collect_chbuf(1, hps_tb.u_dut.chbuf1.clear, hps_tb.u_dut.chbuf1.wr_en,
                    hps_tb.u_dut.chbuf1.wr_accumulate, hps_tb.u_dut.chbuf1.wr_mask,
                    hps_tb.u_dut.chbuf1.wr_addr, hps_tb.u_dut.chbuf1.wr_data);
    end
  end

endmodule
