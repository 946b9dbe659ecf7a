// Shadow and active metric-stop threshold tables with the commit copy and the search read port.
module hps_regs_stop
  import hps_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // HOST ACCESS
    input  logic                     wr_en,
    input  al_code_t                 wr_al,
    input  logic     [StopKBinW-1:0] wr_bin,
    input  logic     [          1:0] wr_point,
    input  logic     [  PmBaseW-1:0] wr_data,
    input  logic     [  PmBaseW-1:0] wr_mask,
    input  logic                     rd_active,  // read the active bank of rd_parity
    input  logic                     rd_parity,
    input  al_code_t                 rd_al,
    input  logic     [StopKBinW-1:0] rd_bin,
    input  logic     [          1:0] rd_point,
    output logic     [  PmBaseW-1:0] rd_data,

    // COMMIT
    input logic copy,
    input logic copy_parity,

    hps_stop_if.bank stop_bank
);

  typedef logic [PmBaseW-1:0] table_t[AlNum][StopKBins][StopPoints];

  // STORAGE
  table_t shadow;
  table_t active[BankNum];

  // The decode in hps_regs only lets through AL codes 0 to 4 and points 0 to 2
  logic [PmBaseW-1:0] shadow_word;
  logic [PmBaseW-1:0] merged_word;

  assign shadow_word = shadow[wr_al][wr_bin][wr_point];
  assign merged_word = (shadow_word & ~wr_mask) | (wr_data & wr_mask);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow <= StopReset;
    end else if (wr_en) begin
      shadow[wr_al][wr_bin][wr_point] <= merged_word;
    end
  end

  // Copy into the bank that the next epoch will use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BankNum; bank++) begin
        active[bank] <= StopReset;
      end
    end else if (copy) begin
      active[copy_parity] <= shadow;
    end
  end

  // HOST READ
  assign rd_data = rd_active ? active[rd_parity][rd_al][rd_bin][rd_point] :
                               shadow[rd_al][rd_bin][rd_point];

  // SEARCH READ
  // AL codes 5 to 7 name no row and read as StopOff, which never fires
  always_ff @(posedge clk) begin
    for (int point = 0; point < StopPoints; point++) begin
      if (32'(stop_bank.al) < AlNum) begin
        stop_bank.threshold[point] <=
            active[stop_bank.parity][stop_bank.al][stop_bank.k_bin][point];
      end else begin
        stop_bank.threshold[point] <= StopOff;
      end
    end
  end

endmodule
