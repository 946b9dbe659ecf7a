// Double-buffered channel LLR memory of a decoder core, in banked flop arrays.
module hps_scl_chmem
  import hps_pkg::*;
  import hps_scl_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    // WRITE INTO THE SPARE HALF
    input  logic                                    wr_half,
    input  logic                                    clear,
    input  logic                                    wr_en,
    input  logic                                    wr_accumulate,
    input  logic     [LlrReadPorts-1:0]             wr_mask,
    input  logic     [LlrReadPorts-1:0][NAddrW-1:0] wr_addr,
    input  logic     [LlrReadPorts-1:0][  LlrW-1:0] wr_data,
    // TWO ROWS OF THE ACTIVE HALF
    input  logic                                    rd_half,
    // Only the valid flag, source, stage and row of a step are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  step_t                                   step_read,
    /* verilator lint_on UNUSEDSIGNAL */
    output llr_row_t                                rd_data_a,
    output llr_row_t                                rd_data_b
);

  localparam int unsigned PortNum = LlrReadPorts;
  localparam int unsigned HalfBanks = 2;
  localparam int unsigned BankRows = RowNum / HalfBanks;
  localparam int unsigned BankRowW = $clog2(BankRows);
  localparam int unsigned SumW = LlrW + $clog2(PortNum);  // four LLRs added
  localparam int unsigned WideW = SumW + 1;

  // A write of one port is the map x -> clamp(x + shift, low, high). An
  // accumulate is (d, -127, 127), a plain write (0, d, d) and an idle port
  // (0, -128, 127), which leaves every 8-bit value as it is. Maps compose into
  // a map of the same form without knowing x, so the ports of one cycle that
  // name one position fold into a single write before the memory is read.
  // A map that holds a plain write is constant (low equals high) and is
  // flagged, so that its value is taken without the old word. The old word of
  // a flop never written is unknown in a four-state run, and the clamp would
  // pass that on.
  typedef struct packed {
    logic                   constant;
    logic signed [SumW-1:0] shift;
    logic signed [LlrW-1:0] low;
    logic signed [LlrW-1:0] high;
  } write_map_t;

  localparam write_map_t MapIdle = '{
      constant: 1'b0,
      shift: '0,
      low: LlrW'(-128),
      high: LlrW'(127)
  };

  function automatic logic signed [LlrW-1:0] clamp(input logic signed [WideW-1:0] value,
                                                   input logic signed [LlrW-1:0] low,
                                                   input logic signed [LlrW-1:0] high);
    if (value < WideW'(low)) return low;
    if (value > WideW'(high)) return high;
    return value[LlrW-1:0];
  endfunction

  // The map of first, then second
  function automatic write_map_t compose(input write_map_t first, input write_map_t second);
    write_map_t both;
    both.constant = first.constant || second.constant;
    both.shift = first.shift + second.shift;
    both.low = clamp(WideW'(first.low) + WideW'(second.shift), second.low, second.high);
    both.high = clamp(WideW'(first.high) + WideW'(second.shift), second.low, second.high);
    return both;
  endfunction

  // INPUT REGISTER
  logic in_clear;
  logic in_write;
  logic in_half;
  logic [PortNum-1:0][NAddrW-1:0] in_addr;
  logic [PortNum-1:0] in_mask;
  write_map_t [PortNum-1:0] in_map;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_clear <= 1'b0;
      in_write <= 1'b0;
    end else begin
      in_clear <= clear;
      in_write <= wr_en;
    end
  end

  always_ff @(posedge clk) begin
    in_half <= wr_half;
    in_addr <= wr_addr;
    in_mask <= wr_en ? wr_mask : '0;
    for (int port = 0; port < PortNum; port++) begin
      if (wr_accumulate) begin
        in_map[port] <= '{
            constant: 1'b0,
            shift: SumW'($signed(wr_data[port])),
            low: LlrW'(-127),
            high: LlrW'(127)
        };
      end else begin
        in_map[port] <= '{constant: 1'b1, shift: '0, low: wr_data[port], high: wr_data[port]};
      end
    end
  end

  // SAME-CYCLE FOLD
  // Only the last port that names a position writes it, with the map of every
  // port of its cycle that names the position, in port order. Ports 0 and 1
  // are folded in the first cycle, ports 2 and 3 in the second.
  logic [PortNum-1:0][PortNum-1:0] same;  // same[q][p]: p before q names q's position
  logic [PortNum-1:0] last;
  write_map_t [PortNum-1:0] pair_low;  // ports 0 and 1 of the group
  write_map_t [PortNum-1:0] pair_high;  // ports 2 and 3 of the group

  always_comb begin
    same = '0;
    last = in_mask;
    for (int q = 0; q < PortNum; q++) begin
      for (int p = 0; p < q; p++) begin
        if (in_mask[p] && in_mask[q] && in_addr[p] == in_addr[q]) begin
          same[q][p] = 1'b1;
          last[p] = 1'b0;
        end
      end
    end
  end

  logic fold_clear;
  logic fold_write;
  logic fold_half;
  logic [PortNum-1:0][NAddrW-1:0] fold_addr;
  logic [PortNum-1:0] fold_last;
  write_map_t [PortNum-1:0] fold_low;
  write_map_t [PortNum-1:0] fold_high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fold_clear <= 1'b0;
      fold_write <= 1'b0;
    end else begin
      fold_clear <= in_clear;
      fold_write <= in_write;
    end
  end

  always_comb begin
    for (int q = 0; q < PortNum; q++) begin
      write_map_t [PortNum-1:0] member;
      for (int p = 0; p < PortNum; p++) begin
        member[p] = (p == q || same[q][p]) ? in_map[p] : MapIdle;
      end
      pair_low[q]  = compose(member[0], member[1]);
      pair_high[q] = compose(member[2], member[3]);
    end
  end

  always_ff @(posedge clk) begin
    fold_half <= in_half;
    fold_addr <= in_addr;
    fold_last <= last;
    fold_low  <= pair_low;
    fold_high <= pair_high;
  end

  // CHANNEL HALVES
  // Each half is two banks of 512 positions, 4,096 bits each, so every array
  // stays in flops. Bank b holds rows 16 b to 16 b + 15.
  llr_row_t [1:0][HalfBanks-1:0][BankRows-1:0] stored;

  // MEMORY READ
  // The position values of the spare half are read one cycle before the write.
  // A position that the write in flight changes is forwarded from it then.
  logic apply_clear;
  logic apply_write;
  logic apply_half;
  logic [PortNum-1:0][NAddrW-1:0] apply_addr;
  logic [PortNum-1:0] apply_last;
  write_map_t [PortNum-1:0] apply_map;
  logic [PortNum-1:0][LlrW-1:0] apply_read;
  logic [PortNum-1:0][PortNum-1:0] apply_forward;  // [q][p]: take port p of the write in flight
  logic apply_zero;  // the write in flight clears the half
  logic [PortNum-1:0][LlrW-1:0] written;

  llr_row_t [HalfBanks-1:0][BankRows-1:0] spare_rows;

  assign spare_rows = stored[fold_half];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_clear <= 1'b0;
      apply_write <= 1'b0;
    end else begin
      apply_clear <= fold_clear;
      apply_write <= fold_write;
    end
  end

  always_ff @(posedge clk) begin
    apply_half <= fold_half;
    apply_addr <= fold_addr;
    apply_last <= fold_write ? fold_last : '0;
    apply_zero <= apply_clear && apply_half == fold_half;
    for (int q = 0; q < PortNum; q++) begin
      apply_map[q] <= compose(fold_low[q], fold_high[q]);
      apply_read[q] <= spare_rows[fold_addr[q][NAddrW-1]][fold_addr[q][NAddrW-2:LaneLog2]]
                                 [fold_addr[q][LaneLog2-1:0]];
      for (int p = 0; p < PortNum; p++) begin
        apply_forward[q][p] <= apply_write && apply_last[p] && apply_half == fold_half
                               && apply_addr[p] == fold_addr[q];
      end
    end
  end

  // WRITE
  logic [PortNum-1:0][LlrW-1:0] result;

  always_comb begin
    for (int q = 0; q < PortNum; q++) begin
      logic [LlrW-1:0] value;
      value = apply_read[q];
      for (int p = 0; p < PortNum; p++) begin
        if (apply_forward[q][p]) value = written[p];
      end
      if (apply_zero) value = '0;
      if (apply_map[q].constant) begin
        result[q] = apply_map[q].low;
      end else begin
        result[q] = clamp(WideW'($signed(value)) + WideW'(apply_map[q].shift), apply_map[q].low,
                          apply_map[q].high);
      end
    end
  end

  always_ff @(posedge clk) begin
    written <= result;
  end

  for (genvar half = 0; half < 2; half++) begin : g_half
    for (genvar bank = 0; bank < HalfBanks; bank++) begin : g_bank
      llr_row_t mem[BankRows];

      always_ff @(posedge clk) begin
        if (apply_clear && apply_half == 1'(half)) begin
          for (int row = 0; row < BankRows; row++) mem[row] <= '0;
        end else if (apply_write && apply_half == 1'(half)) begin
          for (int port = 0; port < PortNum; port++) begin
            if (apply_last[port] && apply_addr[port][NAddrW-1] == 1'(bank)) begin
              mem[apply_addr[port][NAddrW-2:LaneLog2]][apply_addr[port][LaneLog2-1:0]] <= result[port];
            end
          end
        end
      end

      for (genvar row = 0; row < BankRows; row++) begin : g_row
        assign stored[half][bank][row] = mem[row];
      end
    end
  end

  // ROOT READ
  // Row a is below rows(n - 1), at most 16, so it always lies in bank 0.
  logic [BankRowW-1:0] row_a;
  logic [RowW-1:0] row_b;
  llr_row_t [1:0] half_data_a;
  llr_row_t [1:0] half_data_b;

  assign row_a = BankRowW'(read_row_a(step_read.stage, step_read.row));
  assign row_b = read_row_b(step_read.stage, step_read.row);

  for (genvar half = 0; half < 2; half++) begin : g_read
    assign half_data_a[half] = stored[half][0][row_a];
    assign half_data_b[half] = stored[half][row_b[RowW-1]][row_b[BankRowW-1:0]];
  end

  // READ REGISTER
  always_ff @(posedge clk) begin
    if (step_read.valid && (step_read.src == SrcChannel || step_read.src == SrcRoot)) begin
      rd_data_a <= half_data_a[rd_half];
      rd_data_b <= half_data_b[rd_half];
    end
  end

endmodule
