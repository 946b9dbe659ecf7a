// LLR arrays of the eight paths with the read stage and the path crossbar.
module hps_scl_llr
  import hps_pkg::*;
  import hps_scl_pkg::*;
(
    input  logic                    clk,
    // Each stage reads only the step fields it needs.
    /* verilator lint_off UNUSEDSIGNAL */
    input  step_t                   step_read,
    input  step_t                   step_cross,
    input  step_t                   step_write,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ptr_row_t [ListSize-1:0] llr_ptr,
    // CHANNEL READ REGISTER
    input  llr_row_t                chan_a,
    input  llr_row_t                chan_b,
    // PROCESSING ELEMENTS
    input  llr_row_t [ListSize-1:0] wr_data,
    output llr_row_t [ListSize-1:0] operand_a,
    output llr_row_t [ListSize-1:0] operand_b
);

  // ROW MAP
  // Each path keeps its stages in two RAMs of 64 rows. A stage of several
  // rows puts its first half in RAM a and its second half in RAM b at the
  // same addresses, so the two source rows of a step, r and r + rows(s), are
  // read from one address. A stage of one row is held in RAM a only. Stage 0
  // is never a source and is not stored.
  localparam int unsigned Depth = 64;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned RowsFirst = LaneLog2 + 1;  // first stage of several rows

  function automatic logic [StageNum-1:0][AddrW-1:0] stage_bases();
    logic [StageNum-1:0][AddrW-1:0] bases;
    int next;
    next = 0;
    bases = '0;
    for (int stage = StageNum - 1; stage >= 1; stage--) begin
      bases[stage] = AddrW'(next);
      next += (stage >= RowsFirst) ? 1 << (stage - RowsFirst) : 1;
    end
    return bases;
  endfunction

  localparam logic [StageNum-1:0][AddrW-1:0] StageBase = stage_bases();

  // READ ADDRESS
  // Every row of a source stage s + 1 below rows(s) names its own address.
  logic [StageW-1:0] source_stage;
  logic [AddrW-1:0] read_addr;
  logic read_en;
  logic read_b_en;

  always_comb begin
    source_stage = step_read.stage + StageW'(1);
    read_addr = '0;
    for (int stage = 1; stage < StageNum; stage++) begin
      if (source_stage == StageW'(stage)) begin
        read_addr = StageBase[stage] + ((stage >= RowsFirst) ? AddrW'(step_read.row) : '0);
      end
    end
    read_en = step_read.valid && step_read.src == SrcArray;
    read_b_en = read_en && source_stage >= StageW'(RowsFirst);
  end

  // WRITE ADDRESS
  logic [AddrW-1:0] write_addr;
  logic write_en;
  logic write_upper;  // second half of a stage of several rows

  always_comb begin
    logic [RowW-1:0] half_rows;
    half_rows = '0;
    write_addr = '0;
    write_upper = 1'b0;
    for (int stage = 1; stage < StageNum; stage++) begin
      if (step_write.stage == StageW'(stage)) begin
        if (stage >= RowsFirst) begin
          half_rows = RowW'(1) << (stage - RowsFirst);
          write_upper = step_write.row >= half_rows;
          write_addr = StageBase[stage] + AddrW'(write_upper ? step_write.row - half_rows : step_write.row);
        end else begin
          write_addr = StageBase[stage];
        end
      end
    end
    write_en = step_write.valid && step_write.stage != '0;
  end

  // ARRAYS
  llr_row_t [ListSize-1:0] read_a;
  llr_row_t [ListSize-1:0] read_b;

  for (genvar path = 0; path < ListSize; path++) begin : g_path
    hps_ram_tp #(
        .Depth(Depth),
        .Width($bits(llr_row_t))
    ) u_ram_a (
        .clk    (clk),
        .wr_en  (write_en && !write_upper),
        .wr_addr(write_addr),
        .wr_data(wr_data[path]),
        .rd_en  (read_en),
        .rd_addr(read_addr),
        .rd_data(read_a[path])
    );

    hps_ram_tp #(
        .Depth(Depth),
        .Width($bits(llr_row_t))
    ) u_ram_b (
        .clk    (clk),
        .wr_en  (write_en && write_upper),
        .wr_addr(write_addr),
        .wr_data(wr_data[path]),
        .rd_en  (read_b_en),
        .rd_addr(read_addr),
        .rd_data(read_b[path])
    );
  end

  // PATH CROSSBAR
  logic [StageW-1:0] cross_source;
  logic [ListSize-1:0][PathW-1:0] cross_ptr;

  always_comb begin
    cross_source = step_cross.stage + StageW'(1);
    cross_ptr = '0;
    for (int path = 0; path < ListSize; path++) begin
      for (int stage = 1; stage < StageNum; stage++) begin
        if (cross_source == StageW'(stage)) cross_ptr[path] = llr_ptr[path][stage];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step_cross.valid && step_cross.src != SrcBypass) begin
      for (int path = 0; path < ListSize; path++) begin
        if (step_cross.src == SrcChannel || step_cross.src == SrcRoot) begin
          operand_a[path] <= chan_a;
          operand_b[path] <= chan_b;
        end else begin
          operand_a[path] <= read_a[cross_ptr[path]];
          operand_b[path] <= read_b[cross_ptr[path]];
        end
      end
    end
  end

endmodule
