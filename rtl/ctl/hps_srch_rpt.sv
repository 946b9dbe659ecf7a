// Search report assembly in job order.
module hps_srch_rpt
  import hps_pkg::*;
  import hps_srch_pkg::*;
#(
    parameter  int unsigned Jobs     = SrchJobs,
    parameter  int unsigned OrdinalW = OrdW,
    localparam int unsigned JobIdxW  = $clog2(Jobs),
    localparam int unsigned NodeW    = JobIdxW + OrdinalW
) (
    input logic  clk,
    input logic  rst_n,
    input kill_t kill,

    // JOB TABLE HEAD
    input  logic                       head_ready,
    input  logic       [  JobIdxW-1:0] head_index,
    input  status_e                    head_status,
    input  logic       [     SeqW-1:0] head_seq,
    input  logic       [    SlotW-1:0] head_slot,
    input  logic       [      UeW-1:0] head_ue,
    input  logic       [   EpochW-1:0] head_epoch,
    input  rpt_flags_t                 head_flags,
    input  logic       [HitCountW-1:0] head_hits,
    input  kind_e                      head_kind,
    input  uci_job_t                   head_uci,
    input  logic                       head_store_held,
    input  pbch_dec_t                  head_pbch,
    input  bch_verdict_t               head_bch,
    output logic                       release_valid,

    // UCI RESULT STORE
    output logic                                                  word_read,
    output logic         [                     StoreAddrW-1:0] word_read_addr,
    input  logic         [                UciPayloadWordW-1:0] word_read_data,
    input  uci_verdict_t [UciStoreEntries-1:0][UciBlocks-1:0] verdict,
    output logic                                                  store_release,
    output logic         [                   UciStoreIdxW-1:0] store_release_index,

    // HIT MEMORY
    output logic                    list_read,
    output logic      [  NodeW-1:0] list_read_node,
    input  logic                    list_grant,
    input  hit_list_t               list_read_data,
    output logic                    rec_read,
    output logic      [HitIdxW-1:0] rec_read_index,
    input  logic                    rec_grant,
    input  hit_rec_t                rec_read_data,
    output logic                    free_valid,
    output logic      [JobIdxW-1:0] free_owner,

    hps_bch_if.client bch,
    hps_rpt_if.source rpt
);

  typedef enum logic [4:0] {
    Idle,
    Header,
    Scan,
    ScanWait,
    Fetch,
    FetchWait,
    Beat,
    Finish,
    UciInfo,
    UciTimes,
    PayLow,
    PayHigh,
    PayCapture,
    PayForm,
    PayBeat,
    BchInfo,
    BchMask,
    BchResult
  } rpt_state_e;

  rpt_state_e state;
  logic out_valid;
  logic [HitCountW-1:0] total;
  logic [HitCountW-1:0] sent;
  logic [OrdinalW-1:0] ord;
  hit_list_t list;
  logic [HitPerNodeW-1:0] taken;
  hit_rec_t record;
  logic [1:0] beat;
  logic last_hit;
  status_e header_status;
  logic header_ok;
  rpt_header_t header;

  // A kill in the cycle the header is taken still counts.
  always_comb begin
    header_status = head_status;
    if (head_status == StOk && kill_hits(kill, head_slot)) begin
      header_status = kill.status;
    end
    header_ok = header_status == StOk;
    header = '{
        reserved: '0,
        kind: head_kind,
        hit_count: header_ok && head_kind == KindPdcch ? head_hits : '0,
        flags: header_ok && head_kind != KindUci ? head_flags : '0,
        epoch: head_epoch,
        reserved_ue: 1'b0,
        ue: head_ue,
        slot: head_slot,
        seq: head_seq,
        is_search: 1'b1,
        status: header_status
    };
  end
  assign last_hit = sent + 1'b1 == total;

  // UCI BEATS
  // Each block region holds c_0 upwards from bit 0 of its first word. A
  // payload beat takes a 64-bit window of each region with a funnel shift,
  // reversed so that c_0 lands highest, and the upper region is masked to
  // its own bits below A.
  localparam int unsigned WordIdxW = UciAW - 6 + 2;  // signed word index
  localparam logic signed [UciAW+1:0] BeatBits = (UciAW + 2)'(UciPayloadWordW);

  logic [UciStoreIdxW-1:0] uci_store;
  logic uci_two_blocks;
  logic uci_ok;
  logic [UciAW-1:0] low_bits;  // A_r of the lower region
  logic [UciAW-1:0] padded;  // A'
  rpt_udec_t info_beat;
  rpt_udec_blocks_t blocks_beat;
  uci_verdict_t [UciBlocks-1:0] head_verdict;
  logic signed [WordIdxW-1:0] low_word;
  logic signed [WordIdxW-1:0] high_word;
  logic [5:0] low_shift;
  logic [5:0] high_shift;
  logic signed [UciAW+1:0] mask_from;
  logic signed [UciAW+1:0] mask_to;
  logic [UciAW-6:0] beats_left;
  logic primed;
  logic read_zero;
  logic read_zero_held;
  logic [UciPayloadWordW-1:0] low_prev;
  logic [UciPayloadWordW-1:0] low_new;
  logic [UciPayloadWordW-1:0] high_prev;
  logic [UciPayloadWordW-1:0] high_new;
  logic [UciPayloadWordW-1:0] high_mask;
  logic [UciPayloadWordW-1:0] payload_beat;

  function automatic logic [UciPayloadWordW-1:0] window(
      input logic [UciPayloadWordW-1:0] upper, input logic [UciPayloadWordW-1:0] lower,
      input logic [5:0] shift);
    logic [UciPayloadWordW-1:0] picked;
    logic [UciPayloadWordW-1:0] flipped;
    picked = UciPayloadWordW'({upper, lower} >> shift);
    for (int index = 0; index < UciPayloadWordW; index++) begin
      flipped[index] = picked[UciPayloadWordW-1-index];
    end
    return flipped;
  endfunction

  function automatic logic in_region(input logic signed [WordIdxW-1:0] index);
    return index >= 0 && index < $signed(WordIdxW'(StoreWords));
  endfunction

  always_comb begin
    head_verdict = verdict[head_uci.store];
    padded = head_uci.a + UciAW'(head_uci.a[0]);
    low_bits = head_uci.blk.two_blocks ? padded >> 1 : head_uci.a;
    info_beat = '{
        reserved: '0,
        missing1: uci_ok && head_uci.blk.two_blocks && head_verdict[1].missing,
        missing0: uci_ok && head_verdict[0].missing,
        pass1: uci_ok && head_uci.blk.two_blocks && head_verdict[1].pass,
        pass0: uci_ok && head_verdict[0].pass,
        two_blocks: head_uci.blk.two_blocks,
        llr_word: head_uci.llr_word,
        e: head_uci.e,
        a: head_uci.a
    };
    blocks_beat = '{
        cycles1: head_uci.blk.two_blocks ? head_verdict[1].cycles : '0,
        metric1: head_uci.blk.two_blocks ? head_verdict[1].metric : '0,
        cycles0: head_verdict[0].cycles,
        metric0: head_verdict[0].metric
    };

    if (mask_from <= 0) begin
      high_mask = '1;
    end else if (mask_from >= BeatBits) begin
      high_mask = '0;
    end else begin
      high_mask = '1 << mask_from[5:0];
    end
    if (mask_to <= 0) begin
      high_mask = '0;
    end else if (mask_to < BeatBits) begin
      high_mask &= ~('1 << mask_to[5:0]);
    end

    payload_beat = window(low_prev, low_new, low_shift)
        | (window(high_prev, high_new, high_shift) & high_mask);
  end

  assign word_read = (state == PayLow || state == PayHigh) && !read_zero;
  assign word_read_addr = state == PayLow ? {uci_store, 1'b0, low_word[StoreWordW-1:0]}
      : {uci_store, 1'b1, high_word[StoreWordW-1:0]};

  always_comb begin
    read_zero = 1'b1;
    if (state == PayLow) begin
      read_zero = !in_region(low_word);
    end else if (state == PayHigh) begin
      read_zero = !uci_two_blocks || !in_region(high_word);
    end
  end

  // PBCH BEATS
  // The mask is asked for while the header waits, and only for an OK report,
  // so every answer is taken in BchMask. The descrambled word is then
  // de-interleaved by G into payload order.
  logic bch_ok;
  logic bch_asked;
  rpt_bdec_t bch_info_beat;
  rpt_bdec_result_t bch_result_beat;
  logic [PbchA-1:0] bch_interleaved;
  logic [PbchA-1:0] bch_payload;

  assign bch.req_valid = (state == Header || state == BchInfo || state == BchMask)
      && head_kind == KindPbch && bch_ok && !bch_asked;
  assign bch.req_bits = head_bch.bits;
  assign bch.req_cell = head_pbch.cell_id;
  assign bch.req_lmax = head_pbch.lmax;
  assign bch.rsp_ready = state == BchMask;

  always_comb begin
    bch_interleaved = head_bch.bits ^ bch.rsp_mask;
    for (int unsigned index = 0; index < PbchA; index++) begin
      bch_payload[PbchA-1-index] = bch_interleaved[PbchA-1-int'(pbch_position(index))];
    end
    bch_info_beat = '{
        reserved: '0,
        missing: bch_ok && head_bch.missing,
        passed: bch_ok ? head_bch.passed : '0,
        nu: bch_ok && head_bch.pass ? head_bch.nu : '0,
        pass: bch_ok && head_bch.pass,
        llr_word: head_uci.llr_word,
        mask: head_pbch.mask,
        lmax: head_pbch.lmax,
        cell_id: head_pbch.cell_id
    };
    bch_result_beat = '0;
    if (head_bch.pass) begin
      bch_result_beat = '{payload: bch_payload, cycles: head_bch.cycles, metric: head_bch.metric};
    end
  end

  // BEAT LAYOUT
  function automatic logic [RptW-1:0] hit_beat(input hit_rec_t rec, input logic [1:0] index);
    case (index)
      2'd0: return RptW'(rec.hit);
      2'd1: return {rec.payload[47:0], rec.cycles};
      2'd2: return rec.payload[111:48];
      default: return RptW'(rec.payload[AMax-1:112]);
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= Idle;
      out_valid <= 1'b0;
      rpt.last <= 1'b0;
      bch_ok <= 1'b0;
      bch_asked <= 1'b0;
    end else begin
      if (state == Idle) begin
        bch_ok <= header_ok;
        bch_asked <= 1'b0;
      end else if (bch.req_valid && bch.req_ready) begin
        bch_asked <= 1'b1;
      end

      case (state)
        Idle: begin
          if (head_ready) begin
            state <= Header;
            out_valid <= 1'b1;
            rpt.last <= head_kind == KindPdcch && (!header_ok || head_hits == '0);
          end
        end
        Header: begin
          if (rpt.ready) begin
            if (head_kind == KindUci) begin
              state <= UciInfo;
              rpt.last <= !uci_ok;
            end else if (head_kind == KindPbch) begin
              state <= BchInfo;
              rpt.last <= !bch_ok;
            end else begin
              out_valid <= 1'b0;
              state <= rpt.last ? Finish : Scan;
            end
          end
        end
        UciInfo: begin
          if (rpt.ready) begin
            if (rpt.last) begin
              out_valid <= 1'b0;
              state <= Finish;
            end else begin
              state <= UciTimes;
            end
          end
        end
        UciTimes: begin
          if (rpt.ready) begin
            out_valid <= 1'b0;
            state <= PayLow;
          end
        end
        BchInfo: begin
          if (rpt.ready) begin
            out_valid <= 1'b0;
            state <= rpt.last ? Finish : BchMask;
          end
        end
        BchMask: begin
          if (bch.rsp_valid) begin
            state <= BchResult;
            out_valid <= 1'b1;
            rpt.last <= 1'b1;
          end
        end
        BchResult: begin
          if (rpt.ready) begin
            out_valid <= 1'b0;
            state <= Finish;
          end
        end
        PayLow: state <= PayHigh;
        PayHigh: state <= PayCapture;
        PayCapture: state <= PayForm;
        PayForm: begin
          if (primed) begin
            state <= PayBeat;
            out_valid <= 1'b1;
            rpt.last <= beats_left == 1;
          end else begin
            state <= PayLow;
          end
        end
        PayBeat: begin
          if (rpt.ready) begin
            out_valid <= 1'b0;
            state <= rpt.last ? Finish : PayLow;
          end
        end
        Scan: begin
          if (list_grant) begin
            state <= ScanWait;
          end
        end
        ScanWait: state <= list_read_data.count == '0 ? Scan : Fetch;
        Fetch: begin
          if (rec_grant) begin
            state <= FetchWait;
          end
        end
        FetchWait: begin
          state <= Beat;
          out_valid <= 1'b1;
          rpt.last <= 1'b0;
        end
        Beat: begin
          if (rpt.ready) begin
            if (beat == 2'd3) begin
              out_valid <= 1'b0;
              if (rpt.last) begin
                state <= Finish;
              end else if (taken != list.count) begin
                state <= Fetch;
              end else begin
                state <= Scan;
              end
            end else begin
              rpt.last <= beat == 2'd2 && last_hit;
            end
          end
        end
        default:  state <= Idle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state)
      Idle: begin
        total <= header_ok ? head_hits : '0;
        sent <= '0;
        ord <= '0;
        rpt.data <= header;
        uci_store <= head_uci.store;
        uci_two_blocks <= head_uci.blk.two_blocks;
        uci_ok <= header_ok && head_store_held;
        low_word <= WordIdxW'(low_bits >> 6);
        high_word <= WordIdxW'(padded >> 6);
        low_shift <= low_bits[5:0];
        high_shift <= padded[5:0];
        mask_from <= (UciAW + 2)'(low_bits);
        mask_to <= (UciAW + 2)'(head_uci.a);
        beats_left <= (UciAW - 5)'((head_uci.a + UciAW'(UciPayloadWordW - 1)) >> 6);
        primed <= 1'b0;
      end
      Header: begin
        if (rpt.ready && head_kind == KindUci) begin
          rpt.data <= RptW'(info_beat);
        end
        if (rpt.ready && head_kind == KindPbch) begin
          rpt.data <= RptW'(bch_info_beat);
        end
      end
      BchMask: begin
        if (bch.rsp_valid) begin
          rpt.data <= RptW'(bch_result_beat);
        end
      end
      UciInfo: begin
        if (rpt.ready) begin
          rpt.data <= RptW'(blocks_beat);
        end
      end
      PayLow: begin
        low_word <= low_word - 1'b1;
        read_zero_held <= read_zero;
      end
      PayHigh: begin
        low_new <= read_zero_held ? '0 : word_read_data;
        high_word <= high_word - 1'b1;
        read_zero_held <= read_zero;
      end
      PayCapture: high_new <= read_zero_held ? '0 : word_read_data;
      PayForm: begin
        low_prev <= low_new;
        high_prev <= high_new;
        primed <= 1'b1;
        if (primed) begin
          rpt.data <= payload_beat;
        end
      end
      PayBeat: begin
        if (rpt.ready) begin
          beats_left <= beats_left - 1'b1;
          mask_from <= mask_from - BeatBits;
          mask_to <= mask_to - BeatBits;
        end
      end
      ScanWait: begin
        list  <= list_read_data;
        taken <= '0;
        ord   <= ord + 1'b1;
      end
      FetchWait: begin
        record <= rec_read_data;
        beat <= '0;
        taken <= taken + 1'b1;
        rpt.data <= hit_beat(rec_read_data, 2'd0);
      end
      Beat: begin
        if (rpt.ready) begin
          beat <= beat + 1'b1;
          rpt.data <= hit_beat(record, beat + 1'b1);
          if (beat == 2'd3) begin
            sent <= sent + 1'b1;
          end
        end
      end
      default: begin
      end
    endcase
  end

  assign rpt.valid = out_valid;

  // HIT MEMORY ACCESS
  assign list_read = state == Scan;
  assign list_read_node = {head_index, ord};
  assign rec_read = state == Fetch;
  assign rec_read_index = list.index[taken[1:0]];
  assign free_valid = state == Finish;
  assign free_owner = head_index;
  assign release_valid = state == Finish;
  assign store_release = state == Finish && head_store_held;
  assign store_release_index = head_uci.store;

endmodule
