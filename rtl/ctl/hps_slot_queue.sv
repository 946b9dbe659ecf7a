// Time-tagged job queue with tag, epoch and status flops beside the descriptor RAM.
module hps_slot_queue
  import hps_pkg::*;
#(
    parameter int unsigned Depth = QueueDepth,
    parameter int unsigned DescW = $bits(gen_desc_t),
    parameter int unsigned Lag = 0,  // the window of slot s opens at slot s + Lag
    localparam int unsigned IdxW = $clog2(Depth)
) (
    input logic clk,
    input logic rst_n,

    // PUSH
    input  logic             push_en,
    input  logic [DescW-1:0] push_desc,
    input  logic [SlotW-1:0] push_slot,
    input  logic [  UeW-1:0] push_ue,
    input  logic             push_no_ue,    // the job reads no UE record
    input  logic             push_invalid,  // the descriptor fails its own field checks
    output logic             push_late,
    output logic [   IdxW:0] count,
    output logic [ SeqW-1:0] next_seq,

    // SLOT CONTEXT
    input logic              loaded,
    input logic [ SlotW-1:0] window_slot,  // tag whose window is open now
    input logic [EpochW-1:0] epoch_cur,
    input logic [EpochW-1:0] epoch_prev,

    // STROBE AND ABORT MARKING
    input logic              begin_compare,
    input logic [ SlotW-1:0] begin_slot,
    input logic [ SlotW-1:0] begin_window,   // begin_slot - Lag
    input logic              begin_apply,
    input logic [EpochW-1:0] begin_epoch,
    input logic              abort_compare,
    input logic [ SlotW-1:0] abort_slot,
    input logic              abort_apply,
    input logic              issue_hold,

    // KILL BROADCAST
    input logic                kill_valid,
    input status_e             kill_status,
    input logic                kill_en,
    input logic    [SlotW-1:0] kill_slot,

    // SNAPSHOT READ
    output logic    [UeW-1:0] cfg_ue,
    output logic              cfg_parity,
    input  ue_cfg_t           cfg,

    // DISPATCH
    output logic                  job_valid,
    input  logic                  job_ready,
    output job_meta_t             job_meta,
    output logic      [DescW-1:0] job_desc
);

  localparam int unsigned EntryW = DescW + UeW + SeqW + 2;
  localparam int unsigned NoUeBit = DescW + UeW + SeqW;
  localparam int unsigned InvalidBit = NoUeBit + 1;

  function automatic status_e killed(input status_e status, input logic [SlotW-1:0] tag,
                                     input logic hit, input status_e new_status, input logic enable,
                                     input logic [SlotW-1:0] target);
    if (hit && enable && status == StOk && tag == target) begin
      return new_status;
    end
    return status;
  endfunction

  function automatic logic earlier(input logic [SlotW-1:0] slot_a, input logic [SlotW-1:0] slot_b);
    logic [SlotW-1:0] distance;
    distance = slot_diff(slot_a, slot_b);
    return distance[SlotW-1];
  endfunction

  // ENTRY FLOPS
  logic [Depth-1:0] entry_valid;
  logic [Depth-1:0] entry_open;  // window open in the current slot
  logic [SlotW-1:0] entry_tag[Depth];
  logic [EpochW-1:0] entry_epoch[Depth];
  status_e entry_status[Depth];

  logic [Depth-1:0] flag_restamp;
  logic [Depth-1:0] flag_open;
  logic [Depth-1:0] flag_overrun;
  logic [Depth-1:0] flag_abort;

  logic [IdxW-1:0] wr_ptr;
  logic [IdxW-1:0] rd_ptr;
  logic issue;

  // PUSH STAMP
  logic push_now;
  status_e push_status;
  logic [EpochW-1:0] push_epoch;

  assign push_late = loaded && earlier(push_slot, window_slot);
  assign push_now = loaded && push_slot == window_slot;
  assign push_status = push_late ? StLate : StOk;
  assign push_epoch = (Lag != 0 && push_now) ? epoch_prev : epoch_cur;

  // TAG COMPARES
  // The compares are registered here and applied one cycle later, with the
  // status checked again at the apply, so no tag compare and status update share a cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flag_restamp <= '0;
      flag_open <= '0;
      flag_overrun <= '0;
      flag_abort <= '0;
    end else begin
      for (int idx = 0; idx < Depth; idx++) begin
        if (begin_compare) begin
          flag_restamp[idx] <= entry_valid[idx] && entry_tag[idx] == begin_slot;
          flag_open[idx] <= entry_valid[idx] && entry_tag[idx] == begin_window;
          flag_overrun[idx] <= entry_valid[idx] && earlier(entry_tag[idx], begin_window);
        end
        if (abort_compare) begin
          flag_abort[idx] <= entry_valid[idx] && entry_tag[idx] == abort_slot;
        end
      end
    end
  end

  // ENTRY UPDATE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_valid <= '0;
      entry_open  <= '0;
      for (int idx = 0; idx < Depth; idx++) begin
        entry_tag[idx] <= '0;
        entry_epoch[idx] <= '0;
        entry_status[idx] <= StOk;
      end
    end else begin
      for (int idx = 0; idx < Depth; idx++) begin
        if (abort_apply && flag_abort[idx] && entry_status[idx] == StOk) begin
          entry_status[idx] <= StAborted;
        end else if (begin_apply && flag_overrun[idx] && entry_status[idx] == StOk) begin
          entry_status[idx] <= StOverrun;
        end
        if (begin_apply) begin
          entry_open[idx] <= flag_open[idx];
          if (flag_restamp[idx] && entry_status[idx] == StOk) begin
            entry_epoch[idx] <= begin_epoch;
          end
        end
      end

      if (issue) begin
        entry_valid[rd_ptr] <= 1'b0;
      end

      if (push_en) begin
        entry_valid[wr_ptr] <= 1'b1;
        entry_open[wr_ptr] <= push_now;
        entry_tag[wr_ptr] <= push_slot;
        entry_epoch[wr_ptr] <= push_epoch;
        entry_status[wr_ptr] <= push_status;
      end
    end
  end

  // POINTERS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count <= '0;
      next_seq <= '0;
    end else begin
      if (push_en) begin
        wr_ptr   <= wr_ptr + 1'b1;
        next_seq <= next_seq + 1'b1;
      end
      if (issue) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      count <= count + (IdxW + 1)'(push_en) - (IdxW + 1)'(issue);
    end
  end

  // DESCRIPTOR RAM
  logic [EntryW-1:0] rd_entry;

  hps_ram_tp #(
      .Depth(Depth),
      .Width(EntryW)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push_en),
      .wr_addr(wr_ptr),
      .wr_data({push_invalid, push_no_ue, next_seq, push_ue, push_desc}),
      .rd_en  (issue),
      .rd_addr(rd_ptr),
      .rd_data(rd_entry)
  );

  // READ STAGE
  logic read_valid;
  logic [SlotW-1:0] read_tag;
  logic [EpochW-1:0] read_epoch;
  status_e read_status;
  logic read_move;
  logic head_ready;

  logic out_valid;
  logic [SlotW-1:0] out_tag;
  job_meta_t out_meta;
  logic [DescW-1:0] out_desc;

  // A token leaves at once, a job with status OK waits for its window
  assign head_ready = entry_valid[rd_ptr] && (entry_status[rd_ptr] != StOk || entry_open[rd_ptr]);
  assign read_move = read_valid && (!out_valid || job_ready);
  assign issue = head_ready && !issue_hold && (!read_valid || read_move);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_tag <= '0;
      read_epoch <= '0;
      read_status <= StOk;
    end else if (issue) begin
      read_valid <= 1'b1;
      read_tag <= entry_tag[rd_ptr];
      read_epoch <= entry_epoch[rd_ptr];
      read_status <= entry_status[rd_ptr];
    end else begin
      if (read_move) begin
        read_valid <= 1'b0;
      end
      read_status <= killed(read_status, read_tag, kill_valid, kill_status, kill_en, kill_slot);
    end
  end

  // SNAPSHOT AND DISPATCH REGISTER
  // A job that reads no UE record takes a zero snapshot and skips the UE check.
  // Its field checks were made at the push and are applied here, where the UE
  // check of the other jobs is made, so a kill of the same cycle still wins.
  status_e move_status;
  logic read_no_ue;
  logic read_invalid;

  assign cfg_ue = rd_entry[DescW+:UeW];
  assign cfg_parity = read_epoch[0];
  assign read_no_ue = rd_entry[NoUeBit];
  assign read_invalid = rd_entry[InvalidBit];

  always_comb begin
    move_status = killed(read_status, read_tag, kill_valid, kill_status, kill_en, kill_slot);
    if (move_status == StOk && (read_invalid || (!read_no_ue && !cfg.valid))) begin
      move_status = StInvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_tag   <= '0;
      out_meta  <= '0;
      out_desc  <= '0;
    end else if (read_move) begin
      out_valid <= 1'b1;
      out_tag <= read_tag;
      out_meta.seq <= rd_entry[DescW+UeW+:SeqW];
      out_meta.epoch <= read_epoch;
      out_meta.status <= move_status;
      out_meta.cfg <= read_no_ue ? '0 : cfg;
      out_desc <= rd_entry[DescW-1:0];
    end else begin
      if (job_ready) begin
        out_valid <= 1'b0;
      end
      out_meta.status <= killed(
          out_meta.status, out_tag, kill_valid, kill_status, kill_en, kill_slot
      );
    end
  end

  assign job_valid = out_valid;
  assign job_meta  = out_meta;
  assign job_desc  = out_desc;

endmodule
