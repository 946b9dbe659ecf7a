// Dispatch of decode entries through code construction to rate recovery.
module hps_srch_disp
  import hps_pkg::*;
  import hps_srch_pkg::*;
#(
    parameter  int unsigned Jobs    = SrchJobs,
    parameter  int unsigned Entries = DecEntries,
    localparam int unsigned JobIdxW = $clog2(Jobs),
    localparam int unsigned EntIdxW = $clog2(Entries)
) (
    input logic  clk,
    input logic  rst_n,
    input kill_t kill,

    // DECODE TABLE
    input  logic                   disp_valid,
    input  logic     [EntIdxW-1:0] disp_entry,
    input  logic                   disp_generation,
    input  dec_key_t               disp_key,
    input  logic                   disp_parity,
    output logic                   disp_take,

    // UCI FIELDS OF THE JOBS
    input uci_job_t [Jobs-1:0] job_uci,

    hps_cons_if.client    cons,
    hps_dec_cmd_if.source dec_cmd,
    hps_stop_if.reader    stop_rd
);

  typedef enum logic [1:0] {
    Idle,
    Request,
    Wait,
    Flush
  } cons_state_e;

  // CONSTRUCTION STAGE
  cons_state_e state;
  logic [EntIdxW-1:0] entry;
  logic generation;
  dec_key_t key;
  logic parity;
  logic [KW-1:0] k;
  logic handoff;
  logic cmd_valid;
  logic cmd_killed;
  logic [UciKW-1:0] uci_k;
  logic [UciEW-1:0] uci_e;
  logic uci_long_crc;
  logic [WordAddrW-1:0] llr_word;
  logic block;
  logic [BankLlrW-1:0] llr_start;
  logic [JobIdxW-1:0] owner;

  // A UCI key holds its job above the block, a PBCH key above nu
  assign owner = disp_key.kind == KindPbch ? disp_key.cce[PbchNuW+:JobIdxW]
      : disp_key.cce[JobIdxW:1];

  assign disp_take = state == Idle && disp_valid;

  assign k = KW'(key.a) + KW'(CrcW);
  assign llr_start = {llr_word, 2'b00} + (block ? BankLlrW'(uci_e) : '0);
  assign cons.req_valid = state == Request;
  assign cons.req = key.kind == KindUci ? '{kind: KindUci, k: uci_k, e: uci_e}
      : '{kind: KindPdcch, k: UciKW'(k), e: UciEW'(e_of_al(key.al))};
  assign cons.rsp_ready = state == Wait && (!cmd_valid || dec_cmd.ready);
  assign cons.flush = state == Flush;
  assign handoff = state == Wait && cons.rsp_valid && cons.rsp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= Idle;
    end else begin
      case (state)
        Idle: begin
          if (disp_take && !kill_hits(kill, disp_key.slot)) begin
            state <= Request;
          end
        end
        Request: begin
          if (kill_hits(kill, key.slot)) begin
            state <= Flush;
          end else if (cons.req_ready) begin
            state <= Wait;
          end
        end
        Wait: begin
          if (handoff) begin
            state <= Idle;
          end else if (kill_hits(kill, key.slot)) begin
            state <= Flush;
          end
        end
        default: state <= Idle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (disp_take) begin
      entry <= disp_entry;
      generation <= disp_generation;
      key <= disp_key;
      parity <= disp_parity;
      uci_k <= job_uci[owner].blk.k;
      uci_e <= job_uci[owner].blk.e;
      uci_long_crc <= job_uci[owner].blk.long_crc;
      llr_word <= job_uci[owner].llr_word;
      block <= disp_key.kind == KindUci && disp_key.cce[0];
    end
  end

  // METRIC STOP
  // The threshold address is held from the cycle after the take until the
  // hand-off, and the table answers one cycle later. A hand-off comes at the
  // earliest in the cycle after the request, so the thresholds are settled.
  localparam int unsigned ProductW = KW + StopMultW;

  logic [StopPoints-1:0][ProductW-1:0] stop_product;
  logic [StopPoints-1:0][KW-1:0] stop_index;

  assign stop_rd.parity = parity;
  assign stop_rd.al = key.al;
  assign stop_rd.k_bin = stop_k_bin(k);

  always_comb begin
    for (int unsigned point = 0; point < StopPoints; point++) begin
      stop_product[point] = ProductW'(k) * ProductW'(StopSixteenths[point]);
      stop_index[point]   = stop_product[point][ProductW-1:StopMultW];
    end
  end

  // COMMAND STAGE
  assign cmd_killed = kill_hits(kill, dec_cmd.cmd.slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid <= 1'b0;
    end else if (handoff) begin
      cmd_valid <= !kill_hits(kill, key.slot);
    end else if (dec_cmd.ready || cmd_killed) begin
      cmd_valid <= 1'b0;
    end
  end

  assign dec_cmd.valid = cmd_valid;

  always_ff @(posedge clk) begin
    if (handoff) begin
      if (key.kind == KindUci) begin
        dec_cmd.cmd <= '{
            entry: entry,
            generation: generation,
            slot: key.slot,
            bank: key.slot[0],
            kind: KindUci,
            nu: '0,
            al: '0,
            cce: '0,
            a: '0,
            c_init: key.c_init,
            stop: '0,
            uci: '{block: block, long_crc: uci_long_crc, e: uci_e, llr_start: llr_start},
            cons: cons.rsp
        };
      end else if (key.kind == KindPbch) begin
        dec_cmd.cmd <= '{
            entry: entry,
            generation: generation,
            slot: key.slot,
            bank: key.slot[0],
            kind: KindPbch,
            nu: key.cce[PbchNuW-1:0],
            al: key.al,
            cce: '0,
            a: key.a,
            c_init: key.c_init,
            stop: '{index: stop_index, threshold: stop_rd.threshold},
            uci: '{block: 1'b0, long_crc: 1'b0, e: UciEW'(PbchE), llr_start: llr_start},
            cons: cons.rsp
        };
      end else begin
        dec_cmd.cmd <= '{
            entry: entry,
            generation: generation,
            slot: key.slot,
            bank: key.slot[0],
            kind: KindPdcch,
            nu: '0,
            al: key.al,
            cce: key.cce,
            a: key.a,
            c_init: key.c_init,
            stop: '{index: stop_index, threshold: stop_rd.threshold},
            uci: '0,
            cons: cons.rsp
        };
      end
    end
  end

endmodule
