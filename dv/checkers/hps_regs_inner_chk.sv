module hps_regs_inner_chk
  import hps_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Checking starts with the port checker bound beside this one
    input logic checking,

    input logic                pwrite,
    input logic [ApbAddrW-1:0] paddr,
    input logic [ApbDataW-1:0] pwdata,
    input logic                pready,
    input logic                pslverr,
    input logic                irq,
    input logic                begin_valid,
    input logic                gen_push,
    input gen_desc_t           gen_desc,
    input logic                srch_push,
    input srch_desc_t          srch_desc,

    input logic [  IrqW-1:0] irq_status,
    input logic [  IrqW-1:0] irq_enable,
    input logic [EpochW-1:0] epoch,
    input logic              commit_apply,
    input logic              commit_armed
);

  default clocking cb @(posedge clk);
  endclocking

  // COMMIT AND EPOCH
  commit_at_begin :
  assert property (disable iff (!checking) commit_apply |-> begin_valid && commit_armed);

  epoch_steps_at_commit :
  assert property (disable iff (!checking) commit_apply |=> epoch == $past(epoch) + 1'b1);

  epoch_stable_otherwise :
  assert property (disable iff (!checking) !commit_apply |=> epoch == $past(epoch));

  // SEARCH PUSH FORMS
  uci_search_push_no_candidates :
  assert property (disable iff (!checking) srch_push && srch_desc.kind == KindUci |->
                   srch_desc.count == '0 && srch_desc.cce == '0);

  pdcch_search_push_no_uci_fields :
  assert property (disable iff (!checking) srch_push && srch_desc.kind == KindPdcch |->
                   srch_desc.a == '0 && srch_desc.e == '0 && srch_desc.llr_word == '0);

  reserved_search_push_refused :
  assert property (disable iff (!checking) srch_push |-> srch_desc.kind != KindReserved);

  pbch_search_push_no_other_fields :
  assert property (disable iff (!checking) srch_push && srch_desc.kind == KindPbch |->
                   srch_desc.ue == '0 && srch_desc.a == '0 && srch_desc.e == '0 &&
                   srch_desc.count == '0 && srch_desc.cce == '0);

  // GENERATE PUSH FORMS
  reserved_generate_push_refused :
  assert property (disable iff (!checking) gen_push |-> gen_desc.kind != KindReserved);

  pbch_generate_push_no_other_fields :
  assert property (disable iff (!checking) gen_push && gen_desc.kind == KindPbch |->
                   gen_desc.payload == '0 && gen_desc.a == '0 && gen_desc.rnti == '0 &&
                   gen_desc.ue == '0 && gen_desc.al == '0 && gen_desc.cce == '0 &&
                   gen_desc.e == '0 && gen_desc.pay_entry == '0);

  other_generate_push_no_pbch_fields :
  assert property (disable iff (!checking) gen_push && gen_desc.kind != KindPbch |->
                   gen_desc.pbch == '0);

  // INTERRUPT
  irq_is_enabled_status :
  assert property (disable iff (!checking) irq == |(irq_status & irq_enable));

  // A sticky bit falls only by a W1C write with that bit set, seen in the
  // cycle the write completes
  logic [IrqW-1:0] irq_status_q;
  logic [IrqW-1:0] irq_fallen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= irq_status;
    end
  end

  assign irq_fallen = irq_status_q & ~irq_status;

  irq_cleared_by_write :
  assert property (disable iff (!checking) irq_fallen != '0 |-> pready && pwrite && !pslverr &&
                   paddr[ApbAddrW-1:2] == RegIrqStatus[ApbAddrW-1:2] &&
                   (irq_fallen & ~pwdata[IrqW-1:0]) == '0);

endmodule
