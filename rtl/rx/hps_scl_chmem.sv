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

  llr_row_t mem[2][RowNum];

  // Ports are applied in order, so the highest port wins on a shared address.
  always_ff @(posedge clk) begin
    for (int port = 0; port < LlrReadPorts; port++) begin
      if (wr_en && wr_mask[port]) begin
        mem[wr_half][wr_addr[port][NAddrW-1:LaneLog2]][wr_addr[port][LaneLog2-1:0]] <= wr_data[port];
      end
    end
  end

  assign rd_data_a = mem[rd_half][rd_row_a];
  assign rd_data_b = mem[rd_half][rd_row_b];

endmodule
