// A UCI push always finds a free payload entry (m131). hps_regs and hps_slot
// are connected as in hps_top: one host interface, the same strobe and one
// reset. The reset is asserted in the first cycle; every other input is free.
module hps_slot_entry_check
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
  hps_gen_job_if gen_job ();
  hps_srch_job_if srch_job ();
  hps_rpt_if gen_rpt ();
  hps_rpt_if srch_rpt ();
  hps_rpt_if rpt_out ();
  hps_pay_if pay ();

  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  hps_regs u_regs (
      .clk, .rst_n, .slot_strobe, .psel, .penable, .pwrite, .paddr, .pwdata, .pstrb, .pprot,
      .prdata, .pready, .pslverr, .irq,
      .slot_bus (slot_bus.sink),
      .host     (host.regs),
      .cfg_gen  (cfg_gen.bank),
      .cfg_srch (cfg_srch.bank),
      .stop_bank(stop_bank.bank),
      .csr      (csr.regs)
  );

  hps_slot u_slot (
      .clk, .rst_n, .slot_strobe,
      .host    (host.slot),
      .cfg_gen (cfg_gen.reader),
      .cfg_srch(cfg_srch.reader),
      .pay     (pay.store),
      .slot_bus(slot_bus.source),
      .gen_job (gen_job.source),
      .srch_job(srch_job.source),
      .gen_rpt (gen_rpt.sink),
      .srch_rpt(srch_rpt.sink),
      .rpt_out (rpt_out.source)
  );

  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  always_comb if (first) assume (!rst_n);

  always_comb begin
    if (!first) begin
      a_free_flag : assert (u_slot.pay_free == !(&u_slot.pay_held));
      a_entry_free : assert (!(u_slot.uci_push && (&u_slot.pay_held)));
      c_uci_push : cover (u_slot.uci_push);
    end
  end

endmodule
