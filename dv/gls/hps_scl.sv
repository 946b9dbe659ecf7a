// List decoder core at gate level: the synthesized netlist behind the interface ports of hps_scl.
module hps_scl (
    input logic                     clk,
    input logic                     rst_n,
          hps_slot_if.sink          slot_bus,
          hps_chbuf_if.core         chbuf,
          hps_dec_cmd_if.sink       cmd,
          hps_core_result_if.source result
);

  hps_scl_gates u_gates (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .\slot_bus.slot_start  (slot_bus.slot_start),
      .\slot_bus.slot_loaded (slot_bus.slot_loaded),
      .\slot_bus.slot        (slot_bus.slot),
      .\slot_bus.fill_bank   (slot_bus.fill_bank),
      .\slot_bus.kill        (slot_bus.kill),
      .\chbuf.spare_free     (chbuf.spare_free),
      .\chbuf.clear          (chbuf.clear),
      .\chbuf.wr_en          (chbuf.wr_en),
      .\chbuf.wr_accumulate  (chbuf.wr_accumulate),
      .\chbuf.wr_mask        (chbuf.wr_mask),
      .\chbuf.wr_addr        (chbuf.wr_addr),
      .\chbuf.wr_data        (chbuf.wr_data),
      .\cmd.valid            (cmd.valid),
      .\cmd.cmd              (cmd.cmd),
      .\cmd.ready            (cmd.ready),
      .\result.valid         (result.valid),
      .\result.result        (result.result),
      .\result.ready         (result.ready)
  );

endmodule
