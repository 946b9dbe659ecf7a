// The register file writes the UE record shadow only with a word below
// UeWords (m40). The APB inputs follow the protocol: an access phase only
// after a cycle with psel. Every other input is free.
module hps_regs_decode_check
  import hps_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  slot_strobe,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [  ApbAddrW-1:0] paddr,
    input logic [  ApbDataW-1:0] pwdata,
    input logic [ApbDataW/8-1:0] pstrb,
    input logic [           2:0] pprot
);

  hps_slot_if slot_bus ();
  hps_host_if host ();
  hps_cfg_if cfg_gen ();
  hps_cfg_if cfg_srch ();
  hps_stop_if stop_bank ();
  hps_csr_if csr ();

  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  hps_regs dut (
      .clk, .rst_n, .slot_strobe, .psel, .penable, .pwrite, .paddr, .pwdata, .pstrb, .pprot,
      .prdata, .pready, .pslverr, .irq,
      .slot_bus (slot_bus.sink),
      .host     (host.regs),
      .cfg_gen  (cfg_gen.bank),
      .cfg_srch (cfg_srch.bank),
      .stop_bank(stop_bank.bank),
      .csr      (csr.regs)
  );

  // APB4: the access phase follows a setup phase
  logic psel_q = 1'b0;
  always_ff @(posedge clk) psel_q <= psel;

  always_comb assume (!(psel && penable) || psel_q);

  always_comb a_shadow_word : assert (!dut.u_bank.wr_en || 32'(dut.u_bank.wr_word) < UeWords);

endmodule
