// Proof stand-in for the two-port RAM in a miter of hps_scl_llr. The read
// data is free in every cycle and the RAM keeps no contents. The miter ties
// the read data of each RAM to the same RAM of the other copy and asserts
// that both take the same ports, so the proof covers every content.
module hps_ram_tp #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 256,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             clk,
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Width-1:0] wr_data,
    input  logic             rd_en,
    input  logic [AddrW-1:0] rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [Width-1:0] rd_data
);

  (* anyseq *) wire [Width-1:0] word;

  assign rd_data = word;

endmodule
