// Sequential miter of the job queue against a mutant copy (hps_slot_queue_gate).
// Both copies take the same inputs and start from the same state, with the
// reset asserted in the first cycle. The outputs must match in every cycle.
// The state equalities below make the proof one-step inductive; every
// register of the queue is named, and only the mutant's register is left out
// or given a weaker relation. The RAMs are replaced by hps_ram_tp_shared.sv.
//
// M48: flag_open resets to ones. The environment is the begin pipeline of
//      hps_slot (begin_apply <= begin_compare, both reset to zero), so
//      begin_apply follows a begin_compare taken out of reset.
// M80: entry_epoch resets to ones. It need match only in valid entries.
module hps_slot_queue_miter
  import hps_pkg::*;
#(
    parameter bit Srch = 1'b0,  // the search queue of hps_slot, else the generate queue
    localparam int unsigned DescW = Srch ? $bits(srch_desc_t) : $bits(gen_desc_t),
    localparam int unsigned Lag = Srch ? 1 : 0,
    localparam int unsigned Depth = QueueDepth,
    localparam int unsigned IdxW = $clog2(Depth)
) (
    input logic clk,
    input logic rst_n,

    input logic             push_en,
    input logic [DescW-1:0] push_desc,
    input logic [SlotW-1:0] push_slot,
    input logic [  UeW-1:0] push_ue,
    input logic             push_no_ue,
    input logic             push_invalid,

    input logic              loaded,
    input logic [ SlotW-1:0] window_slot,
    input logic [EpochW-1:0] epoch_cur,
    input logic [EpochW-1:0] epoch_prev,

    input logic              begin_compare,
    input logic [ SlotW-1:0] begin_slot,
    input logic [ SlotW-1:0] begin_window,
    input logic              begin_apply,
    input logic [EpochW-1:0] begin_epoch,
    input logic              abort_compare,
    input logic [ SlotW-1:0] abort_slot,
    input logic              abort_apply,
    input logic              issue_hold,

    input logic                kill_valid,
    input status_e             kill_status,
    input logic                kill_en,
    input logic    [SlotW-1:0] kill_slot,

    input ue_cfg_t    cfg,
    input logic       job_ready,

    // The word that both RAM stand-ins read (hps_ram_tp_shared.sv)
    input logic [DescW+UeW+SeqW+1:0] ram_word
);

  // OUTPUTS OF BOTH COPIES
  typedef struct packed {
    logic             push_late;
    logic [IdxW:0]    count;
    logic [SeqW-1:0]  next_seq;
    logic [UeW-1:0]   cfg_ue;
    logic             cfg_parity;
    logic             job_valid;
    job_meta_t        job_meta;
    logic [DescW-1:0] job_desc;
  } out_t;

  out_t out_gold;
  out_t out_gate;

  hps_slot_queue #(
      .Depth(Depth),
      .DescW(DescW),
      .Lag  (Lag)
  ) gold (
      .clk, .rst_n, .push_en, .push_desc, .push_slot, .push_ue, .push_no_ue, .push_invalid,
      .push_late (out_gold.push_late),
      .count     (out_gold.count),
      .next_seq  (out_gold.next_seq),
      .loaded, .window_slot, .epoch_cur, .epoch_prev,
      .begin_compare, .begin_slot, .begin_window, .begin_apply, .begin_epoch,
      .abort_compare, .abort_slot, .abort_apply, .issue_hold,
      .kill_valid, .kill_status, .kill_en, .kill_slot,
      .cfg_ue    (out_gold.cfg_ue),
      .cfg_parity(out_gold.cfg_parity),
      .cfg,
      .job_valid (out_gold.job_valid),
      .job_ready,
      .job_meta  (out_gold.job_meta),
      .job_desc  (out_gold.job_desc)
  );

  hps_slot_queue_gate #(
      .Depth(Depth),
      .DescW(DescW),
      .Lag  (Lag)
  ) gate (
      .clk, .rst_n, .push_en, .push_desc, .push_slot, .push_ue, .push_no_ue, .push_invalid,
      .push_late (out_gate.push_late),
      .count     (out_gate.count),
      .next_seq  (out_gate.next_seq),
      .loaded, .window_slot, .epoch_cur, .epoch_prev,
      .begin_compare, .begin_slot, .begin_window, .begin_apply, .begin_epoch,
      .abort_compare, .abort_slot, .abort_apply, .issue_hold,
      .kill_valid, .kill_status, .kill_en, .kill_slot,
      .cfg_ue    (out_gate.cfg_ue),
      .cfg_parity(out_gate.cfg_parity),
      .cfg,
      .job_valid (out_gate.job_valid),
      .job_ready,
      .job_meta  (out_gate.job_meta),
      .job_desc  (out_gate.job_desc)
  );

  // RESET AT THE START
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  always_comb if (first) assume (!rst_n);

  // ENVIRONMENT
  // The begin pipeline of hps_slot: an apply only in the cycle after a
  // compare taken out of reset.
  logic compare_q = 1'b0;
  always_ff @(posedge clk) compare_q <= rst_n && begin_compare;

`ifdef M48
  always_comb if (!first) assume (!begin_apply || compare_q);
`endif

  // STATE RELATION
  // In the first cycle both copies hold the same (any) state.
  logic same_state;

  always_comb begin
    same_state = gold.entry_valid == gate.entry_valid
              && gold.entry_open == gate.entry_open
              && gold.flag_restamp == gate.flag_restamp
              && gold.flag_overrun == gate.flag_overrun
              && gold.flag_abort == gate.flag_abort
              && gold.wr_ptr == gate.wr_ptr
              && gold.rd_ptr == gate.rd_ptr
              && gold.count == gate.count
              && gold.next_seq == gate.next_seq
              && gold.read_valid == gate.read_valid
              && gold.read_tag == gate.read_tag
              && gold.read_epoch == gate.read_epoch
              && gold.read_status == gate.read_status
              && gold.out_valid == gate.out_valid
              && gold.out_tag == gate.out_tag
              && gold.out_meta == gate.out_meta
              && gold.out_desc == gate.out_desc
              && gold.u_ram.rd_data == gate.u_ram.rd_data;
    for (int idx = 0; idx < Depth; idx++) begin
      same_state = same_state
                && gold.entry_tag[idx] == gate.entry_tag[idx]
                && gold.entry_status[idx] == gate.entry_status[idx];
    end
  end

  // The RAM stand-ins are sound only while both RAMs see the same ports
  logic same_ram_ports;

  assign same_ram_ports = gold.u_ram.wr_en == gate.u_ram.wr_en
                       && gold.u_ram.wr_addr == gate.u_ram.wr_addr
                       && gold.u_ram.wr_data == gate.u_ram.wr_data
                       && gold.u_ram.rd_en == gate.u_ram.rd_en
                       && gold.u_ram.rd_addr == gate.u_ram.rd_addr;

  // The mutant's register: equal, or equal where it is read
  logic mutant_state;
  logic mutant_start;

  always_comb begin
    mutant_start = gold.flag_open == gate.flag_open;
    for (int idx = 0; idx < Depth; idx++) begin
      mutant_start = mutant_start && gold.entry_epoch[idx] == gate.entry_epoch[idx];
    end
`ifdef M48
    mutant_state = !compare_q || gold.flag_open == gate.flag_open;
    for (int idx = 0; idx < Depth; idx++) begin
      mutant_state = mutant_state && gold.entry_epoch[idx] == gate.entry_epoch[idx];
    end
`else
    mutant_state = gold.flag_open == gate.flag_open;
    for (int idx = 0; idx < Depth; idx++) begin
      mutant_state = mutant_state
                  && (!gold.entry_valid[idx] || gold.entry_epoch[idx] == gate.entry_epoch[idx]);
    end
`endif
  end

  always_comb begin
    if (first) begin
      assume (same_state && mutant_start);
    end else begin
      a_state : assert (same_state);
      a_ram_ports : assert (same_ram_ports);
      a_mutant : assert (mutant_state);
      a_outputs : assert (out_gold == out_gate);
    end
  end

endmodule
