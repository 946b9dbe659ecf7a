// APB4 register file: control, configuration banks, job staging, counters and interrupt.
module hps_regs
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
    output logic                  irq,

    hps_slot_if.sink slot_bus,
    hps_host_if.regs host,
    hps_cfg_if.bank  cfg_gen,
    hps_cfg_if.bank  cfg_srch,
    hps_stop_if.bank stop_bank,
    hps_csr_if.regs  csr
);

  localparam int unsigned HoldW = $clog2(StrobeHoldCycles);
  localparam int unsigned CountW = 32;
  localparam int unsigned ReqWordW = ApbAddrW - 2;
  localparam int unsigned UeShift = $clog2(UeStride);
  localparam int unsigned StopBinShift = $clog2(StopBinStride);
  localparam int unsigned StopAlShift = $clog2(StopAlStride);
  localparam int unsigned StopTopShift = StopAlShift + AlCodeW;  // one bank spans 0x200
  localparam int unsigned PayWordW = $clog2(UciPayloadRegs);
  localparam logic [ApbAddrW-1:0] RegUciPayloadEnd = RegUciPayload + ApbAddrW'(4 * UciPayloadRegs);

  typedef enum logic [3:0] {
    AreaNone,
    AreaCtrl,
    AreaGenDesc,
    AreaGenPush,
    AreaSrchDesc,
    AreaSrchPush,
    AreaUciPayload,
    AreaShadow,
    AreaActive,
    AreaStopShadow,
    AreaStopActive
  } area_e;

  // ADDRESS DECODE
  function automatic area_e area_of(input logic [ReqWordW-1:0] word);
    logic [ApbAddrW-1:0] byte_addr;
    logic [UeShift-3:0] ue_word;
    al_code_t stop_al;
    logic [1:0] stop_point;
    logic ue_fits;
    logic stop_fits;
    logic [ApbAddrW-UeShift-UeW-1:0] ue_region;
    logic [ApbAddrW-StopTopShift-1:0] stop_region;

    byte_addr = {word, 2'b00};
    ue_region = byte_addr[ApbAddrW-1:UeShift+UeW];
    stop_region = byte_addr[ApbAddrW-1:StopTopShift];
    ue_word = byte_addr[UeShift-1:2];
    stop_al = byte_addr[StopAlShift+:AlCodeW];
    stop_point = byte_addr[StopBinShift-1:2];
    ue_fits = 32'(ue_word) < UeWords;
    stop_fits = 32'(stop_al) < AlNum && 32'(stop_point) < StopPoints;

    if (byte_addr <= RegHitsDroppedCount) return AreaCtrl;
    if (byte_addr >= RegGenDesc && byte_addr < RegGenPush) return AreaGenDesc;
    if (byte_addr == RegGenPush) return AreaGenPush;
    if (byte_addr >= RegSrchDesc && byte_addr < RegSrchPush) return AreaSrchDesc;
    if (byte_addr == RegSrchPush) return AreaSrchPush;
    if (byte_addr >= RegUciPayload && byte_addr < RegUciPayloadEnd) return AreaUciPayload;
    if (ue_region == RegShadowUe[ApbAddrW-1:UeShift+UeW] && ue_fits) return AreaShadow;
    if (ue_region == RegActiveUe[ApbAddrW-1:UeShift+UeW] && ue_fits) return AreaActive;
    if (stop_region == RegShadowStop[ApbAddrW-1:StopTopShift] && stop_fits) return AreaStopShadow;
    if (stop_region == RegActiveStop[ApbAddrW-1:StopTopShift] && stop_fits) return AreaStopActive;
    return AreaNone;
  endfunction

  // REQUEST CAPTURE
  // The request is copied in every cycle of psel, as APB4 keeps it stable for
  // the whole access, so decode and write data start from flops. The copy runs
  // in the access phase as well and has no reset, because psel is masked at
  // the top while rst_n is low and a setup phase in a reset cycle is not seen.
  logic [ReqWordW-1:0] req_word;
  logic req_write;
  logic [ApbDataW-1:0] req_wdata;
  logic [ApbDataW/8-1:0] req_strb;
  area_e req_area;
  logic [ApbAddrW-1:0] req_addr;

  always_ff @(posedge clk) begin
    if (psel) begin
      req_word  <= paddr[ApbAddrW-1:2];
      req_write <= pwrite;
      req_wdata <= pwdata;
      req_strb  <= pstrb;
      req_area  <= area_of(paddr[ApbAddrW-1:2]);
    end
  end

  assign req_addr = {req_word, 2'b00};

  // STROBE HOLD
  logic [HoldW-1:0] hold_count;
  logic hold;

  // No access is taken from the strobe cycle to StrobeHoldCycles - 1 cycles after it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_count <= '0;
    end else if (slot_strobe) begin
      hold_count <= HoldW'(StrobeHoldCycles - 1);
    end else if (hold_count != '0) begin
      hold_count <= hold_count - 1'b1;
    end
  end

  assign hold = slot_strobe || (hold_count != '0);

  // ACCESS CONTROL
  logic ready_q;
  logic error_q;
  logic request;
  logic take;
  logic wr_take;
  logic gen_full;
  logic srch_full;
  logic gen_uci;
  logic gen_refused;
  logic gen_kind_refused;
  logic srch_kind_refused;
  logic kind_refused;
  logic push_full;
  logic push_wait;
  logic abort_wait;
  logic pay_wait;
  logic unmapped;
  logic [ApbDataW-1:0] wr_mask;

  assign request = psel && penable && !ready_q && !hold;
  assign gen_full = 32'(host.gen_count) >= QueueDepth;
  assign srch_full = 32'(host.srch_count) >= QueueDepth;
  assign unmapped = (req_area == AreaNone);

  // A UCI generate push also needs a free payload entry
  assign gen_uci = host.gen_push_desc.kind == KindUci;
  assign gen_refused = gen_full || (gen_uci && !host.pay_free);

  // Kinds not built are refused as an address error, whatever the queue count
  assign gen_kind_refused = host.gen_push_desc.kind == KindReserved;
  assign srch_kind_refused = host.srch_push_desc.kind == KindReserved;
  assign kind_refused = req_write && ((req_area == AreaGenPush && gen_kind_refused) ||
                                      (req_area == AreaSrchPush && srch_kind_refused));
  assign push_full = req_write && !kind_refused &&
                     ((req_area == AreaGenPush && gen_refused) ||
                      (req_area == AreaSrchPush && srch_full));

  // Payload staging writes and UCI pushes wait for the copy of the last push
  assign pay_wait = request && req_write && host.pay_busy &&
                    (req_area == AreaUciPayload || (req_area == AreaGenPush && gen_uci));

  assign host.gen_push_valid = request && req_write && req_area == AreaGenPush && !gen_refused &&
                               !gen_kind_refused && !pay_wait;
  assign host.srch_push_valid = request && req_write && req_area == AreaSrchPush && !srch_full &&
                                !srch_kind_refused;
  assign host.abort_valid = request && req_write && req_area == AreaCtrl && req_addr == RegAbort;
  assign host.abort_slot = req_wdata[SlotW-1:0];

  assign push_wait = (host.gen_push_valid && !host.gen_push_ready) ||
                     (host.srch_push_valid && !host.srch_push_ready);
  assign abort_wait = host.abort_valid && !host.abort_ready;

  assign take = request && !push_wait && !abort_wait && !pay_wait;
  assign wr_take = take && req_write && !unmapped;

  always_comb begin
    for (int lane = 0; lane < ApbDataW / 8; lane++) begin
      wr_mask[8*lane+:8] = {8{req_strb[lane]}};
    end
  end

  // A taken access completes in the next cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
    end else begin
      ready_q <= take;
      error_q <= take && (unmapped || push_full || kind_refused);
    end
  end

  assign pready  = ready_q;
  assign pslverr = error_q;

  // CONTROL REGISTERS
  logic [IrqW-1:0] irq_status;
  logic [IrqW-1:0] irq_enable;
  logic [IrqW-1:0] irq_set;
  logic [SlotW-1:0] slot_load_value;
  logic slot_load_armed;
  logic [SlotW-1:0] commit_target;
  logic commit_armed;
  logic [EpochW-1:0] epoch;
  logic [GainW-1:0] gain;
  logic [CountW-1:0] llr_drop_count;
  logic [CountW-1:0] overrun_count;
  logic [CountW-1:0] late_count;
  logic [CountW-1:0] table_full_count;
  logic [CountW-1:0] hits_dropped_count;
  logic commit_apply;
  logic commit_late;
  logic ctrl_take;

  assign ctrl_take = wr_take && req_area == AreaCtrl;

  function automatic logic [ApbDataW-1:0] merge(input logic [ApbDataW-1:0] current,
                                                input logic [ApbDataW-1:0] data,
                                                input logic [ApbDataW-1:0] mask);
    return (current & ~mask) | (data & mask);
  endfunction

  // Commit at the begin of the target slot, or of the first slot after it
  logic [SlotW-1:0] commit_distance;

  assign commit_distance = slot_diff(host.begin_slot, commit_target);
  assign commit_apply = commit_armed && host.begin_valid && !commit_distance[SlotW-1];
  assign commit_late = commit_apply && host.begin_slot != commit_target;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_target <= '0;
      commit_armed <= 1'b0;
      epoch <= '0;
    end else begin
      if (commit_apply) begin
        commit_armed <= 1'b0;
        epoch <= epoch + 1'b1;
      end
      if (ctrl_take && req_addr == RegCommit) begin
        commit_target <= SlotW'(merge(ApbDataW'(commit_target), req_wdata, wr_mask));
        commit_armed  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_load_value <= '0;
      slot_load_armed <= 1'b0;
    end else begin
      if (host.slot_load_taken) begin
        slot_load_armed <= 1'b0;
      end
      if (ctrl_take && req_addr == RegSlotLoad) begin
        slot_load_value <= SlotW'(merge(ApbDataW'(slot_load_value), req_wdata, wr_mask));
        if (req_strb[ApbDataW/8-1]) begin
          slot_load_armed <= req_wdata[ApbDataW-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain <= GainReset;
      irq_enable <= '0;
    end else begin
      if (ctrl_take && req_addr == RegGain) begin
        gain <= GainW'(merge(ApbDataW'(gain), req_wdata, wr_mask));
      end
      if (ctrl_take && req_addr == RegIrqEnable) begin
        irq_enable <= IrqW'(merge(ApbDataW'(irq_enable), req_wdata, wr_mask));
      end
    end
  end

  // STICKY STATUS
  always_comb begin
    irq_set = '0;
    irq_set[IrqPushFull] = take && push_full;
    irq_set[IrqLlrDrop] = csr.llr_drop;
    irq_set[IrqLateCommit] = commit_late;
    irq_set[IrqOverrun] = host.overrun_event;
    irq_set[IrqAddrError] = take && (unmapped || kind_refused);
    irq_set[IrqTableFull] = host.table_full_event;
    irq_set[IrqHitsDropped] = host.hits_dropped_event;
  end

  // A bit set in the cycle of its clear stays set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else if (ctrl_take && req_addr == RegIrqStatus) begin
      irq_status <= (irq_status & ~(req_wdata[IrqW-1:0] & wr_mask[IrqW-1:0])) | irq_set;
    end else begin
      irq_status <= irq_status | irq_set;
    end
  end

  assign irq = |(irq_status & irq_enable);

  // COUNTERS
  // Both sums and their saturation tests come from flops, so the write and
  // the event only steer the last two selects ahead of the reset gate.
  function automatic logic [CountW-1:0] count_next(input logic [CountW-1:0] count, input logic load,
                                                   input logic [CountW-1:0] load_value,
                                                   input logic event_pulse);
    logic [CountW-1:0] count_step;
    logic [CountW-1:0] load_step;
    count_step = (count == '1) ? count : count + 1'b1;
    load_step  = (load_value == '1) ? load_value : load_value + 1'b1;
    if (load) begin
      return event_pulse ? load_step : load_value;
    end
    return event_pulse ? count_step : count;
  endfunction

  logic load_llr_drop;
  logic load_overrun;
  logic load_late;
  logic load_table_full;
  logic load_hits_dropped;
  logic [CountW-1:0] table_full_write;
  logic [CountW-1:0] hits_dropped_write;

  assign load_llr_drop = ctrl_take && req_addr == RegLlrDropCount;
  assign load_overrun = ctrl_take && req_addr == RegOverrunCount;
  assign load_late = ctrl_take && req_addr == RegLateCount;
  assign load_table_full = ctrl_take && req_addr == RegTableFullCount;
  assign load_hits_dropped = ctrl_take && req_addr == RegHitsDroppedCount;
  assign table_full_write = merge(table_full_count, req_wdata, wr_mask);
  assign hits_dropped_write = merge(hits_dropped_count, req_wdata, wr_mask);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      llr_drop_count <= '0;
      overrun_count <= '0;
      late_count <= '0;
      table_full_count <= '0;
      hits_dropped_count <= '0;
    end else begin
      llr_drop_count <= count_next(
          llr_drop_count, load_llr_drop, merge(llr_drop_count, req_wdata, wr_mask), csr.llr_drop
      );
      overrun_count <= count_next(
          overrun_count, load_overrun, merge(overrun_count, req_wdata, wr_mask), host.overrun_event
      );
      late_count <= count_next(
          late_count, load_late, merge(late_count, req_wdata, wr_mask), host.late_event
      );
      table_full_count <= count_next(
          table_full_count, load_table_full, table_full_write, host.table_full_event
      );
      hits_dropped_count <= count_next(
          hits_dropped_count, load_hits_dropped, hits_dropped_write, host.hits_dropped_event
      );
    end
  end

  // CONTROL READ
  logic [ApbDataW-1:0] ctrl_rd_data;

  always_comb begin
    ctrl_rd_data = '0;
    unique case (req_addr)
      RegId: ctrl_rd_data = IdValue;
      RegStatus: begin
        ctrl_rd_data[6:0]  = host.gen_count;
        ctrl_rd_data[14:8] = host.srch_count;
        ctrl_rd_data[16]   = commit_armed;
        ctrl_rd_data[17]   = slot_bus.slot_loaded;
        ctrl_rd_data[18]   = slot_load_armed;
      end
      RegIrqStatus: ctrl_rd_data[IrqW-1:0] = irq_status;
      RegIrqEnable: ctrl_rd_data[IrqW-1:0] = irq_enable;
      RegSlot: ctrl_rd_data[SlotW-1:0] = slot_bus.slot;
      RegSlotLoad: begin
        ctrl_rd_data[SlotW-1:0]  = slot_load_value;
        ctrl_rd_data[ApbDataW-1] = slot_load_armed;
      end
      RegEpoch: ctrl_rd_data[EpochW-1:0] = epoch;
      RegCommit: begin
        ctrl_rd_data[SlotW-1:0]  = commit_target;
        ctrl_rd_data[ApbDataW-1] = commit_armed;
      end
      RegGain: ctrl_rd_data[GainW-1:0] = gain;
      RegLlrDropCount: ctrl_rd_data = llr_drop_count;
      RegOverrunCount: ctrl_rd_data = overrun_count;
      RegLateCount: ctrl_rd_data = late_count;
      RegSequence: ctrl_rd_data = {16'd0, host.srch_seq, host.gen_seq};
      RegTableFullCount: ctrl_rd_data = table_full_count;
      RegHitsDroppedCount: ctrl_rd_data = hits_dropped_count;
      default: ctrl_rd_data = '0;
    endcase
  end

  // STAGING AND BANKS
  logic [3:0] srch_word;
  logic [PayWordW-1:0] pay_word;
  logic [ApbDataW-1:0] gen_rd_data;
  logic [ApbDataW-1:0] srch_rd_data;
  logic [ApbDataW-1:0] pay_rd_data;
  logic [ApbDataW-1:0] bank_rd_data;
  logic [PmBaseW-1:0] stop_rd_data;

  assign srch_word = 4'((req_addr - RegSrchDesc) >> 2);
  assign pay_word  = PayWordW'((req_addr - RegUciPayload) >> 2);

  hps_regs_stage u_stage (
      .clk         (clk),
      .rst_n       (rst_n),
      .gen_wr_en   (wr_take && req_area == AreaGenDesc),
      .srch_wr_en  (wr_take && req_area == AreaSrchDesc),
      .wr_word     (req_area == AreaGenDesc ? 4'(req_addr[4:2]) : srch_word),
      .wr_data     (req_wdata),
      .wr_mask     (wr_mask),
      .rd_word     (req_area == AreaGenDesc ? 4'(req_addr[4:2]) : srch_word),
      .gen_rd_data (gen_rd_data),
      .srch_rd_data(srch_rd_data),
      .pay_wr_en   (wr_take && req_area == AreaUciPayload),
      .pay_word    (pay_word),
      .pay_rd_data (pay_rd_data),
      .uci_payload (host.uci_payload),
      .gen_desc    (host.gen_push_desc),
      .srch_desc   (host.srch_push_desc)
  );

  hps_regs_bank u_bank (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (wr_take && req_area == AreaShadow),
      .wr_ue      (req_addr[UeShift+:UeW]),
      .wr_word    (req_addr[UeShift-1:2]),
      .wr_data    (req_wdata),
      .wr_mask    (wr_mask),
      .rd_active  (req_area == AreaActive),
      .rd_parity  (epoch[0]),
      .rd_ue      (req_addr[UeShift+:UeW]),
      .rd_word    (req_addr[UeShift-1:2]),
      .rd_data    (bank_rd_data),
      .copy       (commit_apply),
      .copy_parity(~epoch[0]),
      .cfg_gen    (cfg_gen),
      .cfg_srch   (cfg_srch)
  );

  hps_regs_stop u_stop (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (wr_take && req_area == AreaStopShadow),
      .wr_al      (req_addr[StopAlShift+:AlCodeW]),
      .wr_bin     (req_addr[StopBinShift+:StopKBinW]),
      .wr_point   (req_addr[StopBinShift-1:2]),
      .wr_data    (req_wdata[PmBaseW-1:0]),
      .wr_mask    (wr_mask[PmBaseW-1:0]),
      .rd_active  (req_area == AreaStopActive),
      .rd_parity  (epoch[0]),
      .rd_al      (req_addr[StopAlShift+:AlCodeW]),
      .rd_bin     (req_addr[StopBinShift+:StopKBinW]),
      .rd_point   (req_addr[StopBinShift-1:2]),
      .rd_data    (stop_rd_data),
      .copy       (commit_apply),
      .copy_parity(~epoch[0]),
      .stop_bank  (stop_bank)
  );

  // READ DATA
  logic [ApbDataW-1:0] read_data;
  logic [ApbDataW-1:0] rdata_q;

  always_comb begin
    unique case (req_area)
      AreaCtrl: read_data = ctrl_rd_data;
      AreaGenDesc: read_data = gen_rd_data;
      AreaSrchDesc: read_data = srch_rd_data;
      AreaUciPayload: read_data = pay_rd_data;
      AreaShadow, AreaActive: read_data = bank_rd_data;
      AreaStopShadow, AreaStopActive: read_data = ApbDataW'(stop_rd_data);
      default: read_data = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rdata_q <= '0;
    end else if (take && !req_write) begin
      rdata_q <= read_data;
    end
  end

  assign prdata = rdata_q;

  // OUTPUTS TO THE SLOT SEQUENCER
  assign host.slot_load_armed = slot_load_armed;
  assign host.slot_load_value = slot_load_value;
  assign host.epoch = epoch;
  assign csr.gain = gain;

  // Protection attributes and the byte offset within a word are not used
  logic unused_inputs;
  assign unused_inputs = ^{pprot, paddr[1:0]};

endmodule
