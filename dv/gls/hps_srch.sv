// Search controller at gate level: the synthesized netlist behind the interface ports of hps_srch.
module hps_srch #(
    // The netlist is synthesized with the default, the checker bind reads it
    parameter int unsigned Jobs = hps_srch_pkg::SrchJobs
) (
    input logic clk,
    input logic rst_n,

    hps_slot_if.sink        slot_bus,
    hps_srch_job_if.sink    job_in,
    hps_cons_if.client      cons,
    hps_dec_cmd_if.source   dec_cmd,
    hps_stop_if.reader      stop_rd,
    hps_core_result_if.sink result0,
    hps_core_result_if.sink result1,
    hps_missing_if.sink     missing_in,
    hps_rpt_if.source       rpt
);

  hps_srch_gates u_gates (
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
      .\cons.req_valid       (cons.req_valid),
      .\cons.req             (cons.req),
      .\cons.req_ready       (cons.req_ready),
      .\cons.rsp_valid       (cons.rsp_valid),
      .\cons.rsp             (cons.rsp),
      .\cons.rsp_ready       (cons.rsp_ready),
      .\cons.flush           (cons.flush),
      .\dec_cmd.valid        (dec_cmd.valid),
      .\dec_cmd.cmd          (dec_cmd.cmd),
      .\dec_cmd.ready        (dec_cmd.ready),
      .\stop_rd.parity       (stop_rd.parity),
      .\stop_rd.al           (stop_rd.al),
      .\stop_rd.k_bin        (stop_rd.k_bin),
      .\stop_rd.threshold    (stop_rd.threshold),
      .\result0.valid        (result0.valid),
      .\result0.result       (result0.result),
      .\result0.ready        (result0.ready),
      .\result1.valid        (result1.valid),
      .\result1.result       (result1.result),
      .\result1.ready        (result1.ready),
      .\missing_in.valid     (missing_in.valid),
      .\missing_in.entry     (missing_in.entry),
      .\missing_in.missing   (missing_in.missing),
      .\rpt.valid            (rpt.valid),
      .\rpt.data             (rpt.data),
      .\rpt.last             (rpt.last),
      .\rpt.ready            (rpt.ready)
  );

endmodule
