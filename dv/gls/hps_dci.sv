// DCI front end at gate level: the synthesized netlist behind the interface ports of hps_dci.
module hps_dci (
    input logic                  clk,
    input logic                  rst_n,
          hps_slot_if.sink       slot_bus,
          hps_gen_job_if.sink    job_in,
          hps_pay_if.reader      pay,
          hps_gen_cons_if.client cons,
          hps_cbits_if.source    cbits
);

  hps_dci_gates u_gates (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .\slot_bus.slot_start  (slot_bus.slot_start),
      .\slot_bus.slot_loaded (slot_bus.slot_loaded),
      .\slot_bus.slot        (slot_bus.slot),
      .\slot_bus.fill_bank   (slot_bus.fill_bank),
      .\slot_bus.kill        (slot_bus.kill),
      .\job_in.valid         (job_in.valid),
      .\job_in.job           (job_in.job),
      .\job_in.ready         (job_in.ready),
      .\pay.rd_en            (pay.rd_en),
      .\pay.rd_entry         (pay.rd_entry),
      .\pay.rd_word          (pay.rd_word),
      .\pay.rd_data          (pay.rd_data),
      .\pay.release_valid    (pay.release_valid),
      .\pay.release_entry    (pay.release_entry),
      .\cons.req_valid       (cons.req_valid),
      .\cons.req             (cons.req),
      .\cons.req_ready       (cons.req_ready),
      .\cons.rsp_valid       (cons.rsp_valid),
      .\cons.rsp             (cons.rsp),
      .\cons.rsp_ready       (cons.rsp_ready),
      .\cons.flush           (cons.flush),
      .\cbits.valid          (cbits.valid),
      .\cbits.job            (cbits.job),
      .\cbits.cbits          (cbits.cbits),
      .\cbits.cons           (cbits.cons),
      .\cbits.blk            (cbits.blk),
      .\cbits.block          (cbits.block),
      .\cbits.last           (cbits.last),
      .\cbits.ready          (cbits.ready)
  );

endmodule
