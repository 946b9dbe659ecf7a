module hps_slot_formal_check
  import hps_pkg::*;
#(
    parameter int unsigned Depth = 2,
    parameter int unsigned DescW = $bits(gen_desc_t),
    parameter int unsigned Lag = 0,
    parameter int unsigned ProgressCycles = 3,
    localparam int unsigned IdxW = $clog2(Depth),
    localparam int unsigned EntryW = DescW + UeW + SeqW + 2,
    localparam int unsigned NoUeBit = DescW + UeW + SeqW,
    localparam int unsigned InvalidBit = NoUeBit + 1
) (
    input logic checking,

    // TIMELINE
    input logic              busy,
    input logic              loaded,
    input logic [ SlotW-1:0] slot,
    input logic [EpochW-1:0] epoch_slot,
    input logic [EpochW-1:0] epoch_before,
    input logic              apply_cycle,
    input logic              abort_kill,
    input logic              abort_apply,
    input logic [ SlotW-1:0] aborted_slot,

    // PORTS
    input logic                    push,
    input logic      [QueueIdxW:0] count,
    input logic      [   SeqW-1:0] next_seq,
    input logic                    job_valid,
    input job_meta_t               job_meta,
    input logic      [  DescW-1:0] job_desc,
    input logic      [  SlotW-1:0] job_tag,
    input logic      [    UeW-1:0] job_ue,
    input logic                    job_no_ue,  // the job reads no UE record
    input logic                    job_fields_bad,  // its own field checks fail

    // QUEUE MODEL
    input logic      [  SeqW-1:0] watch,
    input logic      [  SeqW-1:0] pushed,
    input logic      [  SeqW-1:0] handed,
    input logic      [  SeqW-1:0] outstanding,
    input logic                   hand,
    input logic                   checked,
    input logic                   head_pending,
    input logic      [ DescW-1:0] head_desc,
    input logic      [EpochW-1:0] head_stamp,
    input logic                   head_late,
    input logic                   head_opened,
    input logic                   head_doomed,
    input logic                   head_abort_seen,
    input logic                   head_overrun_seen,
    input logic                   head_open,
    input logic                   presented,
    input logic      [   UeW-1:0] read_ue,
    input logic                   read_parity,
    input ue_cfg_t                read_cfg,
    input logic                   prev_valid,
    input logic                   prev_ready,
    input job_meta_t              prev_meta,
    input logic      [ DescW-1:0] prev_desc,
    input logic      [  SeqW-1:0] wait_cycles,
    input logic                   eligible,

    // FOLLOWED JOB, FOR THE LEMMAS
    input logic              watch_pending,
    input logic [  SeqW-1:0] watch_seq,
    input logic [ DescW-1:0] watch_desc,
    input logic [ SlotW-1:0] watch_tag,
    input logic [EpochW-1:0] watch_stamp,
    input logic              watch_late,
    input logic              watch_opened,
    input logic              watch_doomed,
    input logic              watch_abort_seen,
    input logic              watch_abort_mark,
    input logic              watch_overrun_seen,

    // QUEUE INTERNALS, FOR THE LEMMAS
    input logic                 issue,
    input logic    [  IdxW-1:0] wr_ptr,
    input logic    [  IdxW-1:0] rd_ptr,
    input logic    [ Depth-1:0] entry_valid,
    input logic    [ Depth-1:0] entry_open,
    input logic    [ Depth-1:0] flag_overrun,
    input logic    [ Depth-1:0] flag_abort,
    input logic    [ SlotW-1:0] entry_tag    [Depth],
    input logic    [EpochW-1:0] entry_epoch  [Depth],
    input status_e              entry_status [Depth],
    input logic    [EntryW-1:0] entry_word   [Depth],
    input logic    [ SlotW-1:0] word_tag     [Depth],
    input logic    [   UeW-1:0] word_ue      [Depth],
    input logic                 word_no_ue   [Depth],
    input logic                 word_invalid [Depth],
    input logic                 read_valid,
    input logic    [ SlotW-1:0] read_tag,
    input logic    [EpochW-1:0] read_epoch,
    input status_e              read_status,
    input logic    [EntryW-1:0] read_word,
    input logic    [ SlotW-1:0] read_word_tag,
    input logic    [   UeW-1:0] read_word_ue,
    input logic                 read_word_no_ue,
    input logic                 read_word_invalid,
    input logic                 out_valid,
    input logic    [ SlotW-1:0] out_tag
);

  function automatic logic earlier(input logic [SlotW-1:0] slot_a, input logic [SlotW-1:0] slot_b);
    logic [SlotW-1:0] distance;
    distance = slot_diff(slot_a, slot_b);
    return distance[SlotW-1];
  endfunction

  logic [SlotW-1:0] window;
  logic [EpochW-1:0] window_epoch;
  status_e status;
  logic check_now;
  logic job_cfg_valid;
  logic job_cfg_invalid;
  ue_cfg_t want_cfg;

  assign window = slot - SlotW'(Lag);
  assign window_epoch = Lag != 0 ? epoch_before : epoch_slot;
  assign status = job_meta.status;
  assign check_now = checking && hand && checked;

  // A job that reads no UE record is judged on its own fields alone
  assign job_cfg_valid = job_no_ue ? !job_fields_bad : job_meta.cfg.valid;
  assign job_cfg_invalid = job_no_ue ? job_fields_bad : !job_meta.cfg.valid;
  assign want_cfg = job_no_ue ? '0 : read_cfg;

  // QUEUE PROPERTIES
  always_comb begin
    if (checking) begin
      p_no_push_in_strobe : assert (!(push && busy));
      p_no_issue_in_strobe : assert (!(issue && busy));
      p_outstanding : assert (32'(outstanding) <= Depth + 2);
      p_count :
      assert (32'(count) <= Depth && 32'(count) <= 32'(outstanding) &&
                        32'(outstanding) <= 32'(count) + 2);
      p_next_seq : assert (next_seq == pushed);
      p_seq : assert (!hand || job_meta.seq == handed);
      p_status_code : assert (!job_valid || status <= StInvalid);
      p_snapshot :
      assert (!(presented && (status == StOk || status == StInvalid)) ||
                           (read_ue == job_ue && read_parity == job_meta.epoch[0] &&
                            job_meta.cfg == want_cfg));
      p_held :
      assert (!(prev_valid && !prev_ready) ||
                       (job_valid && job_desc == prev_desc && job_meta.seq == prev_meta.seq &&
                        job_meta.epoch == prev_meta.epoch && job_meta.cfg == prev_meta.cfg &&
                        (status == prev_meta.status ||
                         (prev_meta.status == StOk &&
                          (status == StAborted || status == StOverrun)))));
      p_progress : assert (!(eligible && 32'(wait_cycles) >= ProgressCycles - 1) || hand);
    end
    if (check_now) begin
      p_pushed : assert (head_pending);
      p_desc : assert (job_desc == head_desc);
      p_epoch : assert (job_meta.epoch == head_stamp);
      p_late : assert ((status == StLate) == head_late);
      p_ok :
      assert (status != StOk ||
                     (!head_doomed && head_open && job_meta.epoch == window_epoch &&
                      job_cfg_valid));
      p_invalid :
      assert (status != StInvalid || (!head_late && head_opened && job_cfg_invalid));
      p_overrun : assert (status != StOverrun || head_overrun_seen);
      p_aborted : assert (status != StAborted || head_abort_seen);
    end
  end

  // LEMMAS
  // White-box facts that make the properties above inductive. They tie the
  // ring, the two dispatch stages and the followed job to the models.
  logic [SeqW-1:0] position;
  logic in_out;
  logic in_read;
  logic in_ring;
  logic [IdxW-1:0] ring_index;

  assign position = watch - handed;
  assign in_out = watch_pending && out_valid && position == '0;
  assign in_read = watch_pending && read_valid && position == SeqW'(out_valid);
  assign in_ring = watch_pending && position >= SeqW'(out_valid) + SeqW'(read_valid);
  assign ring_index = rd_ptr + IdxW'(position - SeqW'(out_valid) - SeqW'(read_valid));

  always_comb begin
    if (checking) begin
      l_pointers : assert (wr_ptr == IdxW'(32'(rd_ptr) + 32'(count)));
      l_stages : assert (outstanding == SeqW'(count) + SeqW'(read_valid) + SeqW'(out_valid));
      l_out_seq : assert (!out_valid || job_meta.seq == handed);
      l_out_tag : assert (!out_valid || out_tag == job_tag);
      l_out_ok :
      assert (!(out_valid && status == StOk) ||
                         (loaded && out_tag == window && job_meta.epoch == window_epoch &&
                          job_cfg_valid));
      l_out_invalid : assert (!(out_valid && status == StInvalid) || job_cfg_invalid);
      l_read_seq : assert (!read_valid || read_word[DescW+UeW+:SeqW] == handed + SeqW'(out_valid));
      l_read_tag :
      assert (!read_valid || (read_tag == read_word_tag && read_word[DescW+:UeW] == read_word_ue &&
                              read_word[NoUeBit] == read_word_no_ue &&
                              read_word[InvalidBit] == read_word_invalid));
      l_read_ok :
      assert (!(read_valid && read_status == StOk) ||
                          (loaded && read_tag == window && read_epoch == window_epoch));
      l_read_status : assert (!read_valid || read_status <= StLate);
      l_unloaded :
      assert (loaded || ((!read_valid || read_epoch == '0) &&
                                      (!out_valid || job_meta.epoch == '0) &&
                                      (!watch_pending || watch_stamp == '0)));

      l_watch_pending : assert (watch_pending == (position < outstanding));
      l_watch_seq : assert (!watch_pending || watch_seq == watch);
      l_watch_mark :
      assert (!watch_abort_mark || (abort_kill && watch_tag == aborted_slot && watch_abort_seen));
      l_watch_out :
      assert (!in_out ||
                            (job_desc == watch_desc && out_tag == watch_tag &&
                             job_meta.epoch == watch_stamp &&
                             (status == StLate) == watch_late &&
                             (status != StOk || !watch_doomed) &&
                             (status != StAborted || watch_abort_seen) &&
                             (status != StOverrun || watch_overrun_seen) &&
                             (status != StInvalid || (!watch_late && watch_opened))));
      l_watch_read :
      assert (!in_read ||
                             (read_word[DescW-1:0] == watch_desc && read_tag == watch_tag &&
                              read_epoch == watch_stamp &&
                              (read_status == StLate) == watch_late &&
                              (read_status != StOk || (!watch_doomed && watch_opened)) &&
                              (read_status != StAborted || watch_abort_seen) &&
                              (read_status != StOverrun || watch_overrun_seen)));
    end
  end

  for (genvar index = 0; index < Depth; index++) begin : g_entry
    logic [IdxW-1:0] offset;
    logic watched;

    assign offset  = IdxW'(index) - rd_ptr;
    assign watched = in_ring && ring_index == IdxW'(index);

    always_comb begin
      if (checking) begin
        l_valid : assert (entry_valid[index] == ((IdxW + 1)'(offset) < count));
        l_seq :
        assert (!entry_valid[index] ||
                        entry_word[index][DescW+UeW+:SeqW] ==
                        handed + SeqW'(out_valid) + SeqW'(read_valid) + SeqW'(offset));
        l_tag :
        assert (!entry_valid[index] ||
                        (entry_tag[index] == word_tag[index] &&
                         entry_word[index][DescW+:UeW] == word_ue[index] &&
                         entry_word[index][NoUeBit] == word_no_ue[index] &&
                         entry_word[index][InvalidBit] == word_invalid[index]));
        l_open :
        assert (!entry_valid[index] || entry_open[index] == (loaded && entry_tag[index] == window));
        l_waiting :
        assert (!(entry_valid[index] && entry_status[index] == StOk && loaded) || !earlier(
            entry_tag[index], window
        ));
        l_status : assert (!entry_valid[index] || entry_status[index] <= StLate);
        l_unloaded : assert (!entry_valid[index] || loaded || entry_epoch[index] == '0);
        l_stamp_now :
        assert (!(entry_valid[index] && entry_status[index] == StOk && loaded &&
                                entry_tag[index] == slot) || entry_epoch[index] == epoch_slot);
        l_stamp_open :
        assert (!(entry_valid[index] && entry_status[index] == StOk &&
                                 entry_open[index]) || entry_epoch[index] == window_epoch);
        l_watch_ring :
        assert (!watched ||
                               (entry_word[index][DescW-1:0] == watch_desc &&
                                entry_tag[index] == watch_tag &&
                                entry_epoch[index] == watch_stamp &&
                                (entry_status[index] == StLate) == watch_late &&
                                (entry_status[index] == StOk || entry_status[index] == StLate ||
                                 watch_doomed) &&
                                (entry_status[index] != StOk || !watch_doomed ||
                                 (apply_cycle && flag_overrun[index]) ||
                                 (abort_apply && flag_abort[index])) &&
                                (entry_status[index] != StAborted || watch_abort_seen) &&
                                (entry_status[index] != StOverrun || watch_overrun_seen)));
      end
    end
  end

  // COVER
  always_comb begin
    if (checking) begin
      c_ok : cover (hand && status == StOk);
      c_aborted : cover (hand && status == StAborted);
      c_overrun : cover (hand && status == StOverrun);
      c_late : cover (hand && status == StLate);
      c_invalid : cover (hand && status == StInvalid);
      c_no_ue_ok : cover (hand && status == StOk && job_no_ue);
      c_full : cover (32'(count) == Depth && 32'(outstanding) == Depth + 2);
      c_hand_in_strobe : cover (hand && busy);
      c_progress : cover (eligible && 32'(wait_cycles) == ProgressCycles - 1);
    end
  end

endmodule
