// Load monitor of the two decoder cores, bound to their command and result interfaces.
// Testbench processes update shared counters with blocking assignments
/* verilator lint_off BLKSEQ */
// Variables start from their declared values; only the block is reset
/* verilator lint_off PROCASSINIT */
// The monitor reads only the fields it needs
/* verilator lint_off UNUSEDSIGNAL */
module hps_tb_core_mon
  import hps_pkg::*;
  import hps_tb_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input kill_t        kill,
    input logic         cmd0_valid,
    input logic         cmd0_ready,
    input dec_cmd_t     cmd0,
    input logic         result0_valid,
    input logic         result0_ready,
    input core_result_t result0,
    input logic         cmd1_valid,
    input logic         cmd1_ready,
    input dec_cmd_t     cmd1,
    input logic         result1_valid,
    input logic         result1_ready,
    input core_result_t result1
);

  // COUNTERS, read by the testbench
  int decodes[CoreNum] = '{0, 0};
  int results[CoreNum] = '{0, 0};
  longint idle[CoreNum] = '{0, 0};
  longint last_result[CoreNum] = '{-1, -1};
  int both_finish = 0;  // cycles with a new result on both cores
  int outstanding[CoreNum] = '{0, 0};  // decodes accepted and not yet finished
  bit overlap = 1'b0;  // both cores decode candidates with a CCE in common
  bit uci_busy = 1'b0;  // a core decodes a UCI block
  bit uci_pair = 1'b0;  // the cores decode the two blocks of one UCI job
  int uci_pairs = 0;  // cycles in which uci_pair rose
  bit bch_pair = 1'b0;  // both cores decode PBCH hypotheses

  // A decode waits for at most one decode ahead of it and for the walks of
  // both results, so these limits are far above any legal wait.
  localparam longint ResultWait = 20_000;  // command taken to its result
  localparam longint ReleaseWait = 5_000;  // result offered to its release
  longint taken[CoreNum][$];
  longint offered[CoreNum] = '{-1, -1};
  bit stuck_told[CoreNum] = '{1'b0, 1'b0};
  bit trace = 1'b0;

  dec_cmd_t running[CoreNum][$];
  logic held[CoreNum];  // a result was offered and not released at the last edge

  initial trace = $test$plusargs("trace_core");

  // The PDCCH fields come first in every kind, so the trace keeps its columns
  function automatic string kind_text(dec_cmd_t cmd);
    case (cmd.kind)
      KindUci:
      return $sformatf(" uci block %0d llr %0d e %0d", cmd.uci.block, cmd.uci.llr_start, cmd.uci.e);
      KindPbch: return $sformatf(" pbch nu %0d llr %0d cell %0d", cmd.nu, cmd.uci.llr_start, cmd.c_init);
      default: return "";
    endcase
  endfunction

  // A result is new in the first cycle it is offered
  function automatic bit new_result(int core);
    return (core == 0 ? result0_valid : result1_valid) === 1'b1 && !held[core];
  endfunction

  // Finds the command of a result, dropping commands that a kill flushed
  function automatic bit take_command(int core, core_result_t result, output dec_cmd_t cmd);
    while (running[core].size() != 0) begin
      cmd = running[core].pop_front();
      void'(taken[core].pop_front());
      if (cmd.entry == result.entry && cmd.generation == result.generation) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Block 1 starts E_r LLRs after block 0 and shares its slot and scrambling
  function automatic bit same_job(bit busy0, bit busy1);
    dec_cmd_t first;
    dec_cmd_t second;
    if (!busy0 || !busy1) return 1'b0;
    first = running[0][0].uci.block ? running[1][0] : running[0][0];
    second = running[0][0].uci.block ? running[0][0] : running[1][0];
    return first.kind == KindUci && second.kind == KindUci && !first.uci.block &&
        second.uci.block && first.slot == second.slot && first.c_init == second.c_init &&
        first.uci.e == second.uci.e &&
        int'(second.uci.llr_start) == int'(first.uci.llr_start) + int'(first.uci.e);
  endfunction

  function automatic void check_progress(int core, longint cycle, logic valid);
    if (valid === 1'b1 && offered[core] < 0) offered[core] = cycle;
    if (valid !== 1'b1) offered[core] = -1;
    if (stuck_told[core]) return;
    if (offered[core] >= 0 && cycle - offered[core] > ReleaseWait) begin
      hps_top_assert_fail($sformatf("core %0d: result offered since cycle %0d is not released",
                                    core, offered[core]));
      stuck_told[core] = 1'b1;
    end else if (taken[core].size() != 0 && cycle - taken[core][0] > ResultWait) begin
      hps_top_assert_fail($sformatf("core %0d: decode of entry %0d taken in cycle %0d gave no result",
                                    core, running[core][0].entry, taken[core][0]));
      stuck_told[core] = 1'b1;
    end
  endfunction

  always @(posedge clk) begin
    dec_cmd_t done[CoreNum];
    bit known[CoreNum];
    bit fresh[CoreNum];
    longint cycle;
    cycle = hps_tb.cycle;
    if (!rst_n) begin
      running[0].delete();
      running[1].delete();
      taken[0].delete();
      taken[1].delete();
      offered = '{-1, -1};
      held = '{1'b0, 1'b0};
      outstanding = '{0, 0};
      overlap = 1'b0;
      uci_busy = 1'b0;
      uci_pair = 1'b0;
      bch_pair = 1'b0;
    end else begin
      fresh[0] = new_result(0);
      fresh[1] = new_result(1);
      known = '{1'b0, 1'b0};
      if (fresh[0]) known[0] = take_command(0, result0, done[0]);
      if (fresh[1]) known[1] = take_command(1, result1, done[1]);
      for (int core = 0; core < CoreNum; core++) begin
        if (!fresh[core]) continue;
        results[core]++;
        last_result[core] = cycle;
        if (trace)
          $display("core %0d cycle %0d: result of entry %0d after %0d cycles", core, cycle,
                   core == 0 ? result0.entry : result1.entry,
                   core == 0 ? result0.cycles : result1.cycles);
      end
      if (fresh[0] && fresh[1]) begin
        both_finish++;
        if (known[0] && known[1] && done[0].slot == done[1].slot && done[0].kind == KindPdcch &&
            done[1].kind == KindPdcch)
          void'(hps_top_both_finish(
              cycle, int'(done[0].slot), int'(done[0].al), int'(done[0].cce), int'(done[0].a),
              int'(done[0].c_init), int'(done[1].al), int'(done[1].cce), int'(done[1].a),
              int'(done[1].c_init)
          ));
      end

      // a kill of a search slot flushes that slot's decodes
      if (kill.valid && kill.srch_en)
        for (int core = 0; core < CoreNum; core++)
          for (int i = running[core].size() - 1; i >= 0; i--)
            if (running[core][i].slot == kill.srch_slot) begin
              running[core].delete(i);
              taken[core].delete(i);
            end

      if (cmd0_valid && cmd0_ready) begin
        running[0].push_back(cmd0);
        taken[0].push_back(cycle);
        decodes[0]++;
        if (trace)
          $display("core 0 cycle %0d: entry %0d al %0d cce %0d a %0d%s", cycle, cmd0.entry,
                   1 << cmd0.al, cmd0.cce, cmd0.a, kind_text(cmd0));
      end
      if (cmd1_valid && cmd1_ready) begin
        running[1].push_back(cmd1);
        taken[1].push_back(cycle);
        decodes[1]++;
        if (trace)
          $display("core 1 cycle %0d: entry %0d al %0d cce %0d a %0d%s", cycle, cmd1.entry,
                   1 << cmd1.al, cmd1.cce, cmd1.a, kind_text(cmd1));
      end
      for (int core = 0; core < CoreNum; core++) begin
        outstanding[core] = running[core].size();
        if (outstanding[core] == 0) idle[core]++;
      end
      overlap = outstanding[0] != 0 && outstanding[1] != 0 && running[0][0].kind == KindPdcch &&
          running[1][0].kind == KindPdcch &&
          int'(running[0][0].cce) < int'(running[1][0].cce) + (1 << running[1][0].al) &&
          int'(running[1][0].cce) < int'(running[0][0].cce) + (1 << running[0][0].al);
      uci_busy = (outstanding[0] != 0 && running[0][0].kind == KindUci) ||
          (outstanding[1] != 0 && running[1][0].kind == KindUci);
      if (!uci_pair && same_job(outstanding[0] != 0, outstanding[1] != 0)) uci_pairs++;
      uci_pair = same_job(outstanding[0] != 0, outstanding[1] != 0);
      bch_pair = outstanding[0] != 0 && outstanding[1] != 0 && running[0][0].kind == KindPbch &&
          running[1][0].kind == KindPbch;
      check_progress(0, cycle, result0_valid);
      check_progress(1, cycle, result1_valid);
      held[0] = result0_valid === 1'b1 && result0_ready !== 1'b1;
      held[1] = result1_valid === 1'b1 && result1_ready !== 1'b1;
    end
  end

endmodule
