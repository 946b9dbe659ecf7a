// Slot sequencer: slot counter, job queues, UCI payload store, dispatch and report merge.
module hps_slot
  import hps_pkg::*;
#(
    parameter int unsigned Depth = QueueDepth
) (
    input logic clk,
    input logic rst_n,
    input logic slot_strobe,

    hps_host_if.slot       host,
    hps_cfg_if.reader      cfg_gen,
    hps_cfg_if.reader      cfg_srch,
    hps_pay_if.store       pay,
    hps_slot_if.source     slot_bus,
    hps_gen_job_if.source  gen_job,
    hps_srch_job_if.source srch_job,
    hps_rpt_if.sink        gen_rpt,
    hps_rpt_if.sink        srch_rpt,
    hps_rpt_if.source      rpt_out
);

  localparam int unsigned HoldW = $clog2(StrobeHoldCycles);
  localparam int unsigned IdxW = $clog2(Depth);
  localparam int unsigned GenDescW = $bits(gen_desc_t);
  localparam int unsigned SrchDescW = $bits(srch_desc_t);
  localparam int unsigned PayTiles = 2;
  localparam int unsigned PayTileDepth = UciPayloadEntries / PayTiles * (1 << UciPayloadWordIdxW);
  localparam int unsigned PayTileAddrW = $clog2(PayTileDepth);
  localparam int unsigned PayStageWords = 1 << UciPayloadWordIdxW;
  localparam int unsigned PbchLastWord = (BankLlrs - PbchE) / LlrsPerWord;  // 1,832

  // PBCH generate checks, made on the staged descriptor
  function automatic logic pbch_gen_invalid(input logic [PbchCellW-1:0] cell_id, input lmax_e lmax,
                                            input logic [PbchSsbW-1:0] ssb, input logic kssb,
                                            input logic [WordAddrW-1:0] llr_word);
    logic ssb_out;
    unique case (lmax)
      Lmax4: ssb_out = ssb >= PbchSsbW'(4);
      Lmax8: ssb_out = ssb >= PbchSsbW'(8);
      default: ssb_out = 1'b0;
    endcase
    return cell_id > PbchCellW'(PbchCellMax) || lmax == LmaxReserved || ssb_out ||
        (kssb && lmax == Lmax64) || llr_word > WordAddrW'(PbchLastWord);
  endfunction

  // SLOT STATE
  logic slot_loaded;
  logic [SlotW-1:0] slot;
  logic [SlotW-1:0] prev_slot;
  logic slot_start;
  logic [EpochW-1:0] epoch_cur;
  logic [EpochW-1:0] epoch_prev;

  // STROBE PROCESSING
  // Cycle 0 is the strobe, cycle 1 compares the tags and commits, cycle 2
  // applies the marks and the new epoch, cycle 3 starts the slot.
  logic [HoldW-1:0] hold_count;
  logic strobe_busy;
  logic begins;
  logic [SlotW-1:0] next_slot;
  logic begin_compare;
  logic begin_apply;
  logic [SlotW-1:0] begin_slot;
  logic [SlotW-1:0] begin_prev;

  assign strobe_busy = slot_strobe || hold_count != '0;
  assign begins = slot_strobe && (slot_loaded || host.slot_load_armed);
  assign next_slot = host.slot_load_armed ? host.slot_load_value : slot + 1'b1;
  assign host.slot_load_taken = slot_strobe && host.slot_load_armed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_count <= '0;
      begin_compare <= 1'b0;
      begin_apply <= 1'b0;
      begin_slot <= '0;
      begin_prev <= '0;
    end else begin
      if (slot_strobe) begin
        hold_count <= HoldW'(StrobeHoldCycles - 1);
      end else if (hold_count != '0) begin
        hold_count <= hold_count - 1'b1;
      end
      begin_compare <= begins;
      begin_apply   <= begin_compare;
      if (begins) begin
        begin_slot <= next_slot;
        begin_prev <= next_slot - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_loaded <= 1'b0;
      slot <= '0;
      prev_slot <= '0;
      slot_start <= 1'b0;
      epoch_cur <= '0;
      epoch_prev <= '0;
    end else begin
      slot_start <= begin_apply;
      if (begin_apply) begin
        slot_loaded <= 1'b1;
        slot <= begin_slot;
        prev_slot <= begin_prev;
        epoch_cur <= host.epoch;
        epoch_prev <= epoch_cur;
      end
    end
  end

  assign host.begin_valid = begin_compare;
  assign host.begin_slot  = begin_slot;

  // ABORT PROCESSING
  logic abort_take;
  logic abort_compare;
  logic abort_apply;
  logic [SlotW-1:0] abort_slot;

  // An abort never starts in strobe processing, so the two kills never share a cycle
  assign host.abort_ready = !strobe_busy;
  assign abort_take = host.abort_valid && host.abort_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_compare <= 1'b0;
      abort_apply <= 1'b0;
      abort_slot <= '0;
    end else begin
      abort_compare <= abort_take;
      abort_apply   <= abort_compare;
      if (abort_take) begin
        abort_slot <= host.abort_slot;
      end
    end
  end

  // KILL BROADCAST
  kill_t kill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill <= '0;
    end else if (begins) begin
      kill.valid <= 1'b1;
      kill.status <= StOverrun;
      kill.gen_en <= 1'b1;
      kill.gen_slot <= next_slot - 1'b1;
      kill.srch_en <= 1'b1;
      kill.srch_slot <= next_slot - SlotW'(2);
    end else if (abort_take) begin
      kill.valid <= 1'b1;
      kill.status <= StAborted;
      kill.gen_en <= 1'b1;
      kill.gen_slot <= host.abort_slot;
      kill.srch_en <= 1'b1;
      kill.srch_slot <= host.abort_slot;
    end else begin
      kill.valid <= 1'b0;
    end
  end

  // UCI PAYLOAD ENTRIES
  // A UCI push takes the lowest free entry, and only hps_dci or a reset frees one
  logic [UciPayloadEntries-1:0] pay_held;
  logic [UciPayloadEntries-1:0] pay_take;
  logic [UciPayloadEntries-1:0] pay_drop;
  logic [UciPayloadEntries-1:0] pay_held_next;
  logic [UciPayloadIdxW-1:0] free_entry;
  logic pay_free;
  logic uci_push;
  gen_desc_t gen_push_desc;

  always_comb begin
    free_entry = '0;
    for (int entry = UciPayloadEntries - 1; entry >= 0; entry--) begin
      if (!pay_held[entry]) begin
        free_entry = UciPayloadIdxW'(entry);
      end
    end
  end

  assign pay_take = uci_push ? UciPayloadEntries'(1) << free_entry : '0;
  assign pay_drop = pay.release_valid ? UciPayloadEntries'(1) << pay.release_entry : '0;
  assign pay_held_next = (pay_held | pay_take) & ~pay_drop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pay_held <= '0;
      pay_free <= 1'b1;
    end else begin
      pay_held <= pay_held_next;
      pay_free <= !(&pay_held_next);
    end
  end

  assign host.pay_free = pay_free;

  always_comb begin
    gen_push_desc = host.gen_push_desc;
    gen_push_desc.pay_entry = (host.gen_push_desc.kind == KindUci) ? free_entry : '0;
  end

  // PAYLOAD COPY
  // The staging words are copied 64 bits a cycle in the 27 cycles after the
  // push, while hps_regs holds staging writes and UCI pushes.
  logic copy_busy;
  logic [UciPayloadIdxW-1:0] copy_entry;
  logic [UciPayloadWordIdxW-1:0] copy_word;
  logic [UciPayloadWordW-1:0] stage_word[PayStageWords];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_busy  <= 1'b0;
      copy_entry <= '0;
      copy_word  <= '0;
    end else if (uci_push) begin
      copy_busy  <= 1'b1;
      copy_entry <= free_entry;
      copy_word  <= '0;
    end else if (copy_busy) begin
      copy_word <= copy_word + 1'b1;
      if (copy_word == UciPayloadWordIdxW'(UciPayloadWords - 1)) begin
        copy_busy <= 1'b0;
      end
    end
  end

  assign host.pay_busy = copy_busy;

  always_comb begin
    for (int word = 0; word < PayStageWords; word++) begin
      stage_word[word] = '0;
      if (word < UciPayloadWords) begin
        stage_word[word] = host.uci_payload[UciPayloadWordW*word+:UciPayloadWordW];
      end
    end
  end

  // PAYLOAD RAM
  // Two register-file tiles of four entries each, selected by the top bit of
  // the entry. The read data is registered once more after the tile select.
  logic [UciPayloadWordW-1:0] tile_rd_data[PayTiles];
  logic rd_tile;
  logic [UciPayloadWordW-1:0] pay_rd_data;

  for (genvar tile = 0; tile < PayTiles; tile++) begin : g_pay_tile
    hps_ram_tp #(
        .Depth(PayTileDepth),
        .Width(UciPayloadWordW)
    ) u_pay_ram (
        .clk    (clk),
        .wr_en  (copy_busy && copy_entry[UciPayloadIdxW-1] == 1'(tile)),
        .wr_addr(PayTileAddrW'({copy_entry[UciPayloadIdxW-2:0], copy_word})),
        .wr_data(stage_word[copy_word]),
        .rd_en  (pay.rd_en && pay.rd_entry[UciPayloadIdxW-1] == 1'(tile)),
        .rd_addr(PayTileAddrW'({pay.rd_entry[UciPayloadIdxW-2:0], pay.rd_word})),
        .rd_data(tile_rd_data[tile])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_tile <= 1'b0;
    end else if (pay.rd_en) begin
      rd_tile <= pay.rd_entry[UciPayloadIdxW-1];
    end
  end

  always_ff @(posedge clk) begin
    pay_rd_data <= tile_rd_data[rd_tile];
  end

  assign pay.rd_data = pay_rd_data;

  // QUEUES
  logic push_open;
  logic issue_hold;
  logic gen_push;
  logic srch_push;
  logic gen_late;
  logic srch_late;
  logic [IdxW:0] gen_count;
  logic [IdxW:0] srch_count;
  logic [GenDescW-1:0] gen_desc_bits;
  logic [SrchDescW-1:0] srch_desc_bits;
  logic gen_pbch;
  logic gen_invalid;
  logic srch_pbch;

  assign push_open = !strobe_busy;
  assign issue_hold = strobe_busy || abort_compare || abort_apply;
  assign host.gen_push_ready = push_open;
  assign host.srch_push_ready = push_open;
  assign gen_push = host.gen_push_valid && push_open && 32'(gen_count) < Depth;
  assign srch_push = host.srch_push_valid && push_open && 32'(srch_count) < Depth;
  assign host.gen_count = (QueueIdxW + 1)'(gen_count);
  assign host.srch_count = (QueueIdxW + 1)'(srch_count);
  assign host.late_event = (gen_push && gen_late) || (srch_push && srch_late);
  assign uci_push = gen_push && host.gen_push_desc.kind == KindUci;

  // A PBCH job names no UE
  assign gen_pbch = host.gen_push_desc.kind == KindPbch;
  assign gen_invalid = gen_pbch && pbch_gen_invalid(
      host.gen_push_desc.pbch.cell_id,
      host.gen_push_desc.pbch.lmax,
      host.gen_push_desc.pbch.ssb,
      host.gen_push_desc.pbch.kssb,
      host.gen_push_desc.llr_word
  );
  assign srch_pbch = host.srch_push_desc.kind == KindPbch;

  hps_slot_queue #(
      .Depth(Depth),
      .DescW(GenDescW),
      .Lag  (0)
  ) u_gen_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_en      (gen_push),
      .push_desc    (gen_push_desc),
      .push_slot    (host.gen_push_desc.slot),
      .push_ue      (host.gen_push_desc.ue),
      .push_no_ue   (gen_pbch),
      .push_invalid (gen_invalid),
      .push_late    (gen_late),
      .count        (gen_count),
      .next_seq     (host.gen_seq),
      .loaded       (slot_loaded),
      .window_slot  (slot),
      .epoch_cur    (epoch_cur),
      .epoch_prev   (epoch_prev),
      .begin_compare(begin_compare),
      .begin_slot   (begin_slot),
      .begin_window (begin_slot),
      .begin_apply  (begin_apply),
      .begin_epoch  (host.epoch),
      .abort_compare(abort_compare),
      .abort_slot   (abort_slot),
      .abort_apply  (abort_apply),
      .issue_hold   (issue_hold || copy_busy),
      .kill_valid   (kill.valid),
      .kill_status  (kill.status),
      .kill_en      (kill.gen_en),
      .kill_slot    (kill.gen_slot),
      .cfg_ue       (cfg_gen.ue),
      .cfg_parity   (cfg_gen.parity),
      .cfg          (cfg_gen.cfg),
      .job_valid    (gen_job.valid),
      .job_ready    (gen_job.ready),
      .job_meta     (gen_job.job.meta),
      .job_desc     (gen_desc_bits)
  );

  assign gen_job.job.desc = gen_desc_bits;

  hps_slot_queue #(
      .Depth(Depth),
      .DescW(SrchDescW),
      .Lag  (1)
  ) u_srch_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .push_en      (srch_push),
      .push_desc    (host.srch_push_desc),
      .push_slot    (host.srch_push_desc.slot),
      .push_ue      (host.srch_push_desc.ue),
      .push_no_ue   (srch_pbch),
      .push_invalid (1'b0),
      .push_late    (srch_late),
      .count        (srch_count),
      .next_seq     (host.srch_seq),
      .loaded       (slot_loaded),
      .window_slot  (prev_slot),
      .epoch_cur    (epoch_cur),
      .epoch_prev   (epoch_prev),
      .begin_compare(begin_compare),
      .begin_slot   (begin_slot),
      .begin_window (begin_prev),
      .begin_apply  (begin_apply),
      .begin_epoch  (host.epoch),
      .abort_compare(abort_compare),
      .abort_slot   (abort_slot),
      .abort_apply  (abort_apply),
      .issue_hold   (issue_hold),
      .kill_valid   (kill.valid),
      .kill_status  (kill.status),
      .kill_en      (kill.srch_en),
      .kill_slot    (kill.srch_slot),
      .cfg_ue       (cfg_srch.ue),
      .cfg_parity   (cfg_srch.parity),
      .cfg          (cfg_srch.cfg),
      .job_valid    (srch_job.valid),
      .job_ready    (srch_job.ready),
      .job_meta     (srch_job.job.meta),
      .job_desc     (srch_desc_bits)
  );

  assign srch_job.job.desc = srch_desc_bits;

  // REPORT MERGE
  hps_slot_merge u_merge (
      .clk               (clk),
      .rst_n             (rst_n),
      .gen_rpt           (gen_rpt),
      .srch_rpt          (srch_rpt),
      .rpt_out           (rpt_out),
      .overrun_event     (host.overrun_event),
      .table_full_event  (host.table_full_event),
      .hits_dropped_event(host.hits_dropped_event)
  );

  // SLOT BUS
  assign slot_bus.slot_start = slot_start;
  assign slot_bus.slot_loaded = slot_loaded;
  assign slot_bus.slot = slot;
  assign slot_bus.fill_bank = slot[0];
  assign slot_bus.kill = kill;

endmodule
