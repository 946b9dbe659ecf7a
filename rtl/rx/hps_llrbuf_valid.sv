// Per-word valid bits of both LLR banks with pipelined range clears.
module hps_llrbuf_valid
  import hps_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   set_en,
    input  logic                                   set_bank,
    input  logic [   WordAddrW-1:0]                set_addr,
    input  logic                                   bank_clear,
    input  logic                                   bank_clear_bank,
    input  logic                                   range_clear,
    input  logic                                   range_bank,
    input  logic [   WordAddrW-1:0]                range_first,
    input  logic [   WordAddrW-1:0]                range_last,
    input  logic [LlrReadPorts-1:0]                lookup_bank,
    input  logic [LlrReadPorts-1:0][WordAddrW-1:0] lookup_addr,
    output logic [LlrReadPorts-1:0]                lookup_valid
);

  localparam int unsigned GroupW = 5;
  localparam int unsigned GroupSize = 1 << GroupW;
  localparam int unsigned Groups = BankWords / GroupSize;
  localparam int unsigned GroupIdxW = WordAddrW - GroupW;

  logic [BankWords-1:0] word_valid[BankNum];

  // RANGE DECODE
  // The compares of a range clear take one stage, so the clear lands on the
  // same edge as a write accepted in the cycle of the request, and wins.
  logic clear_q;
  logic clear_bank_q;
  logic [Groups-1:0] inside_q;
  logic [Groups-1:0] first_group_q;
  logic [Groups-1:0] last_group_q;
  logic [GroupSize-1:0] from_first_q;
  logic [GroupSize-1:0] to_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_q <= 1'b0;
    end else begin
      clear_q <= range_clear;
    end
  end

  always_ff @(posedge clk) begin
    clear_bank_q <= range_bank;
    for (int group = 0; group < Groups; group++) begin
      inside_q[group] <= (GroupIdxW'(group) > range_first[WordAddrW-1:GroupW])
          && (GroupIdxW'(group) < range_last[WordAddrW-1:GroupW]);
      first_group_q[group] <= GroupIdxW'(group) == range_first[WordAddrW-1:GroupW];
      last_group_q[group] <= GroupIdxW'(group) == range_last[WordAddrW-1:GroupW];
    end
    for (int offset = 0; offset < GroupSize; offset++) begin
      from_first_q[offset] <= GroupW'(offset) >= range_first[GroupW-1:0];
      to_last_q[offset] <= GroupW'(offset) <= range_last[GroupW-1:0];
    end
  end

  logic [BankWords-1:0] range_mask;

  always_comb begin
    for (int group = 0; group < Groups; group++) begin
      for (int offset = 0; offset < GroupSize; offset++) begin
        range_mask[group*GroupSize+offset] = inside_q[group]
            || (first_group_q[group] && last_group_q[group] && from_first_q[offset]
                && to_last_q[offset])
            || (first_group_q[group] && !last_group_q[group] && from_first_q[offset])
            || (last_group_q[group] && !first_group_q[group] && to_last_q[offset]);
      end
    end
  end

  // UPDATE
  // A write sets its bit first, so a bank clear at a slot start and a range
  // clear both win over a write landing in the same cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BankNum; bank++) begin
        word_valid[bank] <= '0;
      end
    end else begin
      for (int bank = 0; bank < BankNum; bank++) begin
        for (int word = 0; word < BankWords; word++) begin
          if (set_en && (set_bank == bank[0]) && (set_addr == WordAddrW'(word))) begin
            word_valid[bank][word] <= 1'b1;
          end
          if ((bank_clear && (bank_clear_bank == bank[0]))
              || (clear_q && (clear_bank_q == bank[0]) && range_mask[word])) begin
            word_valid[bank][word] <= 1'b0;
          end
        end
      end
    end
  end

  // LOOKUP
  always_comb begin
    for (int port = 0; port < LlrReadPorts; port++) begin
      lookup_valid[port] = word_valid[lookup_bank[port]][lookup_addr[port]];
    end
  end

endmodule
