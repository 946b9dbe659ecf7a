// Result register of a decoder core, held until the search controller releases it.
module hps_scl_result
  import hps_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         latch,
    input  core_result_t data,
    output logic         full,
    input  logic         ready,
    output logic         valid,
    output core_result_t result
);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full <= 1'b0;
    end else if (latch) begin
      full <= 1'b1;
    end else if (ready) begin
      full <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (latch) result <= data;
  end

  assign valid = rst_n && full;

endmodule
