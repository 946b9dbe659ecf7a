// Channel unit at gate level: the synthesized netlist behind the interface ports of hps_chan.
module hps_chan
  import hps_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
           hps_slot_if.sink                     slot_bus,
           hps_csr_if.chan                      csr,
           hps_sym_if.sink                      sym,
    output logic                                m_axis_sym_tvalid,
    input  logic                                m_axis_sym_tready,
    output logic                [SymTdataW-1:0] m_axis_sym_tdata,
    output logic                [SymTuserW-1:0] m_axis_sym_tuser,
    output logic                                m_axis_sym_tlast,
           hps_llr_wr_if.source                 loop_wr,
           hps_rpt_if.source                    rpt
);

  hps_chan_gates u_gates (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .m_axis_sym_tvalid     (m_axis_sym_tvalid),
      .m_axis_sym_tready     (m_axis_sym_tready),
      .m_axis_sym_tdata      (m_axis_sym_tdata),
      .m_axis_sym_tuser      (m_axis_sym_tuser),
      .m_axis_sym_tlast      (m_axis_sym_tlast),
      .\slot_bus.slot_start  (slot_bus.slot_start),
      .\slot_bus.slot_loaded (slot_bus.slot_loaded),
      .\slot_bus.slot        (slot_bus.slot),
      .\slot_bus.fill_bank   (slot_bus.fill_bank),
      .\slot_bus.kill        (slot_bus.kill),
      .\csr.gain             (csr.gain),
      .\sym.valid            (sym.valid),
      .\sym.beat             (sym.beat),
      .\sym.ready            (sym.ready),
      .\loop_wr.valid        (loop_wr.valid),
      .\loop_wr.addr         (loop_wr.addr),
      .\loop_wr.data         (loop_wr.data),
      .\loop_wr.ready        (loop_wr.ready),
      .\loop_wr.clear_valid  (loop_wr.clear_valid),
      .\loop_wr.clear_bank   (loop_wr.clear_bank),
      .\loop_wr.clear_first  (loop_wr.clear_first),
      .\loop_wr.clear_last   (loop_wr.clear_last),
      .\rpt.valid            (rpt.valid),
      .\rpt.data             (rpt.data),
      .\rpt.last             (rpt.last),
      .\rpt.ready            (rpt.ready)
  );

endmodule
