// Polar encoder at gate level: the synthesized netlist behind the interface ports of hps_enc.
module hps_enc (
    input logic             clk,
    input logic             rst_n,
          hps_slot_if.sink  slot_bus,
          hps_cbits_if.sink cbits,
          hps_cw_if.source  codeword
);

  hps_enc_gates u_gates (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .\slot_bus.slot_start  (slot_bus.slot_start),
      .\slot_bus.slot_loaded (slot_bus.slot_loaded),
      .\slot_bus.slot        (slot_bus.slot),
      .\slot_bus.fill_bank   (slot_bus.fill_bank),
      .\slot_bus.kill        (slot_bus.kill),
      .\cbits.valid          (cbits.valid),
      .\cbits.job            (cbits.job),
      .\cbits.blk            (cbits.blk),
      .\cbits.block          (cbits.block),
      .\cbits.last           (cbits.last),
      .\cbits.cbits          (cbits.cbits),
      .\cbits.cons           (cbits.cons),
      .\cbits.ready          (cbits.ready),
      .\codeword.valid       (codeword.valid),
      .\codeword.job         (codeword.job),
      .\codeword.blk         (codeword.blk),
      .\codeword.block       (codeword.block),
      .\codeword.last        (codeword.last),
      .\codeword.cons        (codeword.cons),
      .\codeword.codeword    (codeword.codeword),
      .\codeword.ready       (codeword.ready)
  );

endmodule
