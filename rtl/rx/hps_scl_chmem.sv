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
    input  logic     [        RowW-1:0]             rd_row_a,
    input  logic     [        RowW-1:0]             rd_row_b,
    output llr_row_t                                rd_data_a,
    output llr_row_t                                rd_data_b
);

  // CHANNEL HALVES
  // Each half is its own array of 4,096 bits, so it stays in flops.
  llr_row_t [1:0] half_data_a;
  llr_row_t [1:0] half_data_b;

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

    assign half_data_a[half] = mem[rd_row_a];
    assign half_data_b[half] = mem[rd_row_b];
  end

  assign rd_data_a = half_data_a[rd_half];
  assign rd_data_b = half_data_b[rd_half];

endmodule
