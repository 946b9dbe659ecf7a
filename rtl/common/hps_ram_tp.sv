// Two-port RAM wrapper, one write port and one read port with one cycle of read latency.
module hps_ram_tp #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 256,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Width-1:0] wr_data,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    output logic [Width-1:0] rd_data
);

`ifdef HPS_RAM_MACROS
  // MACRO TILING
  if ((Depth == 64 || Depth == 128) && Depth * Width > 4096) begin : g_regfile
    localparam int unsigned MacroW = 64;
    localparam int unsigned Tiles = (Width + MacroW - 1) / MacroW;
    logic [Tiles*MacroW-1:0] wide_wdata;
    logic [Tiles*MacroW-1:0] wide_rdata;
    assign wide_wdata = {{(Tiles * MacroW - Width) {1'b0}}, wr_data};
    for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
      if (Depth == 64) begin : g_d64
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (wr_addr),
            .wdata_in (wide_wdata[tile*MacroW+:MacroW]),
            .wmask_in ({MacroW{1'b1}}),
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr),
            .rdata_out(wide_rdata[tile*MacroW+:MacroW])
        );
      end else begin : g_d128
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .wen_in   (wr_en),
            .waddr_in (wr_addr),
            .wdata_in (wide_wdata[tile*MacroW+:MacroW]),
            .wmask_in ({MacroW{1'b1}}),
            .rclk     (clk),
            .ren_in   (rd_en),
            .raddr_in (rd_addr),
            .rdata_out(wide_rdata[tile*MacroW+:MacroW])
        );
      end
    end
    assign rd_data = wide_rdata[Width-1:0];
  end else begin : g_flops
    if (Depth * Width > 4096) begin : g_no_macro
      $error("hps_ram_tp: no macro for this shape");
    end
`endif
    // FLOP ARRAY
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
      if (rd_en) begin
        rd_data <= mem[rd_addr];
      end
    end
`ifdef HPS_RAM_MACROS
  end
`endif

endmodule
