// Single-port RAM macro model for gate-level runs, reading and holding as the RAM wrapper does.
module hps_gls_ram_sp #(
    parameter  int unsigned Depth = 2048,
    parameter  int unsigned Width = 39,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             ce_in,
    input  logic             we_in,
    input  logic [AddrW-1:0] addr_in,
    input  logic [Width-1:0] wd_in,
    output logic [Width-1:0] rd_out
);

  logic [Width-1:0] mem[Depth];

  // An unknown enable, write or address leaves the output unknown, and the
  // whole array too when a write may have happened, so that a control
  // register without reset cannot hide behind the macro.
  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && ($isunknown(we_in) || $isunknown(addr_in)))) begin
      rd_out <= 'x;
      if (we_in !== 1'b0) begin
        for (int word = 0; word < Depth; word++) begin
          mem[word] <= 'x;
        end
      end
    end else if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
