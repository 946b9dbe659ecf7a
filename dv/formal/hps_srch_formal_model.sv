module hps_srch_formal_model
  import hps_pkg::*;
  import hps_srch_pkg::*;
#(
    parameter int unsigned Jobs = 2,
    parameter int unsigned Entries = 2,
    // With one record only the job numbered watch is followed. With a power
    // of two above Jobs every job is followed.
    parameter int unsigned Records = 1,
    localparam int unsigned RecordW = Records > 1 ? $clog2(Records) : 1,
    localparam int unsigned EntIdxW = $clog2(Entries)
) (
    input logic             clk,
    input logic             rst_n,
    input logic  [SeqW-1:0] watch,
    input kill_t            kill,

    // JOBS AND REPORTS
    input logic                 job_valid,
    input logic                 job_ready,
    input srch_job_t            job,
    input logic                 rpt_valid,
    input logic                 rpt_ready,
    input logic      [RptW-1:0] rpt_data,
    input logic                 rpt_last,

    // DECODE ENTRIES
    input entry_state_e [Entries-1:0] ent_state,
    input dec_key_t     [Entries-1:0] ent_key,
    input logic         [Entries-1:0] ent_generation,
    input logic                       walk_begin,
    input logic                       walk_end,
    input logic         [EntIdxW-1:0] walk_entry,
    input logic                       dec_valid,
    input logic                       dec_ready,
    input dec_cmd_t                   dec_cmd,

    output logic    [  SeqW-1:0] accepted,
    output logic    [  SeqW-1:0] reported,
    output logic                 header,        // a header beat transfers
    output logic                 beat,          // any beat transfers
    output logic                 open,          // a packet is under way
    output logic    [      11:0] beats_left,    // beats after the current one
    output logic                 checked,
    output logic                 head_pending,
    output logic    [  SeqW-1:0] head_seq,
    output logic    [ SlotW-1:0] head_slot,
    output logic    [   UeW-1:0] head_ue,
    output logic    [EpochW-1:0] head_epoch,
    output status_e              head_status,
    output logic                 head_aborted,  // a kill of its slot went out while held
    output logic                 head_overrun,
    output logic                 head_invalid,  // a UCI job that breaks a descriptor rule

    output logic [Entries-1:0]            live,
    output logic [Entries-1:0][SlotW-1:0] live_slot,
    output logic [Entries-1:0][      1:0] commands,         // decode commands of this allocation
    output logic [Entries-1:0][      1:0] walks,            // result walks of this allocation
    output logic [Entries-1:0]            prev_live,
    output logic [Entries-1:0]            prev_generation,
    output logic [Entries-1:0]            prev_walk_end,    // the walk of the entry ended
    output logic [Entries-1:0]            prev_killed       // a kill named the entry's slot
);

  logic [RecordW-1:0] accept_index;
  logic [RecordW-1:0] head_index;
  logic accept;
  logic record_accept;
  rpt_header_t header_fields;
  rpt_udec_t info_fields;
  logic uci_info;  // beat 1 of an OK UCI report is next

  assign accept = job_valid && job_ready;
  assign accept_index = Records > 1 ? RecordW'(accepted) : '0;
  assign head_index = Records > 1 ? RecordW'(reported) : '0;
  assign record_accept = accept && (Records > 1 || accepted == watch);
  assign checked = Records > 1 || reported == watch;
  assign beat = rpt_valid && rpt_ready;
  assign header = beat && !open;
  assign header_fields = rpt_data;
  assign info_fields = rpt_data;

  // REPORT FRAMING
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= '0;
      reported <= '0;
      open <= 1'b0;
      beats_left <= '0;
      uci_info <= 1'b0;
    end else begin
      if (accept) begin
        accepted <= accepted + 1'b1;
      end
      if (header) begin
        reported <= reported + 1'b1;
      end
      // A UCI report has beat 1, and when OK beat 2 and ceil(A / 64) payload
      // beats. A PBCH report has beat 1, and when OK beat 2.
      if (beat) begin
        open <= !rpt_last;
        uci_info <= header && header_fields.kind == KindUci && header_fields.status == StOk;
        if (header && header_fields.kind != KindPdcch) begin
          beats_left <= header_fields.status == StOk ? 12'd2 : 12'd1;
        end else if (header) begin
          beats_left <= 12'(header_fields.hit_count) * 12'd4;
        end else if (uci_info) begin
          beats_left <= 12'((info_fields.a + UciAW'(RptW - 1)) >> 6) + 12'd1;
        end else begin
          beats_left <= beats_left - 1'b1;
        end
      end
    end
  end

  // JOB RECORDS
  logic [Records-1:0] pending;
  logic [SeqW-1:0] seq_rec[Records];
  logic [SlotW-1:0] slot_rec[Records];
  logic [UeW-1:0] ue_rec[Records];
  logic [EpochW-1:0] epoch_rec[Records];
  status_e status_rec[Records];
  logic [Records-1:0] aborted_rec;
  logic [Records-1:0] overrun_rec;
  logic [Records-1:0] invalid_rec;
  logic job_killed;
  logic job_invalid;

  // UCI DESCRIPTOR RULES
  function automatic logic uci_invalid(input srch_job_t uci_job);
    int a;
    int e;
    int blocks;
    int k;
    int pc;
    a = int'(uci_job.desc.a);
    e = int'(uci_job.desc.e);
    blocks = a >= 1013 || (a >= 360 && e >= 1088) ? 2 : 1;
    k = (a + blocks - 1) / blocks + (a >= 20 ? 11 : 6);
    pc = a < 20 ? 3 : 0;
    return !uci_job.meta.cfg.valid || a < 12 || a > 1706 || e % 2 != 0 || e < 18 || e > 8192
        || 4 * int'(uci_job.desc.llr_word) + e > 8192 || k + pc > e / blocks;
  endfunction

  // PBCH DESCRIPTOR RULES
  function automatic logic pbch_invalid(input srch_job_t pbch_job);
    return pbch_job.desc.pbch.cell_id > PbchCellW'(PbchCellMax)
        || pbch_job.desc.pbch.lmax == LmaxReserved || pbch_job.desc.pbch.mask == '0
        || (pbch_job.desc.pbch.lmax == Lmax4 && pbch_job.desc.pbch.mask[7:4] != '0)
        || 4 * int'(pbch_job.desc.llr_word) + PbchE > BankLlrs;
  endfunction

  assign job_invalid = job.desc.kind == KindUci && uci_invalid(job)
      || job.desc.kind == KindPbch && pbch_invalid(job);

  assign job_killed = kill_hits(kill, job.desc.slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      aborted_rec <= '0;
      overrun_rec <= '0;
      invalid_rec <= '0;
      for (int index = 0; index < Records; index++) begin
        seq_rec[index] <= '0;
        slot_rec[index] <= '0;
        ue_rec[index] <= '0;
        epoch_rec[index] <= '0;
        status_rec[index] <= StOk;
      end
    end else begin
      for (int index = 0; index < Records; index++) begin
        if (pending[index] && kill_hits(kill, slot_rec[index])) begin
          aborted_rec[index] <= aborted_rec[index] || kill.status == StAborted;
          overrun_rec[index] <= overrun_rec[index] || kill.status == StOverrun;
        end
      end
      if (header && checked) begin
        pending[head_index] <= 1'b0;
      end
      if (record_accept) begin
        pending[accept_index] <= 1'b1;
        seq_rec[accept_index] <= job.meta.seq;
        slot_rec[accept_index] <= job.desc.slot;
        ue_rec[accept_index] <= job.desc.ue;
        epoch_rec[accept_index] <= job.meta.epoch;
        status_rec[accept_index] <= job.meta.status;
        aborted_rec[accept_index] <= job_killed && kill.status == StAborted;
        overrun_rec[accept_index] <= job_killed && kill.status == StOverrun;
        invalid_rec[accept_index] <= job_invalid;
      end
    end
  end

  assign head_pending = checked && pending[head_index];
  assign head_seq = seq_rec[head_index];
  assign head_slot = slot_rec[head_index];
  assign head_ue = ue_rec[head_index];
  assign head_epoch = epoch_rec[head_index];
  assign head_status = status_rec[head_index];
  assign head_aborted = aborted_rec[head_index];
  assign head_overrun = overrun_rec[head_index];
  assign head_invalid = invalid_rec[head_index];

  // ENTRY LIFETIMES
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      live[entry] = ent_state[entry] != EntFree;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_live <= '0;
      prev_generation <= '0;
      prev_walk_end <= '0;
      prev_killed <= '0;
      live_slot <= '0;
      commands <= '0;
      walks <= '0;
    end else begin
      prev_live <= live;
      prev_generation <= ent_generation;
      for (int entry = 0; entry < Entries; entry++) begin
        prev_walk_end[entry] <= walk_end && walk_entry == EntIdxW'(entry) &&
            ent_state[entry] == EntWalking;
        prev_killed[entry] <= live[entry] && kill_hits(kill, ent_key[entry].slot);
        if (live[entry] && !prev_live[entry]) begin
          live_slot[entry] <= ent_key[entry].slot;
          commands[entry] <= '0;
          walks[entry] <= '0;
        end
        if (dec_valid && dec_ready && dec_cmd.entry == EntIdxW'(entry) && commands[entry] != 2'd3)
        begin
          commands[entry] <= commands[entry] + 1'b1;
        end
        if (walk_begin && walk_entry == EntIdxW'(entry) && walks[entry] != 2'd3) begin
          walks[entry] <= walks[entry] + 1'b1;
        end
      end
    end
  end

endmodule
