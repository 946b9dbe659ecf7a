// Proof stand-in for the two-port RAM in a miter of hps_slot_queue. Both
// copies read the same free word, ram_word of the miter, so the proof covers
// every content. This is sound because the miter asserts that the two
// RAMs take the same write and read ports in every cycle, and the queue only
// forwards the word it reads.
module hps_ram_tp #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 256,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             wr_en,
    input  logic [AddrW-1:0] wr_addr,
    input  logic [Width-1:0] wr_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             rd_en,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [AddrW-1:0] rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [Width-1:0] rd_data
);

  always_ff @(posedge clk) begin
    if (rd_en) rd_data <= Width'($root.hps_slot_queue_miter.ram_word);
  end

endmodule
