// Rate matcher at gate level: the synthesized netlist behind the interface ports of hps_rm.
module hps_rm (
    input logic             clk,
    input logic             rst_n,
          hps_slot_if.sink  slot_bus,
          hps_cw_if.sink    codeword,
          hps_sym_if.source sym
);

  hps_rm_gates u_gates (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .\slot_bus.slot_start  (slot_bus.slot_start),
      .\slot_bus.slot_loaded (slot_bus.slot_loaded),
      .\slot_bus.slot        (slot_bus.slot),
      .\slot_bus.fill_bank   (slot_bus.fill_bank),
      .\slot_bus.kill        (slot_bus.kill),
      .\codeword.valid       (codeword.valid),
      .\codeword.job         (codeword.job),
      .\codeword.blk         (codeword.blk),
      .\codeword.block       (codeword.block),
      .\codeword.last        (codeword.last),
      .\codeword.cons        (codeword.cons),
      .\codeword.codeword    (codeword.codeword),
      .\codeword.ready       (codeword.ready),
      .\sym.valid            (sym.valid),
      .\sym.beat             (sym.beat),
      .\sym.ready            (sym.ready)
  );

endmodule
