// Proof aid for m72: which store bits of the order table of hps_scl_crc the
// walk has written since the last reset, flush or start. A bit is set when
// a write of the unit (write_valid, a kept lane) lands on its entry and is
// cleared where the unit clears its walk.
module hps_scl_crc_written
  import hps_pkg::*;
  import hps_scl_pkg::*;
#(
    parameter int unsigned WalkLanes = 8
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              flush,
    input  logic                              start,
    input  logic                              write_valid,
    input  logic [WalkLanes-1:0]              write_keep,
    input  logic [WalkLanes-1:0][KW-1:0]      write_store,
    output logic [   StoreW-1:0]              written
);

  logic [StoreW-1:0] written_q;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      written_q <= '0;
    end else if (write_valid) begin
      for (int z = 0; z < StoreW; z++) begin
        for (int lane = 0; lane < WalkLanes; lane++) begin
          if (write_keep[lane] && write_store[lane] == KW'(z)) written_q[z] <= 1'b1;
        end
      end
    end
  end

  assign written = written_q;

endmodule
