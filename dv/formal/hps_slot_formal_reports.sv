module hps_slot_formal_reports
  import hps_pkg::*;
#(
    parameter int unsigned Records = 4,  // power of two above the beats the merge holds
    localparam int unsigned RecordW = $clog2(Records)
) (
    input logic clk,
    input logic rst_n,

    // MERGE INPUT
    input logic            valid,
    input logic            ready,
    input logic [RptW-1:0] data,
    input logic            last,

    // MERGE OUTPUT, BEATS OF THIS SOURCE
    input logic out_beat,
    input logic out_header,

    output logic            take,
    output logic            open,          // packet open on the input side
    output logic [SeqW-1:0] headers,       // headers taken in
    output logic [SeqW-1:0] out_headers,   // headers given out
    output logic [SeqW-1:0] held,          // beats taken in and not yet given out
    output logic            head_pending,
    output logic [RptW-1:0] head_data,
    output logic            head_last,

    output logic            prev_valid,
    output logic            prev_ready,
    output logic [RptW-1:0] prev_data,
    output logic            prev_last
);

  logic [SeqW-1:0] taken;
  logic [SeqW-1:0] given;
  logic [Records-1:0] pending;
  logic [RptW-1:0] data_rec[Records];
  logic [Records-1:0] last_rec;

  assign take = valid && ready;
  assign held = taken - given;
  assign head_pending = pending[RecordW'(given)];
  assign head_data = data_rec[RecordW'(given)];
  assign head_last = last_rec[RecordW'(given)];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken <= '0;
      given <= '0;
      headers <= '0;
      out_headers <= '0;
      open <= 1'b0;
      pending <= '0;
      last_rec <= '0;
      for (int index = 0; index < Records; index++) begin
        data_rec[index] <= '0;
      end
    end else begin
      if (out_beat) begin
        given <= given + 1'b1;
        pending[RecordW'(given)] <= 1'b0;
      end
      if (out_beat && out_header) begin
        out_headers <= out_headers + 1'b1;
      end
      if (take) begin
        taken <= taken + 1'b1;
        pending[RecordW'(taken)] <= 1'b1;
        data_rec[RecordW'(taken)] <= data;
        last_rec[RecordW'(taken)] <= last;
        open <= !last;
        if (!open) begin
          headers <= headers + 1'b1;
        end
      end
    end
  end

  // PREVIOUS CYCLE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_valid <= 1'b0;
      prev_ready <= 1'b0;
      prev_data  <= '0;
      prev_last  <= 1'b0;
    end else begin
      prev_valid <= valid;
      prev_ready <= ready;
      prev_data  <= data;
      prev_last  <= last;
    end
  end

endmodule
