// Report merge of the generate and search streams at packet boundaries, round robin.
module hps_slot_merge
  import hps_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hps_rpt_if.sink   gen_rpt,
    hps_rpt_if.sink   srch_rpt,
    hps_rpt_if.source rpt_out,

    output logic overrun_event,
    output logic table_full_event,
    output logic hits_dropped_event
);

  localparam int unsigned BufDepth = 2;
  localparam int unsigned BeatW = RptW + 1;

  typedef enum logic {
    SrcGen  = 1'b0,
    SrcSrch = 1'b1
  } source_e;

  // ARBITRATION
  logic locked;  // a packet is open on the input side
  source_e owner;
  source_e last_served;
  source_e pick;
  logic buf_room;
  logic take;
  logic [BeatW-1:0] take_beat;

  always_comb begin
    if (locked) begin
      pick = owner;
    end else if (gen_rpt.valid && srch_rpt.valid) begin
      pick = (last_served == SrcGen) ? SrcSrch : SrcGen;
    end else if (srch_rpt.valid) begin
      pick = SrcSrch;
    end else begin
      pick = SrcGen;
    end
  end

  assign gen_rpt.ready = buf_room && pick == SrcGen;
  assign srch_rpt.ready = buf_room && pick == SrcSrch;
  assign take = (gen_rpt.valid && gen_rpt.ready) || (srch_rpt.valid && srch_rpt.ready);
  assign take_beat = (pick == SrcSrch) ? {srch_rpt.last, srch_rpt.data} : {gen_rpt.last, gen_rpt.data};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked <= 1'b0;
      owner <= SrcGen;
      last_served <= SrcSrch;
    end else if (take) begin
      owner <= pick;
      last_served <= pick;
      locked <= !take_beat[RptW];
    end
  end

  // OUTPUT BUFFER
  // Two entries keep the input ready a function of flops only.
  logic [BeatW-1:0] buffer[BufDepth];
  logic [1:0] fill;
  logic head;
  logic tail;
  logic give;

  assign buf_room = fill < 2'(BufDepth);
  assign give = rpt_out.valid && rpt_out.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill <= '0;
      head <= 1'b0;
      tail <= 1'b0;
    end else begin
      if (take) begin
        tail <= ~tail;
      end
      if (give) begin
        head <= ~head;
      end
      fill <= fill + 2'(take) - 2'(give);
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      buffer[tail] <= take_beat;
    end
  end

  assign rpt_out.valid = fill != '0;
  assign rpt_out.data  = buffer[head][RptW-1:0];
  assign rpt_out.last  = buffer[head][RptW];

  // HEADER EVENTS
  logic out_open;  // a packet is open on the output side
  logic header_give;
  // Only the status, the source and two flags of a header are used
  /* verilator lint_off UNUSEDSIGNAL */
  rpt_header_t out_header;
  /* verilator lint_on UNUSEDSIGNAL */

  assign out_header = rpt_header_t'(rpt_out.data);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_open <= 1'b0;
    end else if (give) begin
      out_open <= !rpt_out.last;
    end
  end

  assign header_give = give && !out_open;
  assign overrun_event = header_give && out_header.status == StOverrun;
  assign table_full_event = header_give && out_header.is_search && out_header.flags.table_full;
  assign hits_dropped_event = header_give && out_header.is_search && out_header.flags.hits_dropped;

endmodule
