// Miter of the search report unit against the m180 mutant copy.
//
// M180: the clear of high_mask tests mask_to < 0 instead of mask_to <= 0. At
//       mask_to == 0 the mutant takes the partial mask arm instead, and
//       high_mask & ~('1 << 0) is zero as well.
//
// Both copies start from the same, otherwise free, state and take the same
// inputs. Every register must stay equal, which makes the proof a one-step
// induction, and every output must match in every cycle.
module hps_srch_rpt_miter
  import hps_pkg::*;
  import hps_srch_pkg::*;
#(
    localparam int unsigned JobIdxW = $clog2(SrchJobs),
    localparam int unsigned NodeW   = JobIdxW + OrdW
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input kill_t                                               kill,
    input logic                                                head_ready,
    input logic         [JobIdxW-1:0]                          head_index,
    input status_e                                             head_status,
    input logic         [SeqW-1:0]                             head_seq,
    input logic         [SlotW-1:0]                            head_slot,
    input logic         [UeW-1:0]                              head_ue,
    input logic         [EpochW-1:0]                           head_epoch,
    input rpt_flags_t                                          head_flags,
    input logic         [HitCountW-1:0]                        head_hits,
    input kind_e                                               head_kind,
    input uci_job_t                                            head_uci,
    input logic                                                head_store_held,
    input pbch_dec_t                                           head_pbch,
    input bch_verdict_t                                        head_bch,
    input logic                                                bch_req_ready,
    input logic                                                bch_rsp_valid,
    input logic         [PbchA-1:0]                            bch_rsp_mask,
    input logic         [UciPayloadWordW-1:0]                  word_read_data,
    input uci_verdict_t [UciStoreEntries-1:0][UciBlocks-1:0]   verdict,
    input logic                                                list_grant,
    input hit_list_t                                           list_read_data,
    input logic                                                rec_grant,
    input hit_rec_t                                            rec_read_data,
    input logic                                                rpt_ready
);

  // OUTPUTS OF BOTH COPIES
  typedef struct packed {
    logic                    release_valid;
    logic                    word_read;
    logic [StoreAddrW-1:0]   word_read_addr;
    logic                    store_release;
    logic [UciStoreIdxW-1:0] store_release_index;
    logic                    list_read;
    logic [NodeW-1:0]        list_read_node;
    logic                    rec_read;
    logic [HitIdxW-1:0]      rec_read_index;
    logic                    free_valid;
    logic [JobIdxW-1:0]      free_owner;
    logic                    rpt_valid;
    logic [RptW-1:0]         rpt_data;
    logic                    rpt_last;
    logic                    bch_req_valid;
    logic [PbchA-1:0]        bch_req_bits;
    logic [PbchCellW-1:0]    bch_req_cell;
    lmax_e                   bch_req_lmax;
    logic                    bch_rsp_ready;
  } outputs_t;

  outputs_t out_gold;
  outputs_t out_gate;

  hps_rpt_if rpt_gold ();
  hps_rpt_if rpt_gate ();

  assign rpt_gold.ready = rpt_ready;
  assign rpt_gate.ready = rpt_ready;

  // Both copies see one mask unit
  hps_bch_if bch_gold ();
  hps_bch_if bch_gate ();

  assign bch_gold.req_ready = bch_req_ready;
  assign bch_gold.rsp_valid = bch_rsp_valid;
  assign bch_gold.rsp_mask = bch_rsp_mask;
  assign bch_gate.req_ready = bch_req_ready;
  assign bch_gate.rsp_valid = bch_rsp_valid;
  assign bch_gate.rsp_mask = bch_rsp_mask;

  hps_srch_rpt gold (
      .clk, .rst_n, .kill,
      .head_ready, .head_index, .head_status, .head_seq, .head_slot, .head_ue,
      .head_epoch, .head_flags, .head_hits, .head_kind, .head_uci, .head_store_held,
      .head_pbch, .head_bch,
      .release_valid       (out_gold.release_valid),
      .word_read           (out_gold.word_read),
      .word_read_addr      (out_gold.word_read_addr),
      .word_read_data,
      .verdict,
      .store_release       (out_gold.store_release),
      .store_release_index (out_gold.store_release_index),
      .list_read           (out_gold.list_read),
      .list_read_node      (out_gold.list_read_node),
      .list_grant,
      .list_read_data,
      .rec_read            (out_gold.rec_read),
      .rec_read_index      (out_gold.rec_read_index),
      .rec_grant,
      .rec_read_data,
      .free_valid          (out_gold.free_valid),
      .free_owner          (out_gold.free_owner),
      .rpt                 (rpt_gold.source),
      .bch                 (bch_gold.client)
  );

  hps_srch_rpt_gate gate (
      .clk, .rst_n, .kill,
      .head_ready, .head_index, .head_status, .head_seq, .head_slot, .head_ue,
      .head_epoch, .head_flags, .head_hits, .head_kind, .head_uci, .head_store_held,
      .head_pbch, .head_bch,
      .release_valid       (out_gate.release_valid),
      .word_read           (out_gate.word_read),
      .word_read_addr      (out_gate.word_read_addr),
      .word_read_data,
      .verdict,
      .store_release       (out_gate.store_release),
      .store_release_index (out_gate.store_release_index),
      .list_read           (out_gate.list_read),
      .list_read_node      (out_gate.list_read_node),
      .list_grant,
      .list_read_data,
      .rec_read            (out_gate.rec_read),
      .rec_read_index      (out_gate.rec_read_index),
      .rec_grant,
      .rec_read_data,
      .free_valid          (out_gate.free_valid),
      .free_owner          (out_gate.free_owner),
      .rpt                 (rpt_gate.source),
      .bch                 (bch_gate.client)
  );

  assign out_gold.rpt_valid = rpt_gold.valid;
  assign out_gold.rpt_data = rpt_gold.data;
  assign out_gold.rpt_last = rpt_gold.last;
  assign out_gate.rpt_valid = rpt_gate.valid;
  assign out_gate.rpt_data = rpt_gate.data;
  assign out_gate.rpt_last = rpt_gate.last;
  assign out_gold.bch_req_valid = bch_gold.req_valid;
  assign out_gold.bch_req_bits = bch_gold.req_bits;
  assign out_gold.bch_req_cell = bch_gold.req_cell;
  assign out_gold.bch_req_lmax = bch_gold.req_lmax;
  assign out_gold.bch_rsp_ready = bch_gold.rsp_ready;
  assign out_gate.bch_req_valid = bch_gate.req_valid;
  assign out_gate.bch_req_bits = bch_gate.req_bits;
  assign out_gate.bch_req_cell = bch_gate.req_cell;
  assign out_gate.bch_req_lmax = bch_gate.req_lmax;
  assign out_gate.bch_rsp_ready = bch_gate.rsp_ready;

  // STATE RELATION
  logic same_state;

  always_comb begin
    same_state = gold.state == gate.state
              && gold.out_valid == gate.out_valid
              && rpt_gold.last == rpt_gate.last
              && rpt_gold.data == rpt_gate.data
              && gold.total == gate.total
              && gold.sent == gate.sent
              && gold.ord == gate.ord
              && gold.list == gate.list
              && gold.taken == gate.taken
              && gold.record == gate.record
              && gold.beat == gate.beat
              && gold.uci_store == gate.uci_store
              && gold.uci_two_blocks == gate.uci_two_blocks
              && gold.uci_ok == gate.uci_ok
              && gold.low_word == gate.low_word
              && gold.high_word == gate.high_word
              && gold.low_shift == gate.low_shift
              && gold.high_shift == gate.high_shift
              && gold.mask_from == gate.mask_from
              && gold.mask_to == gate.mask_to
              && gold.beats_left == gate.beats_left
              && gold.primed == gate.primed
              && gold.read_zero_held == gate.read_zero_held
              && gold.low_prev == gate.low_prev
              && gold.low_new == gate.low_new
              && gold.high_prev == gate.high_prev
              && gold.high_new == gate.high_new
              && gold.bch_ok == gate.bch_ok
              // the request flag is cleared in every idle cycle
              && (gold.bch_asked == gate.bch_asked || gold.state == '0);
  end

  // CHECKS
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  always_comb begin
    if (first) begin
      assume (same_state);
    end else begin
      a_state : assert (same_state);
    end
    a_outputs : assert (out_gold == out_gate);
  end

endmodule
