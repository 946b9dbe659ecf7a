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
    output logic                       release_valid,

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

    hps_rpt_if.source rpt
);

  typedef enum logic [2:0] {
    Idle,
    Header,
    Scan,
    ScanWait,
    Fetch,
    FetchWait,
    Beat,
    Finish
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
        kind: KindPdcch,
        hit_count: header_ok ? head_hits : '0,
        flags: header_ok ? head_flags : '0,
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
    end else begin
      case (state)
        Idle: begin
          if (head_ready) begin
            state <= Header;
            out_valid <= 1'b1;
            rpt.last <= !header_ok || head_hits == '0;
          end
        end
        Header: begin
          if (rpt.ready) begin
            out_valid <= 1'b0;
            state <= rpt.last ? Finish : Scan;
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

endmodule
