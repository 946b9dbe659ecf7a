// Single-port RAM wrapper with one cycle of read latency.
module hps_ram_sp #(
    parameter int unsigned Depth = 2048,
    parameter int unsigned Width = 24,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

`ifdef HPS_RAM_MACROS
  // MACRO TILING
  if (Depth == 2048) begin : g_2048
    localparam int unsigned MacroW = 39;
    localparam int unsigned Tiles = (Width + MacroW - 1) / MacroW;
    logic [Tiles*MacroW-1:0] wide_wdata;
    logic [Tiles*MacroW-1:0] wide_rdata;
    assign wide_wdata = {{(Tiles * MacroW - Width) {1'b0}}, wdata};
    for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
      fakeram7_2048x39 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wide_wdata[tile*MacroW+:MacroW]),
          .rd_out (wide_rdata[tile*MacroW+:MacroW])
      );
    end
    assign rdata = wide_rdata[Width-1:0];
  end else if (Depth == 256) begin : g_256
    localparam int unsigned MacroW = 256;
    localparam int unsigned Tiles = (Width + MacroW - 1) / MacroW;
    logic [Tiles*MacroW-1:0] wide_wdata;
    logic [Tiles*MacroW-1:0] wide_rdata;
    assign wide_wdata = {{(Tiles * MacroW - Width) {1'b0}}, wdata};
    for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
      fakeram7_256x256 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wide_wdata[tile*MacroW+:MacroW]),
          .rd_out (wide_rdata[tile*MacroW+:MacroW])
      );
    end
    assign rdata = wide_rdata[Width-1:0];
  end else if (Depth == 64 && Depth * Width > 4096) begin : g_64
    localparam int unsigned MacroW = 256;
    localparam int unsigned Tiles = (Width + MacroW - 1) / MacroW;
    logic [Tiles*MacroW-1:0] wide_wdata;
    logic [Tiles*MacroW-1:0] wide_rdata;
    assign wide_wdata = {{(Tiles * MacroW - Width) {1'b0}}, wdata};
    for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (en),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wide_wdata[tile*MacroW+:MacroW]),
          .rd_out (wide_rdata[tile*MacroW+:MacroW])
      );
    end
    assign rdata = wide_rdata[Width-1:0];
  end else begin : g_flops
    if (Depth * Width > 4096) begin : g_no_macro
      $error("hps_ram_sp: no macro for this shape");
    end
`endif
    // FLOP ARRAY
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
`ifdef HPS_RAM_MACROS
  end
`endif

endmodule
