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

  // READ ADDRESS
  // An array has at most half the rows of the channel.
  logic [StageW-1:0] source_stage;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  RowW-1:0] row_a;
  logic [  RowW-1:0] row_b;
  /* verilator lint_on UNUSEDSIGNAL */

  assign source_stage = step_read.stage + StageW'(1);
  assign row_a = read_row_a(step_read.stage, step_read.row);
  assign row_b = read_row_b(step_read.stage, step_read.row);

  // ARRAYS
  // Stage 0 is never a source, so it is not stored. A source stage of one row
  // feeds only steps below stage LaneLog2, whose processing elements take both
  // halves from operand a, so only the stages of several rows give operand b.
  localparam int unsigned RowsFirst = LaneLog2 + 1;  // first stage of several rows

  llr_row_t [StageNum-1:0][ListSize-1:0] stage_data_a;
  llr_row_t [StageNum-1:RowsFirst][ListSize-1:0] stage_data_b;

  assign stage_data_a[0] = '0;

  for (genvar stage = 1; stage < StageNum; stage++) begin : g_stage
    localparam int unsigned Rows = (stage > LaneLog2) ? (1 << (stage - LaneLog2)) : 1;
    localparam int unsigned Lanes = (stage >= LaneLog2) ? LaneNum : (1 << stage);
    localparam int unsigned IndexW = (Rows > 1) ? $clog2(Rows) : 1;

    // One array per path keeps every array within the flop limit of 4,096 bits.
    for (genvar path = 0; path < ListSize; path++) begin : g_path
      logic [Lanes-1:0][LlrW-1:0] mem[Rows];

      if (Rows > 1) begin : g_rows
        logic [IndexW-1:0] write_index;
        logic [IndexW-1:0] read_index_a;
        logic [IndexW-1:0] read_index_b;

        assign write_index  = step_write.row[IndexW-1:0];
        assign read_index_a = row_a[IndexW-1:0];
        assign read_index_b = row_b[IndexW-1:0];

        always_ff @(posedge clk) begin
          if (step_write.valid && step_write.stage == StageW'(stage)) begin
            mem[write_index] <= wr_data[path][Lanes-1:0];
          end
        end

        assign stage_data_a[stage][path] = llr_row_t'(mem[read_index_a]);
        assign stage_data_b[stage][path] = llr_row_t'(mem[read_index_b]);
      end else begin : g_row
        always_ff @(posedge clk) begin
          if (step_write.valid && step_write.stage == StageW'(stage)) begin
            mem[0] <= wr_data[path][Lanes-1:0];
          end
        end

        assign stage_data_a[stage][path] = llr_row_t'(mem[0]);
      end
    end
  end

  // READ REGISTER
  // The channel memory keeps its own read register.
  llr_row_t [ListSize-1:0] read_a;
  llr_row_t [ListSize-1:0] read_b;

  llr_row_t [ListSize-1:0] source_a;
  llr_row_t [ListSize-1:0] source_b;

  always_comb begin
    source_a = '0;
    source_b = '0;
    for (int stage = 1; stage < StageNum; stage++) begin
      if (source_stage == StageW'(stage)) source_a = stage_data_a[stage];
    end
    for (int stage = RowsFirst; stage < StageNum; stage++) begin
      if (source_stage == StageW'(stage)) source_b = stage_data_b[stage];
    end
  end

  always_ff @(posedge clk) begin
    if (step_read.valid && step_read.src == SrcArray) begin
      read_a <= source_a;
      read_b <= source_b;
    end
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
