module hps_srch_port_chk
  import hps_pkg::*;
  import hps_srch_pkg::*;
#(
    parameter  int unsigned Jobs    = SrchJobs,
    localparam int unsigned JobIdxW = $clog2(Jobs)
) (
    input logic clk,
    input logic rst_n,

    hps_slot_if.sink        slot_bus,
    hps_srch_job_if.sink    job_in,
    hps_cons_if.client      cons,
    hps_dec_cmd_if.source   dec_cmd,
    hps_core_result_if.sink result0,
    hps_core_result_if.sink result1,
    hps_rpt_if.source       rpt,

    input kill_t kill
);

  // START OF CHECKING
  // In hps_top the unit reset is a registered copy of the port reset and
  // holds no known value until the port reset has reached it. Its first two
  // values can make a one-cycle pulse, so checking starts after two reset
  // cycles in a row.
  logic reset_prev = 1'b0;
  logic reset_seen = 1'b0;
  logic checking;

  always_ff @(posedge clk) begin
    reset_prev <= !rst_n;
    if (!rst_n && reset_prev) begin
      reset_seen <= 1'b1;
    end
  end

  assign checking = rst_n && reset_seen;

  // REPORT TRACKING
  // Accepted jobs are remembered in intake order and matched against report headers.
  logic [Jobs-1:0][SeqW-1:0] intake_seq;
  logic [Jobs-1:0][EpochW-1:0] intake_epoch;
  logic [Jobs-1:0][SlotW-1:0] intake_slot;
  status_e [Jobs-1:0] intake_status;
  logic [JobIdxW-1:0] intake_write;
  logic [JobIdxW-1:0] intake_read;
  logic [JobIdxW:0] intake_count;
  logic in_packet;
  logic [HitCountW+2:0] beats_left;
  logic uci_info;  // beat 1 of a UCI report is next
  logic uci_ok;
  logic bch_info;  // beat 1 of a PBCH report is next
  rpt_udec_t info;
  rpt_bdec_t bdec;
  logic accept;
  logic beat;
  logic header_beat;
  rpt_header_t header;

  assign accept = job_in.valid && job_in.ready;
  assign beat = rpt.valid && rpt.ready;
  assign header_beat = beat && !in_packet;
  assign header = rpt_header_t'(rpt.data);
  assign info = rpt_udec_t'(rpt.data);
  assign bdec = rpt_bdec_t'(rpt.data);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      intake_write <= '0;
      intake_read <= '0;
      intake_count <= '0;
      in_packet <= 1'b0;
      beats_left <= '0;
      uci_info <= 1'b0;
      uci_ok <= 1'b0;
      bch_info <= 1'b0;
    end else begin
      if (accept) begin
        intake_seq[intake_write] <= job_in.job.meta.seq;
        intake_epoch[intake_write] <= job_in.job.meta.epoch;
        intake_slot[intake_write] <= job_in.job.desc.slot;
        intake_status[intake_write] <= job_in.job.meta.status;
        intake_write <= intake_write + 1'b1;
      end
      if (header_beat) begin
        intake_read <= intake_read + 1'b1;
      end
      intake_count <= intake_count + (JobIdxW + 1)'(accept) - (JobIdxW + 1)'(header_beat);
      if (beat) begin
        in_packet <= !rpt.last;
        uci_info  <= header_beat && header.kind == KindUci;
        bch_info  <= header_beat && header.kind == KindPbch;
        if (header_beat) begin
          uci_ok <= header.status == StOk;
          if (header.kind == KindPbch) begin
            beats_left <= header.status == StOk ? (HitCountW + 3)'(2) : (HitCountW + 3)'(1);
          end else begin
            beats_left <= (HitCountW + 3)'(header.hit_count) * 4;
          end
        end else if (uci_info) begin
          beats_left <= (HitCountW + 3)'((info.a + UciAW'(RptW - 1)) / RptW) + 1'b1;
        end else begin
          beats_left <= beats_left - 1'b1;
        end
      end
    end
  end

  // WINDOW EPOCH
  // The decode key carries the slot and not the epoch. Sharing a decode is
  // safe because every OK job of one slot carries that slot's epoch, which the
  // slot sequencer guarantees and the first property checks at the port.
  function automatic logic epoch_agrees(input logic [SlotW-1:0] slot,
                                        input logic [EpochW-1:0] epoch, input logic parity_only);
    for (int unsigned held = 0; held < Jobs; held++) begin
      logic [JobIdxW-1:0] index;
      index = intake_read + JobIdxW'(held);
      if (held < 32'(intake_count) && intake_status[index] == StOk
          && intake_slot[index] == slot) begin
        if (parity_only ? intake_epoch[index][0] != epoch[0] : intake_epoch[index] != epoch) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  a_window_epoch :
  assert property (@(posedge clk) disable iff (!checking)
                   accept && job_in.job.meta.status == StOk
                   |-> epoch_agrees(
      job_in.job.desc.slot, job_in.job.meta.epoch, 1'b0
  ));

  // RESET
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !rpt.valid && !dec_cmd.valid && !cons.req_valid
                   && !result0.ready && !result1.ready);

  // HANDSHAKES
  a_rpt_held :
  assert property (@(posedge clk) disable iff (!checking)
                   rpt.valid && !rpt.ready |=> rpt.valid && $stable(
      rpt.data
  ) && $stable(
      rpt.last
  ));

  a_cmd_held :
  assert property (@(posedge clk) disable iff (!checking)
                   dec_cmd.valid && !dec_cmd.ready && !kill_hits(
      kill, dec_cmd.cmd.slot
  ) |=> dec_cmd.valid && $stable(
      dec_cmd.cmd
  ));

  a_cons_held :
  assert property (@(posedge clk) disable iff (!checking)
                   cons.req_valid && !cons.req_ready |=> (cons.req_valid && $stable(
      cons.req
  )) || cons.flush);

  a_cons_flush_alone :
  assert property (@(posedge clk) disable iff (!checking) cons.flush |-> !cons.req_valid);

  a_cons_k_within_e :
  assert property (@(posedge clk) disable iff (!checking)
                   cons.req_valid |-> UciEW'(cons.req.k) <= cons.req.e);

  a_result0_release :
  assert property (@(posedge clk) disable iff (!checking) result0.ready |-> result0.valid);

  a_result1_release :
  assert property (@(posedge clk) disable iff (!checking) result1.ready |-> result1.valid);

  // REPORTS
  a_report_order :
  assert property (@(posedge clk) disable iff (!checking)
                   header_beat |-> intake_count != '0 && header.seq == intake_seq[intake_read]
                   && header.epoch == intake_epoch[intake_read] && header.is_search);

  a_token_status_kept :
  assert property (@(posedge clk) disable iff (!checking)
                   header_beat && intake_status[intake_read] != StOk
                   |-> header.status == intake_status[intake_read]);

  a_token_no_hits :
  assert property (@(posedge clk) disable iff (!checking)
                   header_beat && header.status != StOk
                   |-> header.hit_count == '0 && header.flags == '0
                   && rpt.last == (header.kind == KindPdcch));

  // A UCI report has beat 1, and when OK beat 2 and ceil(A / 64) payload beats.
  a_hit_beats :
  assert property (@(posedge clk) disable iff (!checking)
                   beat |-> rpt.last == (header_beat ? header.kind == KindPdcch && header.hit_count == '0
                   : uci_info ? !uci_ok : beats_left == 1));

  a_uci_no_hits :
  assert property (@(posedge clk) disable iff (!checking)
                   header_beat && header.kind == KindUci |-> header.hit_count == '0
                   && header.flags == '0);

  // A block with LLRs missing never passes, and a report that is not OK
  // flags nothing
  a_uci_missing_fails :
  assert property (@(posedge clk) disable iff (!checking)
                   beat && uci_info |-> !(info.missing0 && info.pass0)
                   && !(info.missing1 && info.pass1)
                   && (uci_ok || (!info.missing0 && !info.missing1))
                   && (info.two_blocks || !info.missing1));

  // A PBCH report flags only a full table, and its beat 1 counts the
  // passing hypotheses of its own mask, with the winner among them
  a_bch_header :
  assert property (@(posedge clk) disable iff (!checking)
                   header_beat && header.kind == KindPbch |-> header.hit_count == '0
                   && !header.flags.skipped && !header.flags.hits_dropped && !header.flags.truncated
                   && header.ue == '0);

  a_bch_info :
  assert property (@(posedge clk) disable iff (!checking)
                   beat && bch_info |-> bdec.reserved == '0
                   && (uci_ok ? bdec.pass == (bdec.passed != '0)
                       && 32'(bdec.passed) <= $countones(bdec.mask)
                       && (!bdec.pass || bdec.mask[bdec.nu])
                       : !bdec.pass && bdec.nu == '0 && bdec.passed == '0 && !bdec.missing));

  a_jobs_bounded :
  assert property (@(posedge clk) disable iff (!checking) intake_count <= (JobIdxW + 1)'(Jobs));

endmodule
