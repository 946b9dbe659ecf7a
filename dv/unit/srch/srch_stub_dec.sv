// Rate recovery and core stand-ins: the cores decode with the C model and hold their results.
module srch_stub_dec
  import hps_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input kill_t kill,
    input int rr_delay_max,
    input int core_delay_min,
    input int core_delay_max,
    input int ready_percent,
    hps_dec_cmd_if.sink dec_cmd,
    hps_core_result_if.source result0,
    hps_core_result_if.source result1,
    hps_missing_if.source missing_out,
    output int commands,
    output int results,
    output int all_failed,  // results with every path failed
    output int early_end,  // of those, results shorter than a full decode
    output int errors
);

  import "DPI-C" function int srch_cons_n_log2(
    input int k,
    input int e
  );
  import "DPI-C" function int srch_cons_mode(
    input int k,
    input int e
  );
  import "DPI-C" function int srch_cons_info(
    input int k,
    input int e,
    input int word
  );
  import "DPI-C" function int srch_decode(
    input int b,
    input int al_code,
    input int cce,
    input int a,
    input int c_init,
    input int t0,
    input int t1,
    input int t2
  );
  import "DPI-C" function int srch_res_failed(
    input int h,
    input int path
  );
  import "DPI-C" function int srch_res_metric(
    input int h,
    input int path
  );
  import "DPI-C" function int srch_res_syndrome(
    input int h,
    input int path
  );
  import "DPI-C" function int srch_res_cycles(input int h);
  import "DPI-C" function int srch_res_bits(
    input int h,
    input int path,
    input int word
  );

  import "DPI-C" function int srch_uci_find(
    input int b,
    input int llr_start,
    input int block,
    input int e_r,
    input int c_init
  );
  import "DPI-C" function int srch_uci_size(
    input int h,
    input int item
  );
  import "DPI-C" function int srch_uci_cons_word(
    input int h,
    input int pc,
    input int word
  );
  import "DPI-C" function int srch_uci_res(
    input int h,
    input int block,
    input int item
  );
  import "DPI-C" function int srch_uci_res_bits(
    input int h,
    input int block,
    input int word
  );

  import "DPI-C" function int srch_uci_missing(
    input int h,
    input int block
  );

  import "DPI-C" function int srch_bch_find(
    input int b,
    input int llr_start,
    input int c_init
  );
  import "DPI-C" function int srch_bch_decode(
    input int b,
    input int llr_start,
    input int cell_id,
    input int nu,
    input int t0,
    input int t1,
    input int t2
  );
  import "DPI-C" function int srch_bch_missing(
    input int h,
    input int nu
  );

  function automatic int bch_job_of(input dec_cmd_t cmd);
    return srch_bch_find(int'(cmd.bank), int'(cmd.uci.llr_start), int'(cmd.c_init));
  endfunction

  // A PBCH command is a PDCCH command of A 32 at AL 8 that names a job of
  // the testbench by its first LLR and cell.
  function automatic logic bch_matches(input dec_cmd_t cmd);
    if (bch_job_of(cmd) < 0) return 1'b0;
    if (cmd.al != al_code_t'(PbchAlCode) || cmd.a != AW'(PbchA) || cmd.cce != '0) return 1'b0;
    if (cmd.uci.block || cmd.uci.long_crc || cmd.uci.e != UciEW'(PbchE)) return 1'b0;
    return cons_matches(cmd);
  endfunction

  function automatic int uci_job_of(input dec_cmd_t cmd);
    return srch_uci_find(int'(cmd.bank), int'(cmd.uci.llr_start), int'(cmd.uci.block),
                         int'(cmd.uci.e), int'(cmd.c_init));
  endfunction

  // A UCI command must name a job of the testbench and carry that job's
  // block sizes and construction, with the PDCCH fields zero.
  function automatic logic uci_matches(input dec_cmd_t cmd);
    int handle;
    handle = uci_job_of(cmd);
    if (handle < 0) return 1'b0;
    if (cmd.al != '0 || cmd.cce != '0 || cmd.a != '0 || cmd.stop != '0) return 1'b0;
    if (int'(cmd.uci.long_crc) != srch_uci_size(handle, 1)) return 1'b0;
    if (int'(cmd.cons.n_log2) != srch_uci_size(handle, 2)) return 1'b0;
    if (int'(cmd.cons.mode) != srch_uci_size(handle, 3)) return 1'b0;
    for (int word = 0; word < NMax / 32; word++) begin
      if (cmd.cons.info[32*word+:32] != srch_uci_cons_word(handle, 0, word)) return 1'b0;
      if (cmd.cons.pc[32*word+:32] != srch_uci_cons_word(handle, 1, word)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic core_result_t decode_uci(input dec_cmd_t cmd);
    core_result_t result;
    int handle;
    int block;
    int k;
    result = '0;
    result.entry = cmd.entry;
    result.generation = cmd.generation;
    handle = uci_job_of(cmd);
    block = int'(cmd.uci.block);
    if (handle < 0 || srch_uci_res(handle, block, 0) < 0) begin
      $error("model decode failed for the UCI block at LLR %0d", cmd.uci.llr_start);
      return result;
    end
    k = srch_uci_size(handle, 0);
    result.uci_pass = srch_uci_res(handle, block, 0) != 0;
    result.uci_metric = PmBaseW'(srch_uci_res(handle, block, 1));
    result.cycles = CycleW'(srch_uci_res(handle, block, 2));
    for (int word = 0; word < (k + 31) / 32; word++) begin
      logic [31:0] value;
      value = srch_uci_res_bits(handle, block, word);
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        if (32 * word + bit_index < UciKMax) result.uci_bits[32*word+bit_index] = value[bit_index];
      end
    end
    return result;
  endfunction

  function automatic logic killed(input dec_cmd_t cmd);
    return kill.valid && kill.srch_en && kill.srch_slot == cmd.slot;
  endfunction

  function automatic logic cons_matches(input dec_cmd_t cmd);
    int k;
    int e;
    k = int'(cmd.a) + CrcW;
    e = int'(e_of_al(cmd.al));
    if (int'(cmd.cons.n_log2) != srch_cons_n_log2(k, e)) return 1'b0;
    if (int'(cmd.cons.mode) != srch_cons_mode(k, e)) return 1'b0;
    for (int word = 0; word < NMax / 32; word++) begin
      if (cmd.cons.info[32*word+:32] != srch_cons_info(k, e, word)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic core_result_t decode(input dec_cmd_t cmd);
    core_result_t result;
    int handle;
    if (cmd.kind == KindUci) return decode_uci(cmd);
    if (cmd.kind == KindPbch) begin
      handle = srch_bch_decode(
          int'(cmd.bank),
          int'(cmd.uci.llr_start),
          int'(cmd.c_init),
          int'(cmd.nu),
          int'(cmd.stop.threshold[0]),
          int'(cmd.stop.threshold[1]),
          int'(cmd.stop.threshold[2])
      );
    end else begin
      handle = srch_decode(
          int'(cmd.bank),
          int'(cmd.al),
          int'(cmd.cce),
          int'(cmd.a),
          int'(cmd.c_init),
          int'(cmd.stop.threshold[0]),
          int'(cmd.stop.threshold[1]),
          int'(cmd.stop.threshold[2])
      );
    end
    result = '0;
    result.entry = cmd.entry;
    result.generation = cmd.generation;
    if (handle < 0) begin
      $error("model decode failed for AL code %0d CCE %0d A %0d", cmd.al, cmd.cce, cmd.a);
      return result;
    end
    for (int path = 0; path < ListSize; path++) begin
      result.failed[path]   = srch_res_failed(handle, path) != 0;
      result.metric[path]   = PmBaseW'(srch_res_metric(handle, path));
      result.syndrome[path] = CrcW'(srch_res_syndrome(handle, path));
      for (int word = 0; word < (KMax + 31) / 32; word++) begin
        logic [31:0] value;
        value = srch_res_bits(handle, path, word);
        for (int bit_index = 0; bit_index < 32; bit_index++) begin
          if (32 * word + bit_index < KMax) begin
            result.bits[path][32*word+bit_index] = value[bit_index];
          end
        end
      end
    end
    result.cycles = CycleW'(srch_res_cycles(handle));
    return result;
  endfunction

  // RATE RECOVERY STAND-IN
  logic rr_busy;
  dec_cmd_t rr_cmd;
  int rr_countdown;

  // The LLRs-missing flag of a UCI block is the testbench's choice for its
  // job, and a PDCCH flag is random, because the controller must ignore it.
  function automatic logic missing_of(input dec_cmd_t cmd);
    int handle;
    if (cmd.kind == KindPbch) begin
      handle = bch_job_of(cmd);
      return handle >= 0 && srch_bch_missing(handle, int'(cmd.nu)) != 0;
    end
    if (cmd.kind != KindUci) return 1'($urandom_range(1));
    handle = uci_job_of(cmd);
    return handle >= 0 && srch_uci_missing(handle, int'(cmd.uci.block)) != 0;
  endfunction

  logic flag_pending;
  logic [DecIdxW-1:0] flag_entry;
  logic flag_value;

  // CORES
  logic [1:0] core_busy;
  dec_cmd_t core_cmd[2];
  int core_countdown[2];
  logic [NLog2W-1:0] result_n_log2[2];

  logic ready_roll;

  always @(posedge clk) ready_roll <= $urandom_range(99) < ready_percent;

  assign dec_cmd.ready = rst_n && !rr_busy && ready_roll;

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_busy <= 1'b0;
      core_busy <= '0;
      missing_out.valid <= 1'b0;
      flag_pending <= 1'b0;
      result0.valid <= 1'b0;
      result1.valid <= 1'b0;
      commands <= 0;
      results <= 0;
      all_failed <= 0;
      early_end <= 0;
      errors <= 0;
    end else begin
      // intake
      if (dec_cmd.valid && dec_cmd.ready) begin
        commands <= commands + 1;
        if (dec_cmd.cmd.kind == KindUci) begin
          if (dec_cmd.cmd.bank != dec_cmd.cmd.slot[0] || !uci_matches(dec_cmd.cmd)) begin
            $error("bad UCI decode command: entry %0d slot %0d block %0d LLR %0d E_r %0d",
                   dec_cmd.cmd.entry, dec_cmd.cmd.slot, dec_cmd.cmd.uci.block,
                   dec_cmd.cmd.uci.llr_start, dec_cmd.cmd.uci.e);
            errors <= errors + 1;
          end
        end else if (dec_cmd.cmd.kind == KindPbch) begin
          if (dec_cmd.cmd.bank != dec_cmd.cmd.slot[0] || !bch_matches(dec_cmd.cmd)) begin
            $error("bad PBCH decode command: entry %0d slot %0d nu %0d LLR %0d cell %0d",
                   dec_cmd.cmd.entry, dec_cmd.cmd.slot, dec_cmd.cmd.nu,
                   dec_cmd.cmd.uci.llr_start, dec_cmd.cmd.c_init);
            errors <= errors + 1;
          end
        end else if (dec_cmd.cmd.bank != dec_cmd.cmd.slot[0] || !cons_matches(
                dec_cmd.cmd
            ) || int'(dec_cmd.cmd.cce) + int'(al_of_code(
                dec_cmd.cmd.al
            )) > CceNum || int'(dec_cmd.cmd.a) + CrcW > int'(e_of_al(
                dec_cmd.cmd.al
            ))) begin
          $error("bad decode command: entry %0d slot %0d AL code %0d CCE %0d A %0d",
                 dec_cmd.cmd.entry, dec_cmd.cmd.slot, dec_cmd.cmd.al, dec_cmd.cmd.cce,
                 dec_cmd.cmd.a);
          errors <= errors + 1;
        end
        if (!killed(dec_cmd.cmd)) begin
          rr_busy <= 1'b1;
          rr_cmd <= dec_cmd.cmd;
          rr_countdown <= $urandom_range(rr_delay_max);
        end
      end

      // hand-off to a free core, with the flag one cycle after the core has
      // the command, as rate recovery gives it; entry and flag are random
      // while valid is low
      missing_out.valid <= flag_pending;
      missing_out.entry <= flag_pending ? flag_entry : DecIdxW'($urandom);
      missing_out.missing <= flag_pending ? flag_value : 1'($urandom);
      flag_pending <= 1'b0;
      if (rr_busy) begin
        if (killed(rr_cmd)) begin
          rr_busy <= 1'b0;
        end else if (rr_countdown > 0) begin
          rr_countdown <= rr_countdown - 1;
        end else begin
          int pick;
          pick = -1;
          if (!core_busy[0] && !core_busy[1]) begin
            pick = $urandom_range(1);
          end else if (!core_busy[0]) begin
            pick = 0;
          end else if (!core_busy[1]) begin
            pick = 1;
          end
          if (pick >= 0) begin
            core_busy[pick] <= 1'b1;
            core_cmd[pick] <= rr_cmd;
            flag_pending <= 1'b1;
            flag_entry <= rr_cmd.entry;
            flag_value <= missing_of(rr_cmd);
            core_countdown[pick] <= core_delay_min + $urandom_range(
                core_delay_max - core_delay_min
            );
            rr_busy <= 1'b0;
          end
        end
      end

      // decode, finish only into an empty result register
      for (int core = 0; core < 2; core++) begin
        if (core_busy[core]) begin
          if (killed(core_cmd[core])) begin
            core_busy[core] <= 1'b0;
          end else if (core_countdown[core] > 0) begin
            core_countdown[core] <= core_countdown[core] - 1;
          end else if (core == 0 && !result0.valid) begin
            result0.valid <= 1'b1;
            result0.result <= decode(core_cmd[0]);
            result_n_log2[0] <= core_cmd[0].cons.n_log2;
            core_busy[0] <= 1'b0;
          end else if (core == 1 && !result1.valid) begin
            result1.valid <= 1'b1;
            result1.result <= decode(core_cmd[1]);
            result_n_log2[1] <= core_cmd[1].cons.n_log2;
            core_busy[1] <= 1'b0;
          end
        end
      end

      // release
      if (result0.valid && result0.ready) begin
        result0.valid <= 1'b0;
      end
      if (result1.valid && result1.ready) begin
        result1.valid <= 1'b0;
      end
      results <= results + int'(result0.valid && result0.ready) + int'(result1.valid && result1.ready);
      begin
        int failed_now;
        int early_now;
        failed_now = 0;
        early_now  = 0;
        for (int core = 0; core < 2; core++) begin
          core_result_t held;
          logic released;
          logic [NLog2W-1:0] n_log2;
          held = core == 0 ? result0.result : result1.result;
          released = core == 0 ? result0.valid && result0.ready : result1.valid && result1.ready;
          n_log2 = core == 0 ? result_n_log2[0] : result_n_log2[1];
          if (released && held.failed == '1) begin
            failed_now++;
            if (int'(held.cycles) < (1 << n_log2)) early_now++;
          end
        end
        all_failed <= all_failed + failed_now;
        early_end  <= early_end + early_now;
      end
      if (result0.ready && !result0.valid || result1.ready && !result1.valid) begin
        $error("result released while not offered");
        errors <= errors + 1;
      end
    end
  end

endmodule
