// Testbench checkers bound to the ports of the block.

bind hps_top hps_tb_axis_chk #(
    .Name("s_axis_llr"),
    .DataW(hps_pkg::LlrTdataW),
    .UserW(hps_pkg::LlrTuserW),
    .BlockDrives(1'b0)
) u_chk_llr (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(s_axis_llr_tvalid),
    .tready(s_axis_llr_tready),
    .tdata (s_axis_llr_tdata),
    .tuser (s_axis_llr_tuser),
    .tlast (s_axis_llr_tlast)
);

bind hps_top hps_tb_axis_chk #(
    .Name("m_axis_sym"),
    .DataW(hps_pkg::SymTdataW),
    .UserW(hps_pkg::SymTuserW),
    .BlockDrives(1'b1)
) u_chk_sym (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_axis_sym_tvalid),
    .tready(m_axis_sym_tready),
    .tdata (m_axis_sym_tdata),
    .tuser (m_axis_sym_tuser),
    .tlast (m_axis_sym_tlast)
);

bind hps_top hps_tb_axis_chk #(
    .Name("m_axis_rpt"),
    .DataW(hps_pkg::RptW),
    .UserW(1),
    .BlockDrives(1'b1)
) u_chk_rpt (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(m_axis_rpt_tvalid),
    .tready(m_axis_rpt_tready),
    .tdata (m_axis_rpt_tdata),
    .tuser (1'b0),
    .tlast (m_axis_rpt_tlast)
);

bind hps_top hps_tb_apb_chk u_chk_apb (
    .clk        (clk),
    .rst_n      (rst_n),
    .slot_strobe(slot_strobe),
    .psel       (psel),
    .penable    (penable),
    .pready     (pready),
    .pslverr    (pslverr),
    .slot_loaded(slot_bus.slot_loaded || host.slot_load_armed)
);

bind hps_top hps_tb_inv_chk u_chk_inv (
    .clk              (clk),
    .rst_n            (rst_n),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .m_axis_rpt_tvalid(m_axis_rpt_tvalid),
    .m_axis_rpt_tready(m_axis_rpt_tready),
    .m_axis_rpt_tdata (m_axis_rpt_tdata),
    .m_axis_rpt_tlast (m_axis_rpt_tlast),
    .slot_start       (slot_bus.slot_start),
    .slot_loaded      (slot_bus.slot_loaded),
    .slot             (slot_bus.slot),
    .epoch            (host.epoch)
);

bind hps_top hps_tb_reset_chk u_chk_reset (
    .clk              (clk),
    .rst_n            (rst_n),
    .slot_strobe      (slot_strobe),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .pready           (pready),
    .pslverr          (pslverr),
    .s_axis_llr_tvalid(s_axis_llr_tvalid),
    .s_axis_llr_tready(s_axis_llr_tready),
    .s_axis_llr_tlast (s_axis_llr_tlast),
    .m_axis_sym_tvalid(m_axis_sym_tvalid),
    .m_axis_sym_tready(m_axis_sym_tready),
    .m_axis_sym_tlast (m_axis_sym_tlast),
    .m_axis_rpt_tvalid(m_axis_rpt_tvalid),
    .m_axis_rpt_tready(m_axis_rpt_tready),
    .m_axis_rpt_tlast (m_axis_rpt_tlast),
    .irq              (irq)
);
