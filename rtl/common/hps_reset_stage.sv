// Reset stage: the port reset registered once, then one registered copy per unit.
module hps_reset_stage #(
    parameter int unsigned Copies = 12
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic [Copies-1:0] unit_rst_n
);

  logic root_rst_n;

  always_ff @(posedge clk) begin
    root_rst_n <= rst_n;
  end

  // The copies are equal registers, and without keep synthesis joins them
  // into one, which brings back the single reset net this stage splits up.
  (* keep *)
  always_ff @(posedge clk) begin
    unit_rst_n <= {Copies{root_rst_n}};
  end

endmodule
