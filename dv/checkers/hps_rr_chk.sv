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
                   core_cmd0.valid || core_cmd1.valid |-> written == all_positions);

  a_no_rewrite :
  assert property (@(posedge clk) disable iff (!checking) write |-> (written & lanes) == '0
                   && (lanes & ~all_positions) == '0);

  a_whole_beats :
  assert property (@(posedge clk) disable iff (!checking)
                   write |-> chbuf0.wr_mask == '1 && chbuf1.wr_mask == '1);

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

  a_read_window :
  assert property (@(posedge clk) disable iff (!checking)
                   rd0.en |-> int'(rd0.addr) >= int'(cmd.cce) * (LlrPerCce / LlrsPerWord)
                   && int'(rd0.addr) < (int'(cmd.cce) + int'(al_of_code(
      cmd.al
  ))) * (LlrPerCce / LlrsPerWord));

  // COMMANDS
  a_repeat_full_size :
  assert property (@(posedge clk) disable iff (!checking)
                   cmd_in.valid && cmd_in.ready && cmd_in.cmd.cons.mode == RmRepeat
                   |-> cmd_in.cmd.cons.n_log2 == NLog2W'(NLog2Max));

endmodule
