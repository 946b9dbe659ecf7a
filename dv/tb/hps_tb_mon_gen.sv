// Monitors of the generate chain units, each checked against its own model function.
// Testbench processes update shared counters and scoreboard state with blocking assignments
/* verilator lint_off BLKSEQ */
// Variables start from their declared values; only the block is reset
/* verilator lint_off PROCASSINIT */
// Monitors read only the fields they check
/* verilator lint_off UNUSEDSIGNAL */
module hps_tb_mon_gen
  import hps_pkg::*;
  import hps_tb_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input longint cycle
);

  // Word offsets of the results of hps_mon_uci
  localparam int UciCbits = 0;
  localparam int UciInfo = 32;
  localparam int UciPc = 64;
  localparam int UciCodeword = 96;
  localparam int UciBits = 128;
  localparam int UciSizes = 384;

  int errors = 0;
  int checks = 0;

  function automatic void expect_true(bit condition, string unit, string text);
    checks++;
    if (!condition) begin
      errors++;
      $error("%s: %s (cycle %0d)", unit, text, cycle);
    end
  endfunction

  function automatic bit descriptor_ok(gen_desc_t desc);
    int al;
    if (int'(desc.a) < AMin || int'(desc.a) > AMax || desc.al > 4) return 1'b0;
    al = 1 << desc.al;
    if (int'(desc.a) + CrcW > LlrPerCce * al) return 1'b0;
    if (int'(desc.cce) + al > CceNum) return 1'b0;
    return 1'b1;
  endfunction

  // INVALID rules of the UCI form
  function automatic bit uci_descriptor_ok(gen_desc_t desc);
    int a = int'(desc.a);
    int e = int'(desc.e);
    int blocks;
    int k;
    int n_pc;
    if (a < UciAMin || a > UciAMax) return 1'b0;
    if (e % 2 != 0 || e < UciEMin || e > UciEMax) return 1'b0;
    if (4 * int'(desc.llr_word) + e > BankLlrs) return 1'b0;
    blocks = (a >= UciASegLong || (a >= UciASegShort && e >= UciESeg)) ? 2 : 1;
    k = (blocks == 2 ? (a + 1) / 2 : a) + (a >= UciAShortCrc ? UciCrcLongW : UciCrcShortW);
    n_pc = a < UciAShortCrc ? UciPcNum : 0;
    return k + n_pc <= e / blocks;
  endfunction

  // INVALID rules of the PBCH form
  function automatic bit pbch_descriptor_ok(gen_desc_t desc);
    if (desc.pbch.lmax == LmaxReserved || int'(desc.pbch.cell_id) > PbchCellMax) return 1'b0;
    if (int'(desc.pbch.ssb) >= pbch_lmax(desc.pbch.lmax)) return 1'b0;
    if (desc.pbch.kssb && desc.pbch.lmax == Lmax64) return 1'b0;
    return 4 * int'(desc.llr_word) + PbchE <= BankLlrs;
  endfunction

  function automatic bit job_ok(gen_desc_t desc);
    case (desc.kind)
      KindUci: return uci_descriptor_ok(desc);
      KindPbch: return pbch_descriptor_ok(desc);
      default: return descriptor_ok(desc);
    endcase
  endfunction

  // PBCH PAYLOAD: a second coding of TS 38.212, 7.1.1 and 7.1.2, so that the
  // c' of hps_dci is checked before the CRC. The CRC and its interleaving
  // come from the PDCCH model with RNTI 0: with A fixed, the 24 leading ones
  // add one constant word to c', which the all-zero payload gives.
  localparam int PbchPattern[PbchA] = '{
      16, 23, 18, 17, 8, 30, 10, 6, 24, 7, 0, 5, 3, 2, 1, 4,
      9, 11, 12, 13, 14, 15, 19, 20, 21, 22, 25, 26, 27, 28, 29, 31
  };
  localparam int GoldAdvance = 1600;
  localparam int GoldMax = PbchE * PbchNuNum;

  bit gold_bits[GoldMax];

  function automatic int pbch_lmax(lmax_e code);
    return code == Lmax4 ? 4 : code == Lmax8 ? 8 : 64;
  endfunction

  function automatic int pbch_nu(pbch_gen_t pbch);
    return int'(pbch.ssb) & (pbch.lmax == Lmax4 ? 3 : 7);
  endfunction

  // c(0) to c(length - 1) of TS 38.211, 5.2.1 into gold_bits
  function automatic void gold_fill(int c_init, int length);
    bit [30:0] x1 = 31'd1;
    bit [30:0] x2 = 31'(c_init);
    for (int n = 0; n < GoldAdvance + length; n++) begin
      if (n >= GoldAdvance) gold_bits[n-GoldAdvance] = x1[0] ^ x2[0];
      x1 = {x1[3] ^ x1[0], x1[30:1]};
      x2 = {x2[3] ^ x2[2] ^ x2[1] ^ x2[0], x2[30:1]};
    end
  endfunction

  // Scrambled and interleaved payload, a'_0 at bit 31
  function automatic logic [PbchA-1:0] pbch_scrambled(pbch_gen_t pbch);
    logic payload[PbchA];
    logic interleaved[PbchA];
    bit kept[PbchA];
    logic [PbchA-1:0] word;
    int j_sfn = 0;
    int j_last = 11;
    int j_other = 14;
    int slot;
    int v;
    int period = pbch.lmax == Lmax64 ? int'(PbchM64) : int'(PbchM4);
    int j = 0;

    for (int i = 0; i < int'(PbchMibW); i++) payload[i] = pbch.mib[PbchMibW-1-i];
    for (int i = 0; i < 4; i++) payload[PbchMibW+i] = pbch.sfn4[3-i];
    payload[PbchMibW+4] = pbch.hrf;
    payload[PbchMibW+5] = pbch.lmax == Lmax64 ? pbch.ssb[5] : pbch.kssb;
    payload[PbchMibW+6] = pbch.lmax == Lmax64 ? pbch.ssb[4] : 1'b0;
    payload[PbchMibW+7] = pbch.lmax == Lmax64 ? pbch.ssb[3] : 1'b0;

    kept = '{default: 1'b0};
    for (int i = 0; i < int'(PbchA); i++) begin
      if ((i >= 1 && i <= 6) || (i >= int'(PbchMibW) && i < int'(PbchMibW) + 4)) begin
        slot = PbchPattern[j_sfn];
        j_sfn++;
      end else if (i == int'(PbchMibW) + 4) begin
        slot = PbchPattern[10];
      end else if (i > int'(PbchMibW) + 4) begin
        slot = PbchPattern[j_last];
        j_last++;
      end else begin
        slot = PbchPattern[j_other];
        j_other++;
      end
      interleaved[slot] = payload[i];
      // half-frame bit, the SFN's 3rd and 2nd LSB and the SSB index bits
      if (i == int'(PbchMibW) + 1 || i == int'(PbchMibW) + 2 || i == int'(PbchMibW) + 4 ||
          (i > int'(PbchMibW) + 4 && pbch.lmax == Lmax64))
        kept[slot] = 1'b1;
    end

    v = 2 * int'(pbch.sfn4[2]) + int'(pbch.sfn4[1]);
    gold_fill(int'(pbch.cell_id), 3 * period + int'(PbchA));
    for (int i = 0; i < int'(PbchA); i++) begin
      word[PbchA-1-i] = interleaved[i];
      if (!kept[i]) begin
        word[PbchA-1-i] ^= gold_bits[j+v*period];
        j++;
      end
    end
    return word;
  endfunction

  function automatic logic mon_bit(int word, int bit_index);
    int value = hps_mon_get(word);
    return value[bit_index];
  endfunction

  // DISPATCH, PAYLOAD ENTRIES AND UNIT REPORTS FOR THE MODEL
  always @(posedge clk)
    if (rst_n) begin
      if (hps_tb.u_dut.gen_job.valid && hps_tb.u_dut.gen_job.ready) begin
        hps_top_dispatch(0, int'(hps_tb.u_dut.gen_job.job.meta.seq), cycle);
        if (hps_tb.u_dut.gen_job.job.desc.kind == KindUci)
          hps_top_pay_entry(int'(hps_tb.u_dut.gen_job.job.meta.seq),
                            int'(hps_tb.u_dut.gen_job.job.desc.pay_entry), cycle);
      end
      if (hps_tb.u_dut.pay.release_valid)
        hps_top_pay_release(int'(hps_tb.u_dut.pay.release_entry), cycle);
    end

  bit gen_rpt_open = 1'b0;
  bit gen_rpt_told = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      gen_rpt_open <= 1'b0;
      gen_rpt_told <= 1'b0;
    end else begin
      if (hps_tb.u_dut.gen_rpt.valid && !gen_rpt_open && !gen_rpt_told) begin
        hps_top_unit_report(0, int'(hps_tb.u_dut.gen_rpt.data[11:4]),
                            int'(hps_tb.u_dut.gen_rpt.data[2:0]), cycle);
        gen_rpt_told <= 1'b1;
      end
      if (hps_tb.u_dut.gen_rpt.valid && hps_tb.u_dut.gen_rpt.ready) begin
        gen_rpt_open <= !hps_tb.u_dut.gen_rpt.last;
        if (!gen_rpt_open) gen_rpt_told <= 1'b0;
      end
    end
  end

  // HPS_DCI: c' and construction of every block of a job that still runs
  status_e dci_in_status[$];
  logic [SeqW-1:0] dci_in_seq[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      dci_in_status.delete();
      dci_in_seq.delete();
    end else begin
      if (hps_tb.u_dut.gen_job.valid && hps_tb.u_dut.gen_job.ready) begin
        dci_in_status.push_back(hps_tb.u_dut.gen_job.job.meta.status);
        dci_in_seq.push_back(hps_tb.u_dut.gen_job.job.meta.seq);
      end
      if (hps_tb.u_dut.cbits.valid && hps_tb.u_dut.cbits.ready) check_dci();
    end
  end

  task automatic check_dci();
    gen_job_t job = hps_tb.u_dut.cbits.job;
    status_e status_in = StOk;

    if (dci_in_seq.size() == 0) begin
      expect_true(0, "hps_dci", $sformatf("job seq %0d left without entering", job.meta.seq));
      return;
    end
    expect_true(dci_in_seq[0] == job.meta.seq, "hps_dci",
                $sformatf("job seq %0d left, seq %0d expected", job.meta.seq, dci_in_seq[0]));
    status_in = dci_in_status[0];
    if (hps_tb.u_dut.cbits.last) begin
      void'(dci_in_status.pop_front());
      void'(dci_in_seq.pop_front());
    end

    if (status_in == StOk && job.meta.status inside {StOk, StInvalid})
      expect_true((job.meta.status == StOk) == job_ok(job.desc), "hps_dci",
                  $sformatf("seq %0d status %s for a %s %s descriptor (a %0d e %0d w %0d al code %0d cce %0d)",
                            job.meta.seq, job.meta.status.name(),
                            job_ok(job.desc) ? "valid" : "bad", job.desc.kind.name(), job.desc.a,
                            job.desc.e, job.desc.llr_word, job.desc.al, job.desc.cce));
    if (status_in != StOk)
      expect_true(job.meta.status == status_in, "hps_dci",
                  $sformatf("seq %0d status changed from %s to %s", job.meta.seq,
                            status_in.name(), job.meta.status.name()));
    if (job.meta.status != StOk) return;
    case (job.desc.kind)
      KindUci: check_dci_uci(job);
      KindPbch: check_dci_pbch(job);
      default: check_dci_pdcch(job);
    endcase
  endtask

  task automatic check_dci_pbch(gen_job_t job);
    logic [UciKMax-1:0] cbits = hps_tb.u_dut.cbits.cbits;
    gen_cons_rsp_t cons = hps_tb.u_dut.cbits.cons;
    logic [PbchK-1:0] offset;
    logic [PbchK-1:0] expected;
    int code;

    expect_true(hps_tb.u_dut.cbits.blk == '0 && hps_tb.u_dut.cbits.block == 1'b0 &&
                    hps_tb.u_dut.cbits.last && cons.pc == '0, "hps_dci",
                $sformatf("seq %0d: PBCH job with UCI block fields or parity-check positions",
                          job.meta.seq));
    hps_mon_clear();
    void'(hps_mon_cbits(int'(PbchA), 0));
    for (int i = 0; i < int'(PbchK); i++) offset[i] = mon_bit(i / 32, i % 32);
    hps_mon_clear();
    hps_mon_put(0, int'(pbch_scrambled(job.desc.pbch)));
    void'(hps_mon_cbits(int'(PbchA), 0));
    for (int i = 0; i < int'(PbchK); i++) expected[i] = mon_bit(i / 32, i % 32) ^ offset[i];
    for (int i = 0; i < int'(UciKMax); i++)
      if (cbits[i] !== (i < int'(PbchK) ? expected[i] : 1'b0)) begin
        expect_true(0, "hps_dci", $sformatf("seq %0d: PBCH c'_%0d differs from the model", job.meta.seq,
                                            i));
        break;
      end
    checks++;

    code = hps_mon_cons(int'(PbchK), int'(PbchE));
    expect_true(code >= 0 && int'(cons.n_log2) == (code >> 8) && int'(cons.mode) == (code & 3),
                "hps_dci", $sformatf("seq %0d PBCH construction n %0d mode %0d, model 0x%0x",
                                     job.meta.seq, cons.n_log2, cons.mode, code));
    for (int p = 0; p < int'(UciNMax); p++)
      if (cons.info[p] != (p < (1 << (code >> 8)) ? mon_bit(p / 32, p % 32) : 1'b0)) begin
        expect_true(0, "hps_dci", $sformatf("seq %0d PBCH information set differs at u_%0d",
                                            job.meta.seq, p));
        break;
      end
  endtask

  task automatic check_dci_pdcch(gen_job_t job);
    logic [UciKMax-1:0] cbits = hps_tb.u_dut.cbits.cbits;
    gen_cons_rsp_t cons = hps_tb.u_dut.cbits.cons;
    int k;
    int code;
    logic [AMax+19:0] payload;

    expect_true(hps_tb.u_dut.cbits.blk == '0 && hps_tb.u_dut.cbits.block == 1'b0 &&
                    hps_tb.u_dut.cbits.last && cons.pc == '0, "hps_dci",
                $sformatf("seq %0d: PDCCH job with UCI block fields or parity-check positions",
                          job.meta.seq));
    payload = '0;
    payload[AMax-1:0] = job.desc.payload;
    hps_mon_clear();
    for (int w = 0; w < 5; w++) hps_mon_put(w, int'(payload[32*w+:32]));
    k = hps_mon_cbits(int'(job.desc.a), int'(job.desc.rnti));
    for (int i = 0; i < k; i++)
      if (cbits[i] != mon_bit(i / 32, i%32)) begin
        expect_true(0, "hps_dci", $sformatf("seq %0d c'_%0d differs from the model", job.meta.seq,
                                            i));
        break;
      end
    checks++;

    code = hps_mon_cons(k, LlrPerCce << job.desc.al);
    expect_true(code >= 0 && int'(cons.n_log2) == (code >> 8) && int'(cons.mode) == (code & 3),
                "hps_dci", $sformatf("seq %0d construction n %0d mode %0d, model 0x%0x",
                                     job.meta.seq, cons.n_log2, cons.mode, code));
    for (int p = 0; p < (1 << cons.n_log2) && p < NMax; p++)
      if (cons.info[p] != mon_bit(p / 32, p%32)) begin
        expect_true(0, "hps_dci", $sformatf("seq %0d information set differs at u_%0d",
                                            job.meta.seq, p));
        break;
      end
  endtask

  // Block sizes, c of the block and the construction against the model's coding of the job
  task automatic check_dci_uci(gen_job_t job);
    logic [UciKMax-1:0] cbits = hps_tb.u_dut.cbits.cbits;
    gen_cons_rsp_t cons = hps_tb.u_dut.cbits.cons;
    uci_blk_t blk = hps_tb.u_dut.cbits.blk;
    int block = int'(hps_tb.u_dut.cbits.block);
    int blocks;
    int k;
    string what = $sformatf("seq %0d block %0d", job.meta.seq, block);

    if (hps_mon_uci(int'(job.meta.seq), int'(job.meta.epoch), block) != 0) begin
      expect_true(0, "hps_dci", $sformatf("%s: the model cannot code the job (a %0d e %0d)", what,
                                          job.desc.a, job.desc.e));
      return;
    end
    blocks = hps_mon_get(UciSizes);
    k = hps_mon_get(UciSizes + 3);
    expect_true(hps_tb.u_dut.cbits.last == (block == blocks - 1), "hps_dci",
                $sformatf("%s of %0d: last %0d", what, blocks, hps_tb.u_dut.cbits.last));
    expect_true(blk.two_blocks == (blocks == 2) && int'(blk.filler) == hps_mon_get(UciSizes + 1) &&
                    blk.long_crc == (hps_mon_get(UciSizes + 2) == int'(UciCrcLongW)) &&
                    int'(blk.k) == k && int'(blk.e) == hps_mon_get(UciSizes + 4), "hps_dci",
                $sformatf("%s: blocks %0d filler %0d long CRC %0d K %0d E_r %0d, model C %0d filler %0d L %0d K %0d E_r %0d",
                          what, blk.two_blocks ? 2 : 1, blk.filler, blk.long_crc, blk.k, blk.e,
                          blocks, hps_mon_get(UciSizes + 1), hps_mon_get(UciSizes + 2), k,
                          hps_mon_get(UciSizes + 4)));
    for (int i = 0; i < k; i++)
      if (cbits[i] != mon_bit(UciCbits + i / 32, i % 32)) begin
        expect_true(0, "hps_dci", $sformatf("%s: c_%0d differs from the model", what, i));
        break;
      end
    for (int i = k; i < int'(UciKMax); i++)
      if (cbits[i] !== 1'b0) begin
        expect_true(0, "hps_dci", $sformatf("%s: c_%0d set above K %0d", what, i, k));
        break;
      end
    checks++;
    check_uci_cons("hps_dci", what, cons);
  endtask

  task automatic check_uci_cons(string unit, string what, gen_cons_rsp_t cons);
    int n = hps_mon_get(UciSizes + 5);
    expect_true(int'(cons.n_log2) == n && int'(cons.mode) == hps_mon_get(UciSizes + 6), unit,
                $sformatf("%s: construction n %0d mode %0d, model n %0d mode %0d", what,
                          cons.n_log2, cons.mode, n, hps_mon_get(UciSizes + 6)));
    for (int p = 0; p < int'(UciNMax); p++) begin
      logic info = p < (1 << n) ? mon_bit(UciInfo + p / 32, p % 32) : 1'b0;
      logic pc = p < (1 << n) ? mon_bit(UciPc + p / 32, p % 32) : 1'b0;
      if (cons.info[p] != info || cons.pc[p] != pc) begin
        expect_true(0, unit, $sformatf("%s: u_%0d information %0d parity check %0d, model %0d %0d",
                                       what, p, cons.info[p], cons.pc[p], info, pc));
        break;
      end
    end
  endtask

  // HPS_CONS: each client port answers in request order
  gen_cons_req_t gen_cons_req[$];
  cons_req_t srch_cons_req[$];
  bit cons_flushed[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      gen_cons_req.delete();
      srch_cons_req.delete();
      cons_flushed = '{1'b0, 1'b0};
    end else begin
      if (hps_tb.u_dut.cons_gen.flush) begin
        gen_cons_req.delete();
        cons_flushed[0] = 1'b1;
      end
      if (hps_tb.u_dut.cons_srch.flush) begin
        srch_cons_req.delete();
        cons_flushed[1] = 1'b1;
      end
      if (hps_tb.u_dut.cons_gen.rsp_valid && hps_tb.u_dut.cons_gen.rsp_ready)
        check_gen_cons(hps_tb.u_dut.cons_gen.rsp);
      if (hps_tb.u_dut.cons_srch.rsp_valid && hps_tb.u_dut.cons_srch.rsp_ready)
        check_srch_cons(hps_tb.u_dut.cons_srch.rsp);
      if (hps_tb.u_dut.cons_gen.req_valid && hps_tb.u_dut.cons_gen.req_ready)
        gen_cons_req.push_back(hps_tb.u_dut.cons_gen.req);
      if (hps_tb.u_dut.cons_srch.req_valid && hps_tb.u_dut.cons_srch.req_ready)
        srch_cons_req.push_back(hps_tb.u_dut.cons_srch.req);
    end
  end

  task automatic check_gen_cons(gen_cons_rsp_t rsp);
    if (gen_cons_req.size() == 0) begin
      if (!cons_flushed[0]) expect_true(0, "hps_cons", "generate port answered without a request");
      return;
    end
    check_cons(gen_cons_req.pop_front(), rsp, "generate");
  endtask

  task automatic check_srch_cons(cons_rsp_t rsp);
    if (srch_cons_req.size() == 0) begin
      if (!cons_flushed[1]) expect_true(0, "hps_cons", "search port answered without a request");
      return;
    end
    check_cons(srch_cons_req.pop_front(), rsp, "search");
  endtask

  // Both ports answer both kinds; a PDCCH answer has the parity-check set clear
  task automatic check_cons(cons_req_t req, cons_rsp_t rsp, string port);
    int code;
    string what = $sformatf("%s port %s K %0d E %0d", port, req.kind.name(), req.k, req.e);
    code = req.kind == KindUci ? hps_mon_ucons(int'(req.k), int'(req.e)) :
        hps_mon_cons(int'(req.k), int'(req.e));
    expect_true(code >= 0 && int'(rsp.n_log2) == (code >> 8) && int'(rsp.mode) == (code & 3),
                "hps_cons", $sformatf("%s: n %0d mode %0d, model n %0d mode %0d", what,
                                      rsp.n_log2, rsp.mode, code >> 8, code & 3));
    for (int p = 0; p < int'(UciNMax); p++) begin
      logic info = p < (1 << (code >> 8)) ? mon_bit(p / 32, p % 32) : 1'b0;
      logic pc = req.kind == KindUci && p < (1 << (code >> 8)) ? mon_bit(32 + p / 32, p % 32) : 1'b0;
      if (rsp.info[p] != info || rsp.pc[p] != pc) begin
        expect_true(0, "hps_cons", $sformatf("%s: u_%0d information %0d parity check %0d, model %0d %0d",
                                             what, p, rsp.info[p], rsp.pc[p], info, pc));
        break;
      end
    end
  endtask

  // HPS_ENC: codeword of the c' and construction seen at its input
  typedef struct packed {
    logic [SeqW-1:0] seq;
    logic [EpochW-1:0] epoch;
    status_e status;
    kind_e kind;
    logic block;
    logic last;
    uci_blk_t blk;
    logic [UciKMax-1:0] cbits;
    gen_cons_rsp_t cons;
  } enc_in_t;
  enc_in_t enc_in[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      enc_in.delete();
    end else begin
      if (hps_tb.u_dut.codeword.valid && hps_tb.u_dut.codeword.ready) check_enc();
      if (hps_tb.u_dut.cbits.valid && hps_tb.u_dut.cbits.ready)
        enc_in.push_back('{
            seq: hps_tb.u_dut.cbits.job.meta.seq,
            epoch: hps_tb.u_dut.cbits.job.meta.epoch,
            status: hps_tb.u_dut.cbits.job.meta.status,
            kind: hps_tb.u_dut.cbits.job.desc.kind,
            block: hps_tb.u_dut.cbits.block,
            last: hps_tb.u_dut.cbits.last,
            blk: hps_tb.u_dut.cbits.blk,
            cbits: hps_tb.u_dut.cbits.cbits,
            cons: hps_tb.u_dut.cbits.cons
        });
    end
  end

  task automatic check_enc();
    gen_job_t job = hps_tb.u_dut.codeword.job;
    logic [UciNMax-1:0] codeword = hps_tb.u_dut.codeword.codeword;
    enc_in_t in;
    int k;
    if (enc_in.size() == 0) begin
      expect_true(0, "hps_enc", $sformatf("job seq %0d left without entering", job.meta.seq));
      return;
    end
    in = enc_in.pop_front();
    expect_true(in.seq == job.meta.seq && in.block == hps_tb.u_dut.codeword.block &&
                    in.last == hps_tb.u_dut.codeword.last, "hps_enc",
                $sformatf("job seq %0d block %0d last %0d left, seq %0d block %0d last %0d expected",
                          job.meta.seq, hps_tb.u_dut.codeword.block, hps_tb.u_dut.codeword.last,
                          in.seq, in.block, in.last));
    if (job.meta.status != StOk || in.status != StOk) return;
    expect_true(hps_tb.u_dut.codeword.cons == in.cons && hps_tb.u_dut.codeword.blk == in.blk,
                "hps_enc", $sformatf("seq %0d construction record or block sizes changed",
                                     job.meta.seq));
    if (in.kind == KindUci) begin
      if (hps_mon_uci(int'(in.seq), int'(in.epoch), int'(in.block)) != 0) begin
        expect_true(0, "hps_enc", $sformatf("seq %0d: the model cannot code the job", in.seq));
        return;
      end
      for (int p = 0; p < (1 << hps_mon_get(UciSizes + 5)); p++)
        if (codeword[p] != mon_bit(UciCodeword + p / 32, p % 32)) begin
          expect_true(0, "hps_enc", $sformatf("seq %0d block %0d: d_%0d differs from the model",
                                              in.seq, in.block, p));
          return;
        end
      checks++;
      return;
    end
    hps_mon_clear();
    for (int w = 0; w < 16; w++) hps_mon_put(w, int'(in.cons.info[32*w+:32]));
    for (int w = 0; w < 6; w++) hps_mon_put(16 + w, int'({32'b0, in.cbits[KMax-1:0]} >> (32 * w)));
    k = hps_mon_encode(int'(in.cons.n_log2));
    for (int p = 0; p < (1 << in.cons.n_log2); p++)
      if (codeword[p] != mon_bit(p / 32, p%32)) begin
        expect_true(0, "hps_enc", $sformatf("seq %0d d_%0d differs from the model (K %0d)",
                                            job.meta.seq, p, k));
        return;
      end
    checks++;
  endtask

  // HPS_RM: scrambled bit pairs of each job, from its first codeword on
  typedef struct packed {
    logic [SeqW-1:0] seq;
    logic [EpochW-1:0] epoch;
    status_e status;
    kind_e kind;
    logic [NMax-1:0] codeword;
    logic [NLog2W-1:0] n_log2;
    rm_mode_e mode;
    al_code_t al;
    logic [CinitW-1:0] c_init;
    pbch_gen_t pbch;
  } rm_in_t;
  rm_in_t rm_in[$];
  logic [UciEMax-1:0] rm_f;
  int rm_e = 0;
  int rm_index = 0;
  bit rm_started = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rm_in.delete();
      rm_started = 1'b0;
    end else begin
      if (hps_tb.u_dut.sym.valid && hps_tb.u_dut.sym.ready) check_rm();
      if (hps_tb.u_dut.codeword.valid && hps_tb.u_dut.codeword.ready &&
          hps_tb.u_dut.codeword.block == 1'b0)
        rm_in.push_back('{
            seq: hps_tb.u_dut.codeword.job.meta.seq,
            epoch: hps_tb.u_dut.codeword.job.meta.epoch,
            status: hps_tb.u_dut.codeword.job.meta.status,
            kind: hps_tb.u_dut.codeword.job.desc.kind,
            codeword: hps_tb.u_dut.codeword.codeword[NMax-1:0],
            n_log2: hps_tb.u_dut.codeword.cons.n_log2,
            mode: hps_tb.u_dut.codeword.cons.mode,
            al: hps_tb.u_dut.codeword.job.desc.al,
            c_init: c_init_of(
                hps_tb.u_dut.codeword.job.meta.cfg.n_rnti, hps_tb.u_dut.codeword.job.meta.cfg.n_id
            ),
            pbch: hps_tb.u_dut.codeword.job.desc.pbch
        });
    end
  end

  task automatic start_rm(rm_in_t in);
    rm_started = 1'b1;
    rm_index = 0;
    rm_f = '0;
    rm_e = in.kind == KindUci ? 0 : in.kind == KindPbch ? int'(PbchE) : LlrPerCce << in.al;
    if (in.status != StOk) return;
    if (in.kind == KindUci) begin
      if (hps_mon_uci(int'(in.seq), int'(in.epoch), 0) != 0) begin
        expect_true(0, "hps_rm", $sformatf("seq %0d: the model cannot code the job", in.seq));
        return;
      end
      rm_e = hps_mon_get(UciSizes + 7);
      for (int k = 0; k < rm_e; k++) rm_f[k] = mon_bit(UciBits + k / 32, k % 32);
      return;
    end
    if (in.kind == KindPbch) begin
      start_rm_pbch(in);
      return;
    end
    hps_mon_clear();
    for (int w = 0; w < 16; w++) hps_mon_put(w, int'(in.codeword[32*w+:32]));
    rm_e = hps_mon_rate_match(int'(in.n_log2), int'(in.mode), int'(in.al), int'(in.c_init));
    for (int k = 0; k < rm_e; k++) rm_f[k] = mon_bit(k / 32, k%32);
  endtask

  // The model scrambles from c(0); the all-zero codeword gives that part,
  // which is swapped for c(864 nu) onwards.
  task automatic start_rm_pbch(rm_in_t in);
    int nu = pbch_nu(in.pbch);
    int cell_id = int'(in.pbch.cell_id);
    hps_mon_clear();
    rm_e = hps_mon_rate_match(int'(in.n_log2), int'(in.mode), int'(PbchAlCode), cell_id);
    for (int k = 0; k < rm_e; k++) rm_f[k] = mon_bit(k / 32, k % 32);
    hps_mon_clear();
    for (int w = 0; w < 16; w++) hps_mon_put(w, int'(in.codeword[32*w+:32]));
    void'(hps_mon_rate_match(int'(in.n_log2), int'(in.mode), int'(PbchAlCode), cell_id));
    gold_fill(cell_id, PbchE * (nu + 1));
    for (int k = 0; k < rm_e; k++) rm_f[k] ^= mon_bit(k / 32, k % 32) ^ gold_bits[PbchE*nu+k];
    expect_true(rm_e == int'(PbchE), "hps_rm",
                $sformatf("seq %0d: the model rate-matches a PBCH job to %0d bits", in.seq, rm_e));
  endtask

  task automatic check_rm();
    sym_beat_t beat = hps_tb.u_dut.sym.beat;
    rm_in_t in;
    if (rm_in.size() == 0) begin
      expect_true(0, "hps_rm", $sformatf("beat of seq %0d without a job", beat.job.meta.seq));
      return;
    end
    in = rm_in[0];
    expect_true(in.seq == beat.job.meta.seq, "hps_rm",
                $sformatf("beat of seq %0d, seq %0d expected", beat.job.meta.seq, in.seq));
    if (!rm_started) start_rm(in);
    if (beat.has_symbol) begin
      expect_true(in.status == StOk, "hps_rm",
                  $sformatf("seq %0d with status %s sent a symbol", in.seq, in.status.name()));
      expect_true(beat.bits == {rm_f[2*rm_index], rm_f[2*rm_index+1]}, "hps_rm",
                  $sformatf("seq %0d symbol %0d: bits %b, model %b", in.seq, rm_index, beat.bits,
                            {rm_f[2*rm_index], rm_f[2*rm_index+1]}));
      expect_true(beat.last == (rm_index == rm_e / 2 - 1) || beat.job.meta.status != StOk,
                  "hps_rm", $sformatf("seq %0d symbol %0d of %0d: last %0d", in.seq, rm_index,
                                      rm_e / 2, beat.last));
      rm_index++;
    end
    if (beat.last) begin
      void'(rm_in.pop_front());
      rm_started = 1'b0;
    end
  endtask

  // HPS_CHAN: loopback words of jobs without noise, and the range a killed job clears
  typedef struct packed {
    logic [WordAddrW-1:0] addr;
    logic [WordW-1:0] data;
  } loop_word_t;
  loop_word_t loop_expect[$];
  logic [SeqW-1:0] chan_seq;
  int chan_index = 0;
  bit chan_started = 1'b0;
  logic [1:0] chan_bits_even;

  always @(posedge clk) begin
    if (!rst_n) begin
      loop_expect.delete();
      chan_started = 1'b0;
    end else begin
      if (hps_tb.u_dut.slot_bus.slot_start) loop_expect.delete();
      if (hps_tb.u_dut.loop_wr.valid && hps_tb.u_dut.loop_wr.ready) check_loop_write();
      if (hps_tb.u_dut.loop_wr.clear_valid)
        expect_true(hps_top_clear_range(int'(hps_tb.u_dut.loop_wr.clear_first),
                                        int'(hps_tb.u_dut.loop_wr.clear_last)) != 0, "hps_chan",
                    $sformatf("valid bits cleared over words %0d..%0d, the range of no killed loopback job",
                              hps_tb.u_dut.loop_wr.clear_first, hps_tb.u_dut.loop_wr.clear_last));
      if (hps_tb.u_dut.sym.valid && hps_tb.u_dut.sym.ready) track_chan_input();
    end
  end

  function automatic logic [ChLlrW-1:0] ideal_llr(logic bit_value);
    int x = bit_value ? -QpskAmplitude : QpskAmplitude;
    return ChLlrW'(hps_mon_quantize(x, hps_top_gain()));
  endfunction

  task automatic track_chan_input();
    sym_beat_t beat = hps_tb.u_dut.sym.beat;
    int first_word;
    int symbols;
    if (!chan_started || beat.job.meta.seq != chan_seq) begin
      chan_started = 1'b1;
      chan_seq = beat.job.meta.seq;
      chan_index = 0;
    end
    case (beat.job.desc.kind)
      KindUci: begin
        first_word = int'(beat.job.desc.llr_word);
        symbols = int'(beat.job.desc.e) / 2;
      end
      KindPbch: begin
        first_word = int'(beat.job.desc.llr_word);
        symbols = int'(PbchE) / 2;
      end
      default: begin
        first_word = 27 * int'(beat.job.desc.cce);
        symbols = (LlrPerCce << beat.job.desc.al) / 2;
      end
    endcase
    if (beat.has_symbol && beat.job.meta.status == StOk && beat.job.desc.loopback &&
        beat.job.desc.noise_off) begin
      if (chan_index % 2 == 0) begin
        chan_bits_even = beat.bits;
        // A last symbol alone in its word leaves two zero LLRs
        if (chan_index == symbols - 1)
          loop_expect.push_back('{
              addr: WordAddrW'(first_word + chan_index / 2),
              data: {ChLlrW'(0), ChLlrW'(0), ideal_llr(beat.bits[0]), ideal_llr(beat.bits[1])}
          });
      end else begin
        loop_expect.push_back('{
            addr: WordAddrW'(first_word + chan_index / 2),
            data: {
              ideal_llr(beat.bits[0]),
              ideal_llr(beat.bits[1]),
              ideal_llr(chan_bits_even[0]),
              ideal_llr(chan_bits_even[1])
            }
        });
      end
    end
    if (beat.has_symbol) begin
      hps_top_chan_beat(int'(beat.job.meta.seq), chan_index, cycle);
      chan_index++;
    end
    if (beat.last) chan_started = 1'b0;
  endtask

  task automatic check_loop_write();
    logic [WordAddrW-1:0] addr = hps_tb.u_dut.loop_wr.addr;
    int found = -1;
    for (int i = 0; i < loop_expect.size(); i++)
      if (loop_expect[i].addr == addr) begin
        found = i;
        break;
      end
    if (found < 0) return;
    expect_true(hps_tb.u_dut.loop_wr.data == loop_expect[found].data, "hps_chan",
                $sformatf("loopback word %0d: 0x%06x, model 0x%06x", addr,
                          hps_tb.u_dut.loop_wr.data, loop_expect[found].data));
    loop_expect.delete(found);
  endtask

endmodule
