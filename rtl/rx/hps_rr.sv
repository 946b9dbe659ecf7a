// Rate recovery from the search bank into the spare channel buffer of a decoder core.
module hps_rr
  import hps_pkg::*;
  import hps_rom_pkg::SUBBLOCK_PATTERN;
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
    hps_dec_cmd_if.source core_cmd1
);

  localparam int unsigned Copies = LlrReadPorts;
  localparam int unsigned BeatW = NAddrW - 2;  // beat of four y positions
  localparam int unsigned WordsPerCce = LlrPerCce / LlrsPerWord;
  localparam int unsigned RangeW = EW - 1;  // beat counts up to E / 4
  localparam int unsigned SumW = LlrW + 1;
  localparam logic signed [LlrW-1:0] LlrMax = LlrW'(127);

  typedef enum logic [2:0] {
    Idle,
    Setup,
    Choose,
    Stream,
    Drain,
    Offer
  } rr_state_e;

  rr_state_e state;
  dec_cmd_t cmd;
  logic core;
  logic last_core;
  logic killed;

  assign killed = slot_bus.kill.valid && slot_bus.kill.srch_en
      && slot_bus.kill.srch_slot == cmd.slot;

  // COMMAND INTAKE
  assign cmd_in.ready = state == Idle;

  logic [WordAddrW-1:0] base_word;

  always_ff @(posedge clk) begin
    if (cmd_in.valid && cmd_in.ready) begin
      cmd <= cmd_in.cmd;
      base_word <= WordAddrW'(cmd_in.cmd.cce) * WordAddrW'(WordsPerCce);
    end
  end

  // CANDIDATE GEOMETRY
  // Beat b covers y positions 4b to 4b + 3. Copy j of a repetition reads E-domain
  // positions 4b + jN, so every copy reads whole bank words.
  logic [BeatW:0] beats;
  logic [RangeW-1:0] e_beats;
  logic [RangeW-1:0] punct_beats;
  logic [Copies-1:0][RangeW-1:0] copy_low;
  logic [Copies-1:0][RangeW-1:0] copy_high;
  logic [Copies-1:0][WordAddrW-1:0] copy_base;
  logic fill_tail;

  always_comb begin
    beats = (BeatW + 1)'(1) << (cmd.cons.n_log2 - NLog2W'(2));
    e_beats = RangeW'(e_of_al(cmd.al) >> 2);
    punct_beats = RangeW'(beats) - e_beats;
  end

  always_ff @(posedge clk) begin
    if (state == Setup) begin
      fill_tail <= cmd.cons.mode == RmShorten;
      for (int unsigned copy = 0; copy < Copies; copy++) begin
        copy_low[copy]  <= '0;
        copy_high[copy] <= '0;
        copy_base[copy] <= base_word + WordAddrW'(copy) * WordAddrW'(beats);
        if (cmd.cons.mode == RmRepeat) begin
          if (e_beats > RangeW'(copy) * RangeW'(beats)) begin
            copy_high[copy] <= e_beats - RangeW'(copy) * RangeW'(beats);
          end
        end else if (copy == 0) begin
          if (cmd.cons.mode == RmPuncture) begin
            copy_low[copy]  <= punct_beats;
            copy_high[copy] <= RangeW'(beats);
            copy_base[copy] <= base_word - WordAddrW'(punct_beats);
          end else begin
            copy_high[copy] <= e_beats;
          end
        end
      end
    end
  end

  // CONTROL
  logic [BeatW-1:0] beat;
  logic issue;
  logic last_beat;
  logic [1:0] pipe_valid;
  logic write_valid;

  assign issue = state == Stream;
  assign last_beat = (BeatW + 1)'(beat) + 1'b1 == beats;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= Idle;
      core <= 1'b0;
      last_core <= 1'b1;
      beat <= '0;
    end else begin
      case (state)
        Idle: begin
          if (cmd_in.valid && cmd_in.ready && !(slot_bus.kill.valid && slot_bus.kill.srch_en
              && slot_bus.kill.srch_slot == cmd_in.cmd.slot)) begin
            state <= Setup;
          end
        end
        Setup:   state <= Choose;
        Choose: begin
          beat <= '0;
          if (chbuf0.spare_free && (!chbuf1.spare_free || last_core)) begin
            state <= Stream;
            core <= 1'b0;
            last_core <= 1'b0;
          end else if (chbuf1.spare_free) begin
            state <= Stream;
            core <= 1'b1;
            last_core <= 1'b1;
          end
        end
        Stream: begin
          beat <= beat + 1'b1;
          if (last_beat) begin
            state <= Drain;
          end
        end
        Drain: begin
          if (pipe_valid == '0 && !write_valid) begin
            state <= Offer;
          end
        end
        Offer: begin
          if (core ? core_cmd1.ready : core_cmd0.ready) begin
            state <= Idle;
          end
        end
        default: state <= Idle;
      endcase

      if (state != Idle && killed) begin
        state <= Idle;
      end
    end
  end

  // DESCRAMBLING SEQUENCE
  logic [Copies-1:0] copy_live;
  logic [Copies-1:0][LlrsPerWord-1:0] gold;

  always_comb begin
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      copy_live[copy] = issue && RangeW'(beat) >= copy_low[copy] && RangeW'(beat) < copy_high[copy];
    end
  end

  hps_rr_gold #(
      .Copies(Copies),
      .Stride(NMax)
  ) u_gold (
      .clk    (clk),
      .load   (state == Setup),
      .c_init (cmd.c_init),
      .advance(copy_live),
      .bits   (gold)
  );

  // READ PORTS
  logic [Copies-1:0] read_en;
  logic [Copies-1:0][WordAddrW-1:0] read_addr;
  logic [Copies-1:0][WordW-1:0] read_data;

  always_comb begin
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      read_en[copy]   = copy_live[copy] && !killed;
      read_addr[copy] = copy_base[copy] + WordAddrW'(beat);
    end
  end

  assign rd0.en = read_en[0];
  assign rd0.bank = cmd.bank;
  assign rd0.addr = read_addr[0];
  assign rd1.en = read_en[1];
  assign rd1.bank = cmd.bank;
  assign rd1.addr = read_addr[1];
  assign rd2.en = read_en[2];
  assign rd2.bank = cmd.bank;
  assign rd2.addr = read_addr[2];
  assign rd3.en = read_en[3];
  assign rd3.bank = cmd.bank;
  assign rd3.addr = read_addr[3];
  assign read_data = {rd3.data, rd2.data, rd1.data, rd0.data};

  // PIPELINE, two cycles of read latency
  logic [1:0][BeatW-1:0] pipe_beat;
  logic [1:0][Copies-1:0] pipe_copy;
  logic [1:0][Copies-1:0][LlrsPerWord-1:0] pipe_gold;
  logic [1:0] pipe_fill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      pipe_valid <= {pipe_valid[0], issue} & {2{!killed}};
    end
  end

  always_ff @(posedge clk) begin
    pipe_beat <= {pipe_beat[0], beat};
    pipe_copy <= {pipe_copy[0], copy_live};
    pipe_gold <= {pipe_gold[0], gold};
    pipe_fill <= {pipe_fill[0], fill_tail && RangeW'(beat) >= copy_high[0]};
  end

  // COMBINE COPIES
  logic [Copies-1:0] data_valid;
  logic signed [Copies-1:0][LlrsPerWord-1:0][SumW-1:0] lambda;
  logic signed [LlrsPerWord-1:0][SumW-1:0] sum;
  logic [LlrsPerWord-1:0][LlrW-1:0] y_value;
  logic [LlrsPerWord-1:0][NAddrW-1:0] y_addr;

  assign data_valid = {rd3.data_valid, rd2.data_valid, rd1.data_valid, rd0.data_valid};

  always_comb begin
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      for (int unsigned lane = 0; lane < LlrsPerWord; lane++) begin
        lambda[copy][lane] = SumW'($signed(read_data[copy][lane*ChLlrW+:ChLlrW]));
        if (!(pipe_copy[1][copy] && data_valid[copy])) begin
          lambda[copy][lane] = '0;
        end else if (pipe_gold[1][copy][lane]) begin
          lambda[copy][lane] = -$signed(lambda[copy][lane]);
        end
      end
    end

    for (int unsigned lane = 0; lane < LlrsPerWord; lane++) begin
      sum[lane] = $signed(lambda[0][lane]) + $signed(lambda[1][lane]) + $signed(lambda[2][lane]) +
          $signed(lambda[3][lane]);
      if (pipe_fill[1] || $signed(sum[lane]) > $signed(SumW'(LlrMax))) begin
        y_value[lane] = LlrMax;
      end else if ($signed(sum[lane]) < -$signed(SumW'(LlrMax))) begin
        y_value[lane] = -LlrMax;
      end else begin
        y_value[lane] = sum[lane][LlrW-1:0];
      end
      y_addr[lane] = interleave({pipe_beat[1], 2'(lane)}, cmd.cons.n_log2);
    end
  end

  // SUB-BLOCK INTERLEAVER J(n)
  function automatic logic [NAddrW-1:0] interleave(input logic [NAddrW-1:0] position,
                                                   input logic [NLog2W-1:0] n_log2);
    logic [2:0] shift;
    logic [4:0] block;
    logic [NAddrW-1:0] offset_mask;
    shift = 3'(n_log2 - NLog2W'(NLog2Min));
    block = 5'(position >> shift);
    offset_mask = (NAddrW'(1) << shift) - 1'b1;
    return (NAddrW'(SUBBLOCK_PATTERN[block]) << shift) | (position & offset_mask);
  endfunction

  // CHANNEL BUFFER WRITE
  logic [LlrsPerWord-1:0][  LlrW-1:0] write_data;
  logic [LlrsPerWord-1:0][NAddrW-1:0] write_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
    end else begin
      write_valid <= pipe_valid[1] && !killed;
    end
  end

  always_ff @(posedge clk) begin
    write_data <= y_value;
    write_addr <= y_addr;
  end

  assign chbuf0.wr_en = write_valid && !core;
  assign chbuf0.wr_mask = '1;
  assign chbuf0.wr_addr = write_addr;
  assign chbuf0.wr_data = write_data;
  assign chbuf1.wr_en = write_valid && core;
  assign chbuf1.wr_mask = '1;
  assign chbuf1.wr_addr = write_addr;
  assign chbuf1.wr_data = write_data;

  // HAND-OFF
  assign core_cmd0.valid = state == Offer && !core;
  assign core_cmd0.cmd = cmd;
  assign core_cmd1.valid = state == Offer && core;
  assign core_cmd1.cmd = cmd;

endmodule
