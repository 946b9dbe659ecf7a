// Bound checker of rate recovery.
module hps_rr_chk
  import hps_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hps_slot_if.sink      slot_bus,
    hps_dec_cmd_if.sink   cmd_in,
    hps_llr_rd_if.master  rd0,
    hps_llr_rd_if.master  rd1,
    hps_llr_rd_if.master  rd2,
    hps_llr_rd_if.master  rd3,
    hps_chbuf_if.writer   chbuf0,
    hps_chbuf_if.writer   chbuf1,
    hps_dec_cmd_if.source core_cmd0,
    hps_dec_cmd_if.source core_cmd1,
    hps_missing_if.source missing_out,

    // INTERNAL
    input dec_cmd_t cmd
);

  // START OF CHECKING
  // In hps_top the unit reset is a registered copy of the port reset and
  // holds no known value until the port reset has reached it. Its first two
  // values can make a one-cycle pulse, so checking starts after two reset
  // cycles in a row.
  logic reset_prev = 1'b0;
  logic reset_seen = 1'b0;
  logic checking;

  always_ff @(posedge clk) begin
    reset_prev <= !rst_n;
    if (!rst_n && reset_prev) begin
      reset_seen <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen;

  // CHANNEL MEMORY COVERAGE
  // Every position below N is written exactly once before the command is handed over.
  logic [NMax-1:0] written;
  logic [NMax-1:0] lanes;
  logic [NMax-1:0] all_positions;
  logic write;

  always_comb begin
    write = chbuf0.wr_en || chbuf1.wr_en;
    lanes = '0;
    for (int unsigned lane = 0; lane < LlrsPerWord; lane++) begin
      if (chbuf0.wr_mask[lane]) begin
        lanes[chbuf0.wr_addr[lane]] = 1'b1;
      end
    end
    all_positions = {NMax{1'b1}} >> (NMax - (1 << cmd.cons.n_log2));
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (cmd_in.valid && cmd_in.ready)) begin
      written <= '0;
    end else if (write) begin
      written <= written | lanes;
    end
  end

  // UCI WRITE ORDER
  // A UCI block clears the spare half, writes its shortened positions and then
  // accumulates, each step after the one before.
  logic uci;
  logic cleared;
  logic accumulating;
  logic clear;
  logic [NMax-1:0] plain_lanes;
  logic plain_repeat;

  assign uci = cmd.kind == KindUci;
  assign clear = chbuf0.clear || chbuf1.clear;

  always_comb begin
    plain_lanes  = '0;
    plain_repeat = 1'b0;
    for (int unsigned lane = 0; lane < LlrsPerWord; lane++) begin
      if (chbuf0.wr_mask[lane]) begin
        plain_repeat |= plain_lanes[chbuf0.wr_addr[lane]];
        plain_lanes[chbuf0.wr_addr[lane]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || (cmd_in.valid && cmd_in.ready)) begin
      cleared <= 1'b0;
      accumulating <= 1'b0;
    end else begin
      if (clear) begin
        cleared <= 1'b1;
      end
      if (write && chbuf0.wr_accumulate) begin
        accumulating <= 1'b1;
      end
    end
  end

  function automatic logic killed(input kill_t kill, input dec_cmd_t command);
    return kill.valid && kill.srch_en && kill.srch_slot == command.slot;
  endfunction

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !rd0.en && !rd1.en && !rd2.en && !rd3.en
                   && !chbuf0.wr_en && !chbuf1.wr_en && !core_cmd0.valid && !core_cmd1.valid);

  // HAND-OFF
  a_core0_held :
  assert property (@(posedge clk) disable iff (!checking)
                   core_cmd0.valid && !core_cmd0.ready && !killed(
      slot_bus.kill, core_cmd0.cmd
  ) |=> core_cmd0.valid && $stable(
      core_cmd0.cmd
  ));

  a_core1_held :
  assert property (@(posedge clk) disable iff (!checking)
                   core_cmd1.valid && !core_cmd1.ready && !killed(
      slot_bus.kill, core_cmd1.cmd
  ) |=> core_cmd1.valid && $stable(
      core_cmd1.cmd
  ));

  a_one_core :
  assert property (@(posedge clk) disable iff (!checking)
                   !(core_cmd0.valid && core_cmd1.valid) && !(chbuf0.wr_en && chbuf1.wr_en));

  a_filled_before_handoff :
  assert property (@(posedge clk) disable iff (!checking)
                   (core_cmd0.valid || core_cmd1.valid) && !uci |-> written == all_positions);

  a_no_rewrite :
  assert property (@(posedge clk) disable iff (!checking) write && !uci |-> (written & lanes) == '0
                   && (lanes & ~all_positions) == '0);

  a_whole_beats :
  assert property (@(posedge clk) disable iff (!checking)
                   write && !uci |-> chbuf0.wr_mask == '1 && chbuf1.wr_mask == '1
                   && !chbuf0.wr_accumulate && !chbuf1.wr_accumulate);

  a_pdcch_no_clear :
  assert property (@(posedge clk) disable iff (!checking) !uci |-> !clear);

  // UCI WRITES
  a_clear_alone :
  assert property (@(posedge clk) disable iff (!checking)
                   !(chbuf0.clear && (chbuf0.wr_en || chbuf1.wr_en || chbuf1.clear))
                   && !(chbuf1.clear && (chbuf0.wr_en || chbuf1.wr_en)));

  a_clear_once :
  assert property (@(posedge clk) disable iff (!checking) clear |-> !cleared);

  a_clear_first :
  assert property (@(posedge clk) disable iff (!checking) write && uci |-> cleared);

  a_plain_before_add :
  assert property (@(posedge clk) disable iff (!checking)
                   write && uci && !chbuf0.wr_accumulate |-> !accumulating && !plain_repeat);

  a_uci_in_code :
  assert property (@(posedge clk) disable iff (!checking)
                   write && uci |-> (lanes & ~all_positions) == '0);

  a_handoff_cleared :
  assert property (@(posedge clk) disable iff (!checking)
                   (core_cmd0.valid || core_cmd1.valid) && uci |-> cleared);

  // SPARE BUFFERS
  a_spare0 :
  assert property (@(posedge clk) disable iff (!checking) chbuf0.wr_en |-> chbuf0.spare_free);

  a_spare1 :
  assert property (@(posedge clk) disable iff (!checking) chbuf1.wr_en |-> chbuf1.spare_free);

  // LLR READS
  a_read_latency0 :
  assert property (@(posedge clk) disable iff (!checking) rd0.en |-> ##LlrReadLatency rd0.data_valid);

  a_read_latency1 :
  assert property (@(posedge clk) disable iff (!checking) rd1.en |-> ##LlrReadLatency rd1.data_valid);

  a_read_latency2 :
  assert property (@(posedge clk) disable iff (!checking) rd2.en |-> ##LlrReadLatency rd2.data_valid);

  a_read_latency3 :
  assert property (@(posedge clk) disable iff (!checking) rd3.en |-> ##LlrReadLatency rd3.data_valid);

  a_read_bank :
  assert property (@(posedge clk) disable iff (!checking)
                   rd0.en |-> rd0.bank == cmd.bank && (!rd1.en || rd1.bank == cmd.bank)
                   && (!rd2.en || rd2.bank == cmd.bank) && (!rd3.en || rd3.bank == cmd.bank));

  // A PDCCH candidate reads the words of its CCEs, a PBCH hypothesis the 216
  // words from word W.
  logic pbch;
  int window_low;
  int window_high;

  assign pbch = cmd.kind == KindPbch;
  assign window_low = pbch ? int'(cmd.uci.llr_start) / LlrsPerWord
      : int'(cmd.cce) * (LlrPerCce / LlrsPerWord);
  assign window_high = pbch ? window_low + PbchWords
      : (int'(cmd.cce) + int'(al_of_code(cmd.al))) * (LlrPerCce / LlrsPerWord);

  function automatic logic in_window(input logic enable, input logic [WordAddrW-1:0] word,
                                     input int low, input int high);
    return !enable || (int'(word) >= low && int'(word) < high);
  endfunction

  a_read_window :
  assert property (@(posedge clk) disable iff (!checking)
                   !uci |-> in_window(rd0.en, rd0.addr, window_low, window_high)
                   && in_window(rd1.en, rd1.addr, window_low, window_high)
                   && in_window(rd2.en, rd2.addr, window_low, window_high)
                   && in_window(rd3.en, rd3.addr, window_low, window_high));

  // Copy j of a PBCH hypothesis reads words W + 128 j on, and only copies 0 and 1 exist.
  a_pbch_copies :
  assert property (@(posedge clk) disable iff (!checking)
                   pbch |-> !rd2.en && !rd3.en
                   && (!rd1.en || int'(rd1.addr) >= window_low + PdcchNMax / LlrsPerWord));

  // A UCI block reads the words that hold bank LLRs llr_start to llr_start + e - 1.
  function automatic logic in_block(input logic [WordAddrW-1:0] word, input dec_uci_t block);
    return int'(word) >= int'(block.llr_start) / LlrsPerWord
        && int'(word) <= (int'(block.llr_start) + int'(block.e) - 1) / LlrsPerWord;
  endfunction

  a_uci_read_window :
  assert property (@(posedge clk) disable iff (!checking)
                   uci |-> (!rd0.en || in_block(rd0.addr, cmd.uci)) && (!rd1.en || in_block(
      rd1.addr, cmd.uci
  )) && !rd2.en && !rd3.en);

  // LLRS MISSING
  // The checker keeps its own flag over the words read since the command was
  // accepted. A read that lands in the accepting cycle belongs to a killed
  // command.
  logic [LlrReadPorts-1:0] arrived;
  logic [LlrReadPorts-1:0] reads;
  logic shadow_missing;
  logic handoff;

  assign arrived = {rd3.data_valid, rd2.data_valid, rd1.data_valid, rd0.data_valid};
  assign reads = {rd3.en, rd2.en, rd1.en, rd0.en};
  assign handoff = (core_cmd0.valid && core_cmd0.ready) || (core_cmd1.valid && core_cmd1.ready);

  always_ff @(posedge clk) begin
    if (!rst_n || (cmd_in.valid && cmd_in.ready)) begin
      shadow_missing <= 1'b0;
    end else if ((arrived & ~{rd3.word_valid, rd2.word_valid, rd1.word_valid, rd0.word_valid})
                 != '0) begin
      shadow_missing <= 1'b1;
    end
  end

  a_missing_reset :
  assert property (@(posedge clk) !rst_n |=> !missing_out.valid);

  a_missing_after_handoff :
  assert property (@(posedge clk) disable iff (!checking) missing_out.valid == $past(handoff));

  a_missing_entry :
  assert property (@(posedge clk) disable iff (!checking)
                   missing_out.valid |-> missing_out.entry == $past(cmd.entry)
                   && missing_out.missing == $past(shadow_missing));

  // Every read of the command has returned when it is offered
  a_reads_done :
  assert property (@(posedge clk) disable iff (!checking)
                   core_cmd0.valid || core_cmd1.valid |-> reads == '0 && $past(reads) == '0
                   && $past(reads, 2) == '0 && arrived == '0);

  // COMMANDS
  a_repeat_full_size :
  assert property (@(posedge clk) disable iff (!checking)
                   cmd_in.valid && cmd_in.ready && cmd_in.cmd.kind == KindPdcch
                   && cmd_in.cmd.cons.mode == RmRepeat
                   |-> cmd_in.cmd.cons.n_log2 == NLog2W'(PdcchNLog2Max));

  // A PBCH hypothesis is the AL 8 repetition geometry from a whole word, and
  // its cell fits the ten columns of the PBCH Gold matrices.
  a_pbch_command :
  assert property (@(posedge clk) disable iff (!checking)
                   cmd_in.valid && cmd_in.ready && cmd_in.cmd.kind == KindPbch
                   |-> cmd_in.cmd.al == al_code_t'(PbchAlCode)
                   && cmd_in.cmd.cons.mode == RmRepeat
                   && cmd_in.cmd.cons.n_log2 == NLog2W'(PdcchNLog2Max)
                   && cmd_in.cmd.uci.llr_start[1:0] == '0
                   && int'(cmd_in.cmd.uci.llr_start) + PbchE <= BankLlrs
                   && int'(cmd_in.cmd.c_init) <= PbchCellMax);

  // Generator 0 reaches block 1 by jumps of up to 4,096 steps.
  a_uci_block_start :
  assert property (@(posedge clk) disable iff (!checking)
                   cmd_in.valid && cmd_in.ready && cmd_in.cmd.kind == KindUci
                   |-> int'(cmd_in.cmd.uci.llr_start) + int'(cmd_in.cmd.uci.e) <= BankLlrs
                   && (!cmd_in.cmd.uci.block || cmd_in.cmd.uci.e <= UciEW'(4096))
                   && cmd_in.cmd.uci.e >= UciEW'(UciEMin));

endmodule
