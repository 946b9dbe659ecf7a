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
    hps_csr_if.regs  csr
);

  localparam int unsigned HoldW = $clog2(StrobeHoldCycles);
  localparam int unsigned CountW = 32;
  localparam int unsigned UeShift = $clog2(UeStride);

  typedef enum logic [2:0] {
    AreaNone,
    AreaCtrl,
    AreaGenDesc,
    AreaGenPush,
    AreaSrchDesc,
    AreaSrchPush,
    AreaShadow,
    AreaActive
  } area_e;

  // ADDRESS DECODE
  logic [ApbAddrW-1:0] byte_addr;
  area_e area;
  logic [3:0] word_index;
  logic [UeW-1:0] ue_index;
  logic [2:0] ue_word;
  logic ctrl_hit;

  assign byte_addr = {paddr[ApbAddrW-1:2], 2'b00};
  assign ue_index  = byte_addr[UeShift+:UeW];
  assign ue_word   = byte_addr[UeShift-1:2];

  always_comb begin
    area = AreaNone;
    word_index = '0;
    ctrl_hit = byte_addr <= RegSequence;
    if (ctrl_hit) begin
      area = AreaCtrl;
    end else if (byte_addr >= RegGenDesc && byte_addr < RegGenPush) begin
      area = AreaGenDesc;
      word_index = 4'(byte_addr[4:2]);
    end else if (byte_addr == RegGenPush) begin
      area = AreaGenPush;
    end else if (byte_addr >= RegSrchDesc && byte_addr < RegSrchPush) begin
      area = AreaSrchDesc;
      word_index = 4'((byte_addr - RegSrchDesc) >> 2);
    end else if (byte_addr == RegSrchPush) begin
      area = AreaSrchPush;
    end else if (byte_addr[ApbAddrW-1:8] == RegShadowUe[ApbAddrW-1:8] && 32'(ue_word) < UeWords) begin
      area = AreaShadow;
    end else if (byte_addr[ApbAddrW-1:8] == RegActiveUe[ApbAddrW-1:8] && 32'(ue_word) < UeWords) begin
      area = AreaActive;
    end
  end

  // ACCESS CONTROL
  logic [HoldW-1:0] hold_count;
  logic hold;
  logic access;
  logic gen_full;
  logic srch_full;
  logic push_full;
  logic push_wait;
  logic abort_wait;
  logic unmapped;
  logic done;
  logic wr_done;
  logic [ApbDataW-1:0] wr_mask;

  // Strobe processing lasts StrobeHoldCycles cycles from the strobe cycle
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
  assign access = rst_n && psel && penable && !hold;
  assign gen_full = 32'(host.gen_count) >= QueueDepth;
  assign srch_full = 32'(host.srch_count) >= QueueDepth;
  assign push_full = pwrite && ((area == AreaGenPush && gen_full) || (area == AreaSrchPush && srch_full));
  assign unmapped = (area == AreaNone);

  assign host.gen_push_valid = access && pwrite && area == AreaGenPush && !gen_full;
  assign host.srch_push_valid = access && pwrite && area == AreaSrchPush && !srch_full;
  assign host.abort_valid = access && pwrite && area == AreaCtrl && byte_addr == RegAbort;
  assign host.abort_slot = pwdata[SlotW-1:0];

  assign push_wait = (host.gen_push_valid && !host.gen_push_ready) ||
                     (host.srch_push_valid && !host.srch_push_ready);
  assign abort_wait = host.abort_valid && !host.abort_ready;

  assign done = access && !push_wait && !abort_wait;
  assign wr_done = done && pwrite && !unmapped;
  assign pready = done;
  assign pslverr = done && (unmapped || push_full);

  always_comb begin
    for (int lane = 0; lane < ApbDataW / 8; lane++) begin
      wr_mask[8*lane+:8] = {8{pstrb[lane]}};
    end
  end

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
  logic commit_apply;
  logic commit_late;

  function automatic logic wr_ctrl(input logic [ApbAddrW-1:0] addr,
                                   input logic [ApbAddrW-1:0] reg_addr, input logic is_done,
                                   input area_e which);
    return is_done && which == AreaCtrl && addr == reg_addr;
  endfunction

  function automatic logic [CountW-1:0] count_next(input logic [CountW-1:0] count, input logic load,
                                                   input logic [CountW-1:0] load_value,
                                                   input logic event_pulse);
    logic [CountW-1:0] base;
    base = load ? load_value : count;
    if (event_pulse && base != '1) begin
      return base + 1'b1;
    end
    return base;
  endfunction

  logic [ApbDataW-1:0] merged;
  logic [ApbDataW-1:0] ctrl_rd_data;

  assign merged = (ctrl_rd_data & ~wr_mask) | (pwdata & wr_mask);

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
      if (wr_ctrl(byte_addr, RegCommit, wr_done, area)) begin
        commit_target <= merged[SlotW-1:0];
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
      if (wr_ctrl(byte_addr, RegSlotLoad, wr_done, area)) begin
        slot_load_value <= merged[SlotW-1:0];
        slot_load_armed <= merged[ApbDataW-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain <= GainReset;
      irq_enable <= '0;
    end else begin
      if (wr_ctrl(byte_addr, RegGain, wr_done, area)) begin
        gain <= merged[GainW-1:0];
      end
      if (wr_ctrl(byte_addr, RegIrqEnable, wr_done, area)) begin
        irq_enable <= merged[IrqW-1:0];
      end
    end
  end

  // STICKY STATUS
  always_comb begin
    irq_set = '0;
    irq_set[IrqPushFull] = done && push_full;
    irq_set[IrqLlrDrop] = csr.llr_drop;
    irq_set[IrqLateCommit] = commit_late;
    irq_set[IrqOverrun] = host.overrun_event;
    irq_set[IrqAddrError] = done && unmapped;
  end

  // A bit set in the cycle of its clear stays set
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else if (wr_ctrl(byte_addr, RegIrqStatus, wr_done, area)) begin
      irq_status <= (irq_status & ~(pwdata[IrqW-1:0] & wr_mask[IrqW-1:0])) | irq_set;
    end else begin
      irq_status <= irq_status | irq_set;
    end
  end

  assign irq = |(irq_status & irq_enable);

  // COUNTERS
  logic load_llr_drop;
  logic load_overrun;
  logic load_late;

  assign load_llr_drop = wr_ctrl(byte_addr, RegLlrDropCount, wr_done, area);
  assign load_overrun = wr_ctrl(byte_addr, RegOverrunCount, wr_done, area);
  assign load_late = wr_ctrl(byte_addr, RegLateCount, wr_done, area);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      llr_drop_count <= '0;
      overrun_count <= '0;
      late_count <= '0;
    end else begin
      llr_drop_count <= count_next(llr_drop_count, load_llr_drop, merged, csr.llr_drop);
      overrun_count <= count_next(overrun_count, load_overrun, merged, host.overrun_event);
      late_count <= count_next(late_count, load_late, merged, host.late_event);
    end
  end

  // CONTROL READ
  always_comb begin
    ctrl_rd_data = '0;
    unique case (byte_addr)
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
      default: ctrl_rd_data = '0;
    endcase
  end

  // STAGING AND BANKS
  logic [ApbDataW-1:0] gen_rd_data;
  logic [ApbDataW-1:0] srch_rd_data;
  logic [ApbDataW-1:0] bank_rd_data;

  hps_regs_stage u_stage (
      .clk         (clk),
      .rst_n       (rst_n),
      .gen_wr_en   (wr_done && area == AreaGenDesc),
      .srch_wr_en  (wr_done && area == AreaSrchDesc),
      .wr_word     (word_index),
      .wr_data     (pwdata),
      .wr_mask     (wr_mask),
      .rd_word     (word_index),
      .gen_rd_data (gen_rd_data),
      .srch_rd_data(srch_rd_data),
      .gen_desc    (host.gen_push_desc),
      .srch_desc   (host.srch_push_desc)
  );

  hps_regs_bank u_bank (
      .clk        (clk),
      .rst_n      (rst_n),
      .wr_en      (wr_done && area == AreaShadow),
      .wr_ue      (ue_index),
      .wr_word    (ue_word),
      .wr_data    (pwdata),
      .wr_mask    (wr_mask),
      .rd_active  (area == AreaActive),
      .rd_parity  (epoch[0]),
      .rd_ue      (ue_index),
      .rd_word    (ue_word),
      .rd_data    (bank_rd_data),
      .copy       (commit_apply),
      .copy_parity(~epoch[0]),
      .cfg_gen    (cfg_gen),
      .cfg_srch   (cfg_srch)
  );

  // READ MUX
  always_comb begin
    unique case (area)
      AreaCtrl: prdata = ctrl_rd_data;
      AreaGenDesc: prdata = gen_rd_data;
      AreaSrchDesc: prdata = srch_rd_data;
      AreaShadow, AreaActive: prdata = bank_rd_data;
      default: prdata = '0;
    endcase
  end

  // OUTPUTS TO THE SLOT SEQUENCER
  assign host.slot_load_armed = slot_load_armed;
  assign host.slot_load_value = slot_load_value;
  assign host.epoch = epoch;
  assign csr.gain = gain;

  // Protection attributes and the byte offset within a word are not used
  logic unused_inputs;
  assign unused_inputs = ^{pprot, paddr[1:0]};

endmodule
