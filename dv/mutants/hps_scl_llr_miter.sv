// Miter of the LLR arrays against a mutant copy of hps_scl_llr. Both copies
// take the same steps, channel rows and pointers, and their write data may
// differ except in a valid compute step, which the pe task shows of
// hps_scl_pe. The RAMs are the free stand-in of hps_ram_tp_free.sv, with the
// read data of every RAM tied to its twin in the other copy.
module hps_scl_llr_miter
  import hps_pkg::*;
  import hps_scl_pkg::*;
  import hps_scl_step_pkg::*;
(
    input logic                           clk,
    input step_t                          step_read,
    input logic                           step_clear,  // reset, flush or dead decode
    input ptr_row_t [ListSize-1:0]        llr_ptr,
    input llr_row_t                       chan_a,
    input llr_row_t                       chan_b,
    input llr_row_t [ListSize-1:0]        wr_data_gold,
    input llr_row_t [ListSize-1:0]        wr_data_gate
);

  // STEP PIPELINE
  // The registers of hps_scl_seq, which the seq task checks
  step_t step_cross;
  step_t step_compute;

  always_ff @(posedge clk) begin
    step_cross   <= step_read;
    step_compute <= step_cross;
    if (step_clear) begin
      step_cross.valid   <= 1'b0;
      step_compute.valid <= 1'b0;
    end
  end

  // BOTH COPIES
  llr_row_t [ListSize-1:0] operand_a_gold;
  llr_row_t [ListSize-1:0] operand_b_gold;
  llr_row_t [ListSize-1:0] operand_a_gate;
  llr_row_t [ListSize-1:0] operand_b_gate;

  hps_scl_llr gold (
      .clk, .step_read, .step_cross,
      .step_write(step_compute),
      .llr_ptr, .chan_a, .chan_b,
      .wr_data   (wr_data_gold),
      .operand_a (operand_a_gold),
      .operand_b (operand_b_gold)
  );

  hps_scl_llr_gate gate (
      .clk, .step_read, .step_cross,
      .step_write(step_compute),
      .llr_ptr, .chan_a, .chan_b,
      .wr_data   (wr_data_gate),
      .operand_a (operand_a_gate),
      .operand_b (operand_b_gate)
  );

  // RAM READ DATA
  // Sound as long as the ports of each pair match, which a_ram_* asserts,
  // because the read data of a real RAM depends only on earlier port cycles.
  for (genvar path = 0; path < ListSize; path++) begin : g_tie
    always_comb begin
      assume (gold.g_path[path].u_ram_a.rd_data == gate.g_path[path].u_ram_a.rd_data);
      assume (gold.g_path[path].u_ram_b.rd_data == gate.g_path[path].u_ram_b.rd_data);
    end
  end

  // PORTS OF THE RAM PAIRS
  localparam int unsigned AddrW = 6;  // 64 rows

  function automatic logic same_ports(
      input logic wr_en_gold, input logic [AddrW-1:0] wr_addr_gold, input llr_row_t wr_data_gold,
      input logic rd_en_gold, input logic [AddrW-1:0] rd_addr_gold,
      input logic wr_en_gate, input logic [AddrW-1:0] wr_addr_gate, input llr_row_t wr_data_gate,
      input logic rd_en_gate, input logic [AddrW-1:0] rd_addr_gate);
    return wr_en_gold == wr_en_gate && rd_en_gold == rd_en_gate
        && (!wr_en_gold || (wr_addr_gold == wr_addr_gate && wr_data_gold == wr_data_gate))
        && (!rd_en_gold || rd_addr_gold == rd_addr_gate);
  endfunction

  logic [ListSize-1:0] same_ram_a;
  logic [ListSize-1:0] same_ram_b;

  for (genvar path = 0; path < ListSize; path++) begin : g_ports
    assign same_ram_a[path] = same_ports(
        gold.g_path[path].u_ram_a.wr_en, gold.g_path[path].u_ram_a.wr_addr,
        gold.g_path[path].u_ram_a.wr_data, gold.g_path[path].u_ram_a.rd_en,
        gold.g_path[path].u_ram_a.rd_addr,
        gate.g_path[path].u_ram_a.wr_en, gate.g_path[path].u_ram_a.wr_addr,
        gate.g_path[path].u_ram_a.wr_data, gate.g_path[path].u_ram_a.rd_en,
        gate.g_path[path].u_ram_a.rd_addr);
    assign same_ram_b[path] = same_ports(
        gold.g_path[path].u_ram_b.wr_en, gold.g_path[path].u_ram_b.wr_addr,
        gold.g_path[path].u_ram_b.wr_data, gold.g_path[path].u_ram_b.rd_en,
        gold.g_path[path].u_ram_b.rd_addr,
        gate.g_path[path].u_ram_b.wr_en, gate.g_path[path].u_ram_b.wr_addr,
        gate.g_path[path].u_ram_b.wr_data, gate.g_path[path].u_ram_b.rd_en,
        gate.g_path[path].u_ram_b.rd_addr);
  end

  // OPERANDS
  // An operand register may differ between the copies, but not in a step
  // whose processing element reads it.
  logic [ListSize-1:0] same_operands;

  for (genvar path = 0; path < ListSize; path++) begin : g_operands
    assign same_operands[path] =
        (!reads_a(step_compute) || operand_a_gold[path] == operand_a_gate[path])
        && (!reads_b(step_compute) || operand_b_gold[path] == operand_b_gate[path]);
  end

  // CHECKS
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    assume (step_ok(step_read));
    if (step_compute.valid) assume (wr_data_gold == wr_data_gate);
    if (first) assume (step_ok(step_cross) && step_ok(step_compute) && &same_operands);
    a_steps : assert (step_ok(step_cross) && step_ok(step_compute));
    a_operands : assert (&same_operands);
    a_ram_a : assert (&same_ram_a);
    a_ram_b : assert (&same_ram_b);
  end

endmodule
