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
    hps_dec_cmd_if.source core_cmd1,
    hps_missing_if.source missing_out
);

  localparam int unsigned Copies = LlrReadPorts;
  localparam int unsigned BeatW = NAddrW - 2;  // beat of four y positions
  localparam int unsigned WordsPerCce = LlrPerCce / LlrsPerWord;
  localparam int unsigned RangeW = EW - 1;  // beat counts up to E / 4
  localparam int unsigned SumW = LlrW + 1;
  localparam logic signed [LlrW-1:0] LlrMax = LlrW'(127);
  localparam int unsigned SideW = 8;  // interleaver side T, up to 128
  localparam int unsigned TriW = 7;  // binary search of a triangle side
  localparam int unsigned PosW = UciEW;  // selected-bit index
  localparam int unsigned JumpBits = 13;  // block 1 starts at most 4,096 into the sequence
  localparam int unsigned StepW = 5;

  typedef enum logic [3:0] {
    Idle,
    Setup,
    Search,
    Choose,
    Clear,
    Fill,
    Stream,
    Drain,
    Offer
  } rr_state_e;

  typedef enum logic [1:0] {
    OpNone,
    OpClear,
    OpPlain,
    OpAdd
  } write_op_e;

  rr_state_e state;
  dec_cmd_t cmd;
  logic uci;
  logic core;
  logic last_core;
  logic killed;

  assign uci = cmd.kind == KindUci;
  assign killed = slot_bus.kill.valid && slot_bus.kill.srch_en
      && slot_bus.kill.srch_slot == cmd.slot;

  // COMMAND INTAKE
  assign cmd_in.ready = state == Idle;

  logic [WordAddrW-1:0] base_word;

  // A PBCH hypothesis reads its LLRs from word W, which need not be on a CCE.
  always_ff @(posedge clk) begin
    if (cmd_in.valid && cmd_in.ready) begin
      cmd <= cmd_in.cmd;
      if (cmd_in.cmd.kind == KindPbch) begin
        base_word <= cmd_in.cmd.uci.llr_start[BankLlrW-1:2];
      end else begin
        base_word <= WordAddrW'(cmd_in.cmd.cce) * WordAddrW'(WordsPerCce);
      end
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

  // INTERLEAVER TRIANGLE
  // T is the least side with T(T+1)/2 >= E_r. The Z = T(T+1)/2 - E_r cells
  // past the end are the last of the row order. With u the least side with
  // u(u+1)/2 >= Z, row R = T - u keeps its first C_R cells and later rows
  // are empty.
  logic [StepW-1:0] step;
  logic [TriW-1:0] tri_low;  // largest side found so far below the target
  logic [TriW-1:0] tri_try;
  logic [PosW-1:0] tri_target;
  logic tri_below;
  logic [SideW-1:0] side;  // T
  logic [PosW-1:0] excess;  // Z
  logic [SideW-1:0] corner;  // u
  logic [SideW-1:0] short_row;  // R
  logic [SideW-1:0] long_cols;  // C_R, the columns with a cell in row R
  logic [3:0][PosW-1:0] row_starts;  // s(q) for rows 0 to 3
  logic [UciNAddrW:0] code_size;

  assign code_size = (UciNAddrW + 1)'(1) << cmd.cons.n_log2;

  function automatic logic [PosW:0] triangle(input logic [SideW-1:0] size);
    return (PosW + 1)'((2 * SideW)'(size) * (2 * SideW)'(size + 1'b1) >> 1);
  endfunction

  always_comb begin
    tri_target = step < StepW'(8) ? cmd.uci.e : excess;
    tri_try = tri_low | (TriW'(1) << (step < StepW'(8) ? 3'(6 - step) : 3'(15 - step)));
    tri_below = triangle(SideW'(tri_try)) < (PosW + 1)'(tri_target);
  end

  always_ff @(posedge clk) begin
    if (state == Setup) begin
      step <= '0;
      tri_low <= '0;
    end else if (state == Search) begin
      step <= step + 1'b1;
      case (step)
        5'd7: begin
          side <= SideW'(tri_low) + 1'b1;
          tri_low <= '0;
        end
        5'd8: begin
          excess <= PosW'(triangle(side) - (PosW + 1)'(cmd.uci.e));
          row_starts <= {
            PosW'(side) + PosW'({side, 1'b0}) - PosW'(3),
            PosW'({side, 1'b0}) - PosW'(1),
            PosW'(side),
            PosW'(0)
          };
        end
        5'd16: corner <= excess == '0 ? '0 : SideW'(tri_low) + 1'b1;
        5'd17: begin
          short_row <= side - corner;
          long_cols <= SideW'(triangle(corner) - (PosW + 1)'(excess));
        end
        default: begin
          if (tri_below && (step < StepW'(7) || (step >= StepW'(9) && step < StepW'(16)))) begin
            tri_low <= tri_try;
          end
        end
      endcase
    end
  end

  // CONTROL
  logic [BeatW-1:0] beat;
  logic issue;
  logic issue_uci;
  logic last_beat;
  logic [1:0] pipe_valid;
  write_op_e [1:0] uci_op;
  write_op_e write_op;
  logic [PosW:0] left;  // LLRs of the block not yet issued
  logic [UciNAddrW:0] fill_pos;

  assign issue = state == Stream && !uci;
  assign issue_uci = state == Stream && uci;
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
        Setup:   state <= uci ? Search : Choose;
        Search: begin
          if (step == StepW'(17)) begin
            state <= Choose;
          end
        end
        Choose: begin
          beat <= '0;
          if (chbuf0.spare_free && (!chbuf1.spare_free || last_core)) begin
            state <= uci ? Clear : Stream;
            core <= 1'b0;
            last_core <= 1'b0;
          end else if (chbuf1.spare_free) begin
            state <= uci ? Clear : Stream;
            core <= 1'b1;
            last_core <= 1'b1;
          end
        end
        Clear:   state <= cmd.cons.mode == RmShorten ? Fill : Stream;
        Fill: begin
          if (fill_pos + (UciNAddrW + 1)'(4) >= code_size) begin
            state <= Stream;
          end
        end
        Stream: begin
          beat <= beat + 1'b1;
          if (uci ? left <= (PosW + 1)'(LlrsPerWord) : last_beat) begin
            state <= Drain;
          end
        end
        Drain: begin
          if (pipe_valid == '0 && uci_op[0] == OpNone && uci_op[1] == OpNone
              && write_op == OpNone) begin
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

  // INTERLEAVER WALK
  // Bank order reads the triangle down each column, four cells a cycle. Inside
  // a column the lanes add the row steps d, 2d - 1 and 3d - 3 to the current
  // index, with d = T - r. At the narrow end of the triangle a cycle can reach
  // two columns ahead.
  logic [SideW-1:0] col;
  logic [SideW-1:0] rem;  // cells of the column from the current one on
  logic [PosW-1:0] pos;  // selected-bit index of the current cell
  logic [3:0][PosW-1:0] step_ahead;  // 0, d, 2d - 1, 3d - 3
  logic [PosW-1:0] step_four;  // 4d - 6
  logic [SideW-1:0] next_len;  // cells of column c + 1
  logic [SideW-1:0] after_len;  // cells of column c + 2
  logic [LlrsPerWord-1:0][PosW-1:0] lane_pos;
  logic [LlrsPerWord-1:0] lane_live;

  function automatic logic [SideW-1:0] col_length(input logic [SideW-1:0] column);
    if (column < long_cols) return short_row + 1'b1;
    if (column < corner) return short_row;
    return side - column;
  endfunction

  // row q of a column starts q T - q (q - 1) / 2 cells after its top
  function automatic logic [PosW-1:0] row_start(input logic [1:0] row);
    return row_starts[row];
  endfunction

  function automatic logic [4:0][PosW-1:0] steps_from(input logic [1:0] row);
    logic [PosW-1:0] d;
    d = PosW'(side) - PosW'(row);
    return {(d << 2) - PosW'(6), d + (d << 1) - PosW'(3), (d << 1) - PosW'(1), d, PosW'(0)};
  endfunction

  logic [SideW-1:0] spill;  // cells of the cycle past the current column
  logic to_next;
  logic [1:0] entry_row;
  logic [SideW-1:0] entry_col;
  logic [SideW-1:0] entry_len;
  logic [4:0][PosW-1:0] entry_steps;

  always_comb begin
    spill = SideW'(LlrsPerWord) - rem;
    to_next = spill < next_len;
    entry_row = to_next ? spill[1:0] : 2'(spill - next_len);
    entry_col = col + (to_next ? SideW'(1) : SideW'(2));
    entry_len = to_next ? next_len : after_len;
    entry_steps = steps_from(entry_row);

    for (int unsigned lane = 0; lane < LlrsPerWord; lane++) begin
      lane_live[lane] = (PosW + 1)'(lane) < left;
      if (SideW'(lane) < rem) begin
        lane_pos[lane] = pos + step_ahead[lane];
      end else if (SideW'(lane) - rem < next_len) begin
        lane_pos[lane] = PosW'(col + SideW'(1)) + row_start(2'(SideW'(lane) - rem));
      end else begin
        lane_pos[lane] = PosW'(col + SideW'(2)) + row_start(2'(SideW'(lane) - rem - next_len));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == Clear) begin
      col <= '0;
      rem <= col_length('0);
      next_len <= col_length(SideW'(1));
      after_len <= col_length(SideW'(2));
      pos <= '0;
      {step_four, step_ahead} <= steps_from(2'd0);
      left <= (PosW + 1)'(cmd.uci.e);
    end else if (issue_uci) begin
      left <= left - (PosW + 1)'(LlrsPerWord);
      if (rem > SideW'(LlrsPerWord)) begin
        rem <= rem - SideW'(LlrsPerWord);
        pos <= pos + step_four;
        step_ahead <= {
          step_ahead[3] - PosW'(12), step_ahead[2] - PosW'(8), step_ahead[1] - PosW'(4), PosW'(0)
        };
        step_four <= step_four - PosW'(16);
      end else begin
        col <= entry_col;
        rem <= entry_len - SideW'(entry_row);
        next_len <= to_next ? after_len : col_length(col + SideW'(3));
        after_len <= col_length(col + (to_next ? SideW'(3) : SideW'(4)));
        pos <= PosW'(entry_col) + row_start(entry_row);
        {step_four, step_ahead} <= entry_steps;
      end
    end
  end

  // SHORTENED POSITIONS
  always_ff @(posedge clk) begin
    if (state == Clear) begin
      fill_pos <= (UciNAddrW + 1)'(cmd.uci.e);
    end else if (state == Fill) begin
      fill_pos <= fill_pos + (UciNAddrW + 1)'(4);
    end
  end

  // DESCRAMBLING SEQUENCE
  logic [Copies-1:0] copy_live;
  logic [Copies-1:0] gold_advance;
  logic [Copies-1:0][LlrsPerWord-1:0] gold;
  logic gold_jump;

  always_comb begin
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      copy_live[copy] = issue && RangeW'(beat) >= copy_low[copy] && RangeW'(beat) < copy_high[copy];
    end
    gold_advance = copy_live | Copies'(issue_uci);
    gold_jump = state == Search && step < StepW'(JumpBits) && cmd.uci.block && cmd.uci.e[step[3:0]];
  end

  hps_rr_gold #(
      .Copies  (Copies),
      .Stride  (PdcchNMax),
      .JumpBits(JumpBits)
  ) u_gold (
      .clk     (clk),
      .load    (state == Setup),
      .c_init  (cmd.c_init),
      .pbch    (cmd.kind == KindPbch),
      .nu      (cmd.nu),
      .jump    (gold_jump),
      .jump_bit(step[3:0]),
      .advance (gold_advance),
      .bits    (gold)
  );

  // READ PORTS
  // A UCI block can start inside a word and reads two neighbouring words a
  // cycle on ports 0 and 1. The second word is read only when a live LLR is
  // in it, to avoid a read past the bank's last LLR.
  logic [1:0] word_offset;
  logic [WordAddrW-1:0] uci_word;
  logic [Copies-1:0] read_en;
  logic [Copies-1:0][WordAddrW-1:0] read_addr;
  logic [Copies-1:0][WordW-1:0] read_data;

  assign word_offset = cmd.uci.llr_start[1:0];

  always_ff @(posedge clk) begin
    if (state == Clear) begin
      uci_word <= cmd.uci.llr_start[BankLlrW-1:2];
    end else if (issue_uci) begin
      uci_word <= uci_word + 1'b1;
    end
  end

  always_comb begin
    for (int unsigned copy = 0; copy < Copies; copy++) begin
      read_en[copy]   = copy_live[copy] && !killed;
      read_addr[copy] = copy_base[copy] + WordAddrW'(beat);
    end
    if (issue_uci) begin
      read_en[0] = !killed;
      read_addr[0] = uci_word;
      read_en[1]   = !killed && word_offset != '0
          && left > (PosW + 1)'(LlrsPerWord - int'(word_offset));
      read_addr[1] = uci_word + 1'b1;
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

  // UCI PIPELINE
  // Stage 1 holds selected-bit indices, stage 2 circular-buffer positions.
  // The clear and the shortened positions travel the same stages to keep the
  // memory's writes in issue order.
  write_op_e uci_issue_op;
  logic [LlrsPerWord-1:0] uci_issue_mask;
  logic [LlrsPerWord-1:0][PosW-1:0] uci_issue_pos;
  logic [1:0][LlrsPerWord-1:0] uci_mask;
  logic [LlrsPerWord-1:0][PosW-1:0] uci_pos;
  logic [LlrsPerWord-1:0][NAddrW-1:0] uci_y;
  logic [LlrsPerWord-1:0][NAddrW-1:0] uci_y_next;
  logic [1:0][LlrsPerWord-1:0] uci_gold;
  logic [UciNAddrW:0] punct_offset;

  assign punct_offset = code_size - (UciNAddrW + 1)'(cmd.uci.e);

  always_comb begin
    uci_issue_op   = OpNone;
    uci_issue_mask = '0;
    uci_issue_pos  = lane_pos;
    case (state)
      Clear:   uci_issue_op = OpClear;
      Fill: begin
        uci_issue_op = OpPlain;
        for (int unsigned lane = 0; lane < LlrsPerWord; lane++) begin
          uci_issue_pos[lane]  = PosW'(fill_pos + (UciNAddrW + 1)'(lane));
          uci_issue_mask[lane] = fill_pos + (UciNAddrW + 1)'(lane) < code_size;
        end
      end
      Stream: begin
        if (uci) begin
          uci_issue_op   = OpAdd;
          uci_issue_mask = lane_live;
        end
      end
      default: ;
    endcase

    for (int unsigned lane = 0; lane < LlrsPerWord; lane++) begin
      if (uci_op[0] != OpAdd) begin
        uci_y_next[lane] = NAddrW'(uci_pos[lane]);
      end else if (cmd.cons.mode == RmRepeat) begin
        uci_y_next[lane] = NAddrW'(uci_pos[lane] & PosW'(code_size - 1'b1));
      end else if (cmd.cons.mode == RmPuncture) begin
        uci_y_next[lane] = NAddrW'(uci_pos[lane] + PosW'(punct_offset));
      end else begin
        uci_y_next[lane] = NAddrW'(uci_pos[lane]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || killed) begin
      uci_op <= {OpNone, OpNone};
    end else begin
      uci_op <= {uci_op[0], uci_issue_op};
    end
  end

  always_ff @(posedge clk) begin
    uci_mask <= {uci_mask[0], uci_issue_mask};
    uci_pos  <= uci_issue_pos;
    uci_y    <= uci_y_next;
    uci_gold <= {uci_gold[0], gold[0]};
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

  // UCI LLRS
  // Lane j of a cycle is LLR j of the eight in the two words read, counted
  // from the block's offset in its first word.
  logic [2*WordW-1:0] word_pair;
  logic [LlrsPerWord-1:0][LlrW-1:0] uci_value;
  logic [LlrsPerWord-1:0][NAddrW-1:0] uci_addr;

  always_comb begin
    word_pair = {
      data_valid[1] ? read_data[1] : WordW'(0), data_valid[0] ? read_data[0] : WordW'(0)
    };
    for (int unsigned lane = 0; lane < LlrsPerWord; lane++) begin
      uci_value[lane] = LlrW'($signed(word_pair[(int'(word_offset)+lane)*ChLlrW+:ChLlrW]));
      if (uci_gold[1][lane]) begin
        uci_value[lane] = -uci_value[lane];
      end
      if (uci_op[1] == OpPlain) begin
        uci_value[lane] = LlrMax;
      end
      uci_addr[lane] = interleave(uci_y[lane], cmd.cons.n_log2);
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
  logic [LlrsPerWord-1:0] write_mask;
  logic [LlrsPerWord-1:0][LlrW-1:0] write_data;
  logic [LlrsPerWord-1:0][NAddrW-1:0] write_addr;
  logic write_en;

  always_ff @(posedge clk) begin
    if (!rst_n || killed) begin
      write_op <= OpNone;
    end else if (uci) begin
      write_op <= uci_op[1];
    end else begin
      write_op <= pipe_valid[1] ? OpPlain : OpNone;
    end
  end

  always_ff @(posedge clk) begin
    if (uci) begin
      write_mask <= uci_mask[1];
      write_data <= uci_value;
      write_addr <= uci_addr;
    end else begin
      write_mask <= '1;
      write_data <= y_value;
      write_addr <= y_addr;
    end
  end

  assign write_en = write_op == OpPlain || write_op == OpAdd;

  assign chbuf0.clear = write_op == OpClear && !core;
  assign chbuf0.wr_en = write_en && !core;
  assign chbuf0.wr_accumulate = write_op == OpAdd;
  assign chbuf0.wr_mask = write_mask;
  assign chbuf0.wr_addr = write_addr;
  assign chbuf0.wr_data = write_data;
  assign chbuf1.clear = write_op == OpClear && core;
  assign chbuf1.wr_en = write_en && core;
  assign chbuf1.wr_accumulate = write_op == OpAdd;
  assign chbuf1.wr_mask = write_mask;
  assign chbuf1.wr_addr = write_addr;
  assign chbuf1.wr_data = write_data;

  // HAND-OFF
  assign core_cmd0.valid = state == Offer && !core;
  assign core_cmd0.cmd = cmd;
  assign core_cmd1.valid = state == Offer && core;
  assign core_cmd1.cmd = cmd;

  // MISSING WORDS
  // A running OR of the words not valid among those read for the command. The
  // last word arrives before the drain ends, so the flag is complete in the
  // offer state. A read left in flight by a kill lands before the next
  // command's setup clears the flag.
  logic [Copies-1:0] word_missing;
  logic any_missing;
  logic handoff;

  assign word_missing = data_valid
      & ~{rd3.word_valid, rd2.word_valid, rd1.word_valid, rd0.word_valid};
  assign handoff = (core_cmd0.valid && core_cmd0.ready) || (core_cmd1.valid && core_cmd1.ready);

  always_ff @(posedge clk) begin
    if (!rst_n || state == Setup) begin
      any_missing <= 1'b0;
    end else if (word_missing != '0) begin
      any_missing <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      missing_out.valid <= 1'b0;
    end else begin
      missing_out.valid <= handoff;
    end
  end

  always_ff @(posedge clk) begin
    if (handoff) begin
      missing_out.entry   <= cmd.entry;
      missing_out.missing <= any_missing;
    end
  end

endmodule
