// PDCCH polar subsystem: generate chain, receive buffer, two list decoder cores and control.
module hps_top
  import hps_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic slot_strobe,

    // APB4
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [  ApbAddrW-1:0] paddr,
    input  logic [  ApbDataW-1:0] pwdata,
    input  logic [ApbDataW/8-1:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [  ApbDataW-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // LLR STREAM IN
    input  logic                 s_axis_llr_tvalid,
    output logic                 s_axis_llr_tready,
    input  logic [LlrTdataW-1:0] s_axis_llr_tdata,
    input  logic [LlrTuserW-1:0] s_axis_llr_tuser,
    input  logic                 s_axis_llr_tlast,

    // SYMBOL STREAM OUT
    output logic                 m_axis_sym_tvalid,
    input  logic                 m_axis_sym_tready,
    output logic [SymTdataW-1:0] m_axis_sym_tdata,
    output logic [SymTuserW-1:0] m_axis_sym_tuser,
    output logic                 m_axis_sym_tlast,

    // REPORT STREAM OUT
    output logic            m_axis_rpt_tvalid,
    input  logic            m_axis_rpt_tready,
    output logic [RptW-1:0] m_axis_rpt_tdata,
    output logic            m_axis_rpt_tlast,

    output logic irq
);

  // RESET
  // Every unit takes its own copy two cycles after the port, so the units
  // leave reset together and no unit reads rst_n itself.
  localparam int unsigned ResetCopies = 12;

  logic [ResetCopies-1:0] unit_rst_n;
  logic regs_rst_n;
  logic slot_rst_n;
  logic dci_rst_n;
  logic cons_rst_n;
  logic enc_rst_n;
  logic rm_rst_n;
  logic chan_rst_n;
  logic llrbuf_rst_n;
  logic srch_rst_n;
  logic rr_rst_n;
  logic scl0_rst_n;
  logic scl1_rst_n;

  hps_reset_stage #(
      .Copies(ResetCopies)
  ) u_reset (
      .clk       (clk),
      .rst_n     (rst_n),
      .unit_rst_n(unit_rst_n)
  );

  assign {regs_rst_n, slot_rst_n, dci_rst_n, cons_rst_n, enc_rst_n, rm_rst_n, chan_rst_n,
          llrbuf_rst_n, srch_rst_n, rr_rst_n, scl0_rst_n, scl1_rst_n} = unit_rst_n;

  // PORT GATING
  // The units leave reset two cycles after the port, so the port handshakes
  // are masked by rst_n itself and no transfer is offered or taken in a
  // reset cycle.
  logic strobe_in;
  logic psel_in;
  logic regs_pready;
  logic llr_tvalid_in;
  logic llrbuf_tready;
  logic chan_sym_tvalid;
  logic chan_sym_tlast;
  logic sym_tready_in;

  assign strobe_in = rst_n && slot_strobe;
  assign psel_in = rst_n && psel;
  assign pready = rst_n && regs_pready;
  assign llr_tvalid_in = rst_n && s_axis_llr_tvalid;
  assign s_axis_llr_tready = rst_n && llrbuf_tready;
  assign m_axis_sym_tvalid = rst_n && chan_sym_tvalid;
  assign m_axis_sym_tlast = m_axis_sym_tvalid && chan_sym_tlast;
  assign sym_tready_in = rst_n && m_axis_sym_tready;

  // INTERFACES
  hps_slot_if slot_bus ();
  hps_host_if host ();
  hps_cfg_if cfg_gen ();
  hps_cfg_if cfg_srch ();
  hps_stop_if stop_bus ();
  hps_csr_if csr ();
  hps_gen_job_if gen_job ();
  hps_srch_job_if srch_job ();
  hps_gen_cons_if cons_gen ();
  hps_pay_if pay ();
  hps_cons_if cons_srch ();
  hps_cbits_if cbits ();
  hps_cw_if codeword ();
  hps_sym_if sym ();
  hps_llr_wr_if loop_wr ();
  hps_llr_rd_if llr_rd0 ();
  hps_llr_rd_if llr_rd1 ();
  hps_llr_rd_if llr_rd2 ();
  hps_llr_rd_if llr_rd3 ();
  hps_dec_cmd_if dec_cmd ();
  hps_dec_cmd_if core_cmd0 ();
  hps_dec_cmd_if core_cmd1 ();
  hps_missing_if llr_missing ();
  hps_chbuf_if chbuf0 ();
  hps_chbuf_if chbuf1 ();
  hps_core_result_if result0 ();
  hps_core_result_if result1 ();
  hps_rpt_if gen_rpt ();
  hps_rpt_if srch_rpt ();
  hps_rpt_if rpt_out ();

  // CONTROL
  hps_regs u_regs (
      .clk        (clk),
      .rst_n      (regs_rst_n),
      .slot_strobe(strobe_in),
      .psel       (psel_in),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (regs_pready),
      .pslverr    (pslverr),
      .irq        (irq),
      .slot_bus   (slot_bus.sink),
      .host       (host.regs),
      .cfg_gen    (cfg_gen.bank),
      .cfg_srch   (cfg_srch.bank),
      .stop_bank  (stop_bus.bank),
      .csr        (csr.regs)
  );

  hps_slot u_slot (
      .clk        (clk),
      .rst_n      (slot_rst_n),
      .slot_strobe(strobe_in),
      .host       (host.slot),
      .cfg_gen    (cfg_gen.reader),
      .cfg_srch   (cfg_srch.reader),
      .pay        (pay.store),
      .slot_bus   (slot_bus.source),
      .gen_job    (gen_job.source),
      .srch_job   (srch_job.source),
      .gen_rpt    (gen_rpt.sink),
      .srch_rpt   (srch_rpt.sink),
      .rpt_out    (rpt_out.source)
  );

  assign m_axis_rpt_tvalid = rst_n && rpt_out.valid;
  assign m_axis_rpt_tdata = rpt_out.data;
  assign m_axis_rpt_tlast = m_axis_rpt_tvalid && rpt_out.last;
  assign rpt_out.ready = rst_n && m_axis_rpt_tready;

  // GENERATE CHAIN
  hps_dci u_dci (
      .clk     (clk),
      .rst_n   (dci_rst_n),
      .slot_bus(slot_bus.sink),
      .job_in  (gen_job.sink),
      .pay     (pay.reader),
      .cons    (cons_gen.client),
      .cbits   (cbits.source)
  );

  hps_cons u_cons (
      .clk      (clk),
      .rst_n    (cons_rst_n),
      .gen_port (cons_gen.server),
      .srch_port(cons_srch.server)
  );

  hps_enc u_enc (
      .clk     (clk),
      .rst_n   (enc_rst_n),
      .slot_bus(slot_bus.sink),
      .cbits   (cbits.sink),
      .codeword(codeword.source)
  );

  hps_rm u_rm (
      .clk     (clk),
      .rst_n   (rm_rst_n),
      .slot_bus(slot_bus.sink),
      .codeword(codeword.sink),
      .sym     (sym.source)
  );

  hps_chan u_chan (
      .clk              (clk),
      .rst_n            (chan_rst_n),
      .slot_bus         (slot_bus.sink),
      .csr              (csr.chan),
      .sym              (sym.sink),
      .m_axis_sym_tvalid(chan_sym_tvalid),
      .m_axis_sym_tready(sym_tready_in),
      .m_axis_sym_tdata (m_axis_sym_tdata),
      .m_axis_sym_tuser (m_axis_sym_tuser),
      .m_axis_sym_tlast (chan_sym_tlast),
      .loop_wr          (loop_wr.source),
      .rpt              (gen_rpt.source)
  );

  // RECEIVE BUFFER
  hps_llrbuf u_llrbuf (
      .clk              (clk),
      .rst_n            (llrbuf_rst_n),
      .slot_bus         (slot_bus.sink),
      .csr              (csr.llrbuf),
      .s_axis_llr_tvalid(llr_tvalid_in),
      .s_axis_llr_tready(llrbuf_tready),
      .s_axis_llr_tdata (s_axis_llr_tdata),
      .s_axis_llr_tuser (s_axis_llr_tuser),
      .s_axis_llr_tlast (s_axis_llr_tlast),
      .loop_wr          (loop_wr.sink),
      .rd0              (llr_rd0.slave),
      .rd1              (llr_rd1.slave),
      .rd2              (llr_rd2.slave),
      .rd3              (llr_rd3.slave)
  );

  // SEARCH
  hps_srch u_srch (
      .clk       (clk),
      .rst_n     (srch_rst_n),
      .slot_bus  (slot_bus.sink),
      .job_in    (srch_job.sink),
      .cons      (cons_srch.client),
      .dec_cmd   (dec_cmd.source),
      .stop_rd   (stop_bus.reader),
      .result0   (result0.sink),
      .result1   (result1.sink),
      .missing_in(llr_missing.sink),
      .rpt       (srch_rpt.source)
  );

  hps_rr u_rr (
      .clk        (clk),
      .rst_n      (rr_rst_n),
      .slot_bus   (slot_bus.sink),
      .cmd_in     (dec_cmd.sink),
      .rd0        (llr_rd0.master),
      .rd1        (llr_rd1.master),
      .rd2        (llr_rd2.master),
      .rd3        (llr_rd3.master),
      .chbuf0     (chbuf0.writer),
      .chbuf1     (chbuf1.writer),
      .core_cmd0  (core_cmd0.source),
      .core_cmd1  (core_cmd1.source),
      .missing_out(llr_missing.source)
  );

  // DECODER CORES
  hps_scl u_scl0 (
      .clk     (clk),
      .rst_n   (scl0_rst_n),
      .slot_bus(slot_bus.sink),
      .chbuf   (chbuf0.core),
      .cmd     (core_cmd0.sink),
      .result  (result0.source)
  );

  hps_scl u_scl1 (
      .clk     (clk),
      .rst_n   (scl1_rst_n),
      .slot_bus(slot_bus.sink),
      .chbuf   (chbuf1.core),
      .cmd     (core_cmd1.sink),
      .result  (result1.source)
  );

endmodule
