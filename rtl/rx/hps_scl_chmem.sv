// Double-buffered channel LLR memory of a decoder core, held in flops.
module hps_scl_chmem
  import hps_pkg::*;
  import hps_scl_pkg::*;
(
    input  logic                                    clk,
    // WRITE INTO THE SPARE HALF
    input  logic                                    wr_half,
    input  logic                                    wr_en,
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

  // CHANNEL HALVES
  // Each half is its own array of 4,096 bits, so it stays in flops.
  logic [RowW-1:0] row_a;
  logic [RowW-1:0] row_b;
  llr_row_t [1:0] half_data_a;
  llr_row_t [1:0] half_data_b;

  assign row_a = read_row_a(step_read.stage, step_read.row);
  assign row_b = read_row_b(step_read.stage, step_read.row);

  for (genvar half = 0; half < 2; half++) begin : g_half
    llr_row_t mem[RowNum];

    // Ports are applied in order, so the highest port wins on a shared address.
    always_ff @(posedge clk) begin
      for (int port = 0; port < LlrReadPorts; port++) begin
        if (wr_en && wr_mask[port] && wr_half == 1'(half)) begin
          mem[wr_addr[port][NAddrW-1:LaneLog2]][wr_addr[port][LaneLog2-1:0]] <= wr_data[port];
        end
      end
    end

    assign half_data_a[half] = mem[row_a];
    assign half_data_b[half] = mem[row_b];
  end

  // READ REGISTER
  always_ff @(posedge clk) begin
    if (step_read.valid && step_read.src == SrcChannel) begin
      rd_data_a <= half_data_a[rd_half];
      rd_data_b <= half_data_b[rd_half];
    end
  end

endmodule
