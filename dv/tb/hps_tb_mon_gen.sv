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

  function automatic logic mon_bit(int word, int bit_index);
    int value = hps_mon_get(word);
    return value[bit_index];
  endfunction

  // DISPATCH AND UNIT REPORTS FOR THE MODEL
  always @(posedge clk)
    if (rst_n && hps_tb.u_dut.gen_job.valid && hps_tb.u_dut.gen_job.ready)
      hps_top_dispatch(0, int'(hps_tb.u_dut.gen_job.job.meta.seq), cycle);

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

  // HPS_DCI: c' and construction of every job that still runs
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
    logic [KMax-1:0] cbits = hps_tb.u_dut.cbits.cbits;
    cons_rsp_t cons = hps_tb.u_dut.cbits.cons;
    status_e status_in = StOk;
    int k;
    int code;
    logic [AMax+19:0] payload;

    if (dci_in_seq.size() == 0) begin
      expect_true(0, "hps_dci", $sformatf("job seq %0d left without entering", job.meta.seq));
      return;
    end
    expect_true(dci_in_seq[0] == job.meta.seq, "hps_dci",
                $sformatf("job seq %0d left, seq %0d expected", job.meta.seq, dci_in_seq[0]));
    status_in = dci_in_status.pop_front();
    void'(dci_in_seq.pop_front());

    if (status_in == StOk && job.meta.status inside {StOk, StInvalid})
      expect_true((job.meta.status == StOk) == descriptor_ok(job.desc), "hps_dci",
                  $sformatf("seq %0d status %s for a %s descriptor (a %0d al code %0d cce %0d)",
                            job.meta.seq, job.meta.status.name(),
                            descriptor_ok(job.desc) ? "valid" : "bad", job.desc.a, job.desc.al,
                            job.desc.cce));
    if (status_in != StOk)
      expect_true(job.meta.status == status_in, "hps_dci",
                  $sformatf("seq %0d status changed from %s to %s", job.meta.seq,
                            status_in.name(), job.meta.status.name()));
    if (job.meta.status != StOk) return;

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

  // HPS_CONS: each client port answers in request order
  cons_req_t cons_req[2][$];
  bit cons_flushed[2];

  always @(posedge clk) begin
    if (!rst_n) begin
      cons_req[0].delete();
      cons_req[1].delete();
      cons_flushed = '{1'b0, 1'b0};
    end else begin
      if (hps_tb.u_dut.cons_gen.flush) begin
        cons_req[0].delete();
        cons_flushed[0] = 1'b1;
      end
      if (hps_tb.u_dut.cons_srch.flush) begin
        cons_req[1].delete();
        cons_flushed[1] = 1'b1;
      end
      if (hps_tb.u_dut.cons_gen.rsp_valid && hps_tb.u_dut.cons_gen.rsp_ready)
        check_cons(0, hps_tb.u_dut.cons_gen.rsp);
      if (hps_tb.u_dut.cons_srch.rsp_valid && hps_tb.u_dut.cons_srch.rsp_ready)
        check_cons(1, hps_tb.u_dut.cons_srch.rsp);
      if (hps_tb.u_dut.cons_gen.req_valid && hps_tb.u_dut.cons_gen.req_ready)
        cons_req[0].push_back(hps_tb.u_dut.cons_gen.req);
      if (hps_tb.u_dut.cons_srch.req_valid && hps_tb.u_dut.cons_srch.req_ready)
        cons_req[1].push_back(hps_tb.u_dut.cons_srch.req);
    end
  end

  task automatic check_cons(int port, cons_rsp_t rsp);
    cons_req_t req;
    int code;
    string name = port == 0 ? "generate" : "search";
    if (cons_req[port].size() == 0) begin
      if (!cons_flushed[port])
        expect_true(0, "hps_cons", $sformatf("%s port answered without a request", name));
      return;
    end
    req = cons_req[port].pop_front();
    code = hps_mon_cons(int'(req.k), int'(req.e));
    expect_true(code >= 0 && int'(rsp.n_log2) == (code >> 8) && int'(rsp.mode) == (code & 3),
                "hps_cons", $sformatf("%s port K %0d E %0d: n %0d mode %0d, model n %0d mode %0d",
                                      name, req.k, req.e, rsp.n_log2, rsp.mode, code >> 8,
                                      code & 3));
    for (int p = 0; p < NMax; p++)
      if (rsp.info[p] != (p < (1 << (code >> 8)) ? mon_bit(p / 32, p%32) : 1'b0)) begin
        expect_true(0, "hps_cons", $sformatf("%s port K %0d E %0d: information set differs at u_%0d",
                                             name, req.k, req.e, p));
        break;
      end
  endtask

  // HPS_ENC: codeword of the c' and construction seen at its input
  typedef struct packed {
    logic [SeqW-1:0] seq;
    status_e status;
    logic [KMax-1:0] cbits;
    cons_rsp_t cons;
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
            status: hps_tb.u_dut.cbits.job.meta.status,
            cbits: hps_tb.u_dut.cbits.cbits,
            cons: hps_tb.u_dut.cbits.cons
        });
    end
  end

  task automatic check_enc();
    gen_job_t job = hps_tb.u_dut.codeword.job;
    logic [NMax-1:0] codeword = hps_tb.u_dut.codeword.codeword;
    enc_in_t in;
    int k;
    if (enc_in.size() == 0) begin
      expect_true(0, "hps_enc", $sformatf("job seq %0d left without entering", job.meta.seq));
      return;
    end
    in = enc_in.pop_front();
    expect_true(in.seq == job.meta.seq, "hps_enc",
                $sformatf("job seq %0d left, seq %0d expected", job.meta.seq, in.seq));
    if (job.meta.status != StOk || in.status != StOk) return;
    expect_true(hps_tb.u_dut.codeword.cons == in.cons, "hps_enc",
                $sformatf("seq %0d construction record changed", job.meta.seq));
    hps_mon_clear();
    for (int w = 0; w < 16; w++) hps_mon_put(w, int'(in.cons.info[32*w+:32]));
    for (int w = 0; w < 6; w++) hps_mon_put(16 + w, int'({32'b0, in.cbits} >> (32 * w)));
    k = hps_mon_encode(int'(in.cons.n_log2));
    for (int p = 0; p < (1 << in.cons.n_log2); p++)
      if (codeword[p] != mon_bit(p / 32, p%32)) begin
        expect_true(0, "hps_enc", $sformatf("seq %0d d_%0d differs from the model (K %0d)",
                                            job.meta.seq, p, k));
        return;
      end
    checks++;
  endtask

  // HPS_RM: scrambled bit pairs of the codeword seen at its input
  typedef struct packed {
    logic [SeqW-1:0] seq;
    status_e status;
    logic [NMax-1:0] codeword;
    cons_rsp_t cons;
    al_code_t al;
    logic [CinitW-1:0] c_init;
  } rm_in_t;
  rm_in_t rm_in[$];
  logic [EMax-1:0] rm_f;
  int rm_index = 0;
  bit rm_started = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      rm_in.delete();
      rm_started = 1'b0;
    end else begin
      if (hps_tb.u_dut.sym.valid && hps_tb.u_dut.sym.ready) check_rm();
      if (hps_tb.u_dut.codeword.valid && hps_tb.u_dut.codeword.ready)
        rm_in.push_back('{
            seq: hps_tb.u_dut.codeword.job.meta.seq,
            status: hps_tb.u_dut.codeword.job.meta.status,
            codeword: hps_tb.u_dut.codeword.codeword,
            cons: hps_tb.u_dut.codeword.cons,
            al: hps_tb.u_dut.codeword.job.desc.al,
            c_init: c_init_of(
                hps_tb.u_dut.codeword.job.meta.cfg.n_rnti, hps_tb.u_dut.codeword.job.meta.cfg.n_id
            )
        });
    end
  end

  task automatic check_rm();
    sym_beat_t beat = hps_tb.u_dut.sym.beat;
    rm_in_t in;
    int e;
    if (rm_in.size() == 0) begin
      expect_true(0, "hps_rm", $sformatf("beat of seq %0d without a job", beat.job.meta.seq));
      return;
    end
    in = rm_in[0];
    expect_true(in.seq == beat.job.meta.seq, "hps_rm",
                $sformatf("beat of seq %0d, seq %0d expected", beat.job.meta.seq, in.seq));
    if (!rm_started) begin
      rm_started = 1'b1;
      rm_index = 0;
      rm_f = '0;
      if (in.status == StOk) begin
        hps_mon_clear();
        for (int w = 0; w < 16; w++) hps_mon_put(w, int'(in.codeword[32*w+:32]));
        e = hps_mon_rate_match(int'(in.cons.n_log2), int'(in.cons.mode), int'(in.al),
                               int'(in.c_init));
        for (int k = 0; k < e; k++) rm_f[k] = mon_bit(k / 32, k%32);
      end
    end
    if (beat.has_symbol) begin
      e = LlrPerCce << in.al;
      expect_true(in.status == StOk, "hps_rm",
                  $sformatf("seq %0d with status %s sent a symbol", in.seq, in.status.name()));
      expect_true(beat.bits == {rm_f[2*rm_index], rm_f[2*rm_index+1]}, "hps_rm",
                  $sformatf("seq %0d symbol %0d: bits %b, model %b", in.seq, rm_index, beat.bits,
                            {rm_f[2*rm_index], rm_f[2*rm_index+1]}));
      expect_true(beat.last == (rm_index == e / 2 - 1) || beat.job.meta.status != StOk, "hps_rm",
                  $sformatf("seq %0d symbol %0d: last %0d", in.seq, rm_index, beat.last));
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
        expect_true(hps_tb.u_dut.loop_wr.clear_first % 27 == 0 &&
                        (hps_tb.u_dut.loop_wr.clear_last - hps_tb.u_dut.loop_wr.clear_first + 1) inside
                        {27, 54, 108, 216, 432}, "hps_chan",
                    $sformatf("valid bits cleared over words %0d..%0d, not a CCE range",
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
    if (!chan_started || beat.job.meta.seq != chan_seq) begin
      chan_started = 1'b1;
      chan_seq = beat.job.meta.seq;
      chan_index = 0;
    end
    if (beat.has_symbol && beat.job.meta.status == StOk && beat.job.desc.loopback &&
        beat.job.desc.noise_off) begin
      if (chan_index % 2 == 0) begin
        chan_bits_even = beat.bits;
      end else begin
        loop_expect.push_back('{
            addr: WordAddrW'(27 * int'(beat.job.desc.cce) + chan_index / 2),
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
