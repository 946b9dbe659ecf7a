// UCI result store: payload words and per-block verdicts of the UCI decode jobs.
module hps_srch_store
  import hps_pkg::*;
  import hps_srch_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ALLOCATION, lowest free entry
    output logic                    space,
    output logic [UciStoreIdxW-1:0] free_index,
    input  logic                    take,
    input  logic                    release_valid,
    input  logic [UciStoreIdxW-1:0] release_index,

    // WALK SIDE
    input logic                      word_write,
    input logic [    StoreAddrW-1:0] word_addr,
    input logic [UciPayloadWordW-1:0] word_data,
    input logic                      verdict_write,
    input logic [  UciStoreIdxW-1:0] verdict_index,
    input logic                      verdict_block,
    input uci_verdict_t              verdict_data,

    // REPORT SIDE
    input  logic                                  word_read,
    input  logic         [         StoreAddrW-1:0] word_read_addr,
    output logic         [    UciPayloadWordW-1:0] word_read_data,
    output uci_verdict_t [UciStoreEntries-1:0][UciBlocks-1:0] verdict
);

  // OWNERSHIP
  logic [UciStoreEntries-1:0] used;

  always_comb begin
    space = used != '1;
    free_index = '0;
    for (int entry = UciStoreEntries - 1; entry >= 0; entry--) begin
      if (!used[entry]) begin
        free_index = UciStoreIdxW'(entry);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used <= '0;
    end else begin
      if (release_valid) begin
        used[release_index] <= 1'b0;
      end
      if (take) begin
        used[free_index] <= 1'b1;
      end
    end
  end

  // VERDICTS
  // Cleared at the take, so a block that never returns reads as failed with zeros.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict <= '0;
    end else begin
      if (take) begin
        verdict[free_index] <= '0;
      end
      if (verdict_write) begin
        verdict[verdict_index][verdict_block] <= verdict_data;
      end
    end
  end

  // PAYLOAD WORDS
  hps_ram_tp #(
      .Depth(1 << StoreAddrW),
      .Width(UciPayloadWordW)
  ) u_words (
      .clk    (clk),
      .wr_en  (word_write),
      .wr_addr(word_addr),
      .wr_data(word_data),
      .rd_en  (word_read),
      .rd_addr(word_read_addr),
      .rd_data(word_read_data)
  );

endmodule
