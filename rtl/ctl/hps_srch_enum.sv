// Search job intake and candidate enumeration, one candidate a cycle.
module hps_srch_enum
  import hps_pkg::*;
  import hps_srch_pkg::*;
#(
    parameter  int unsigned Jobs     = SrchJobs,
    parameter  int unsigned OrdinalW = OrdW,
    localparam int unsigned JobIdxW  = $clog2(Jobs)
) (
    input logic  clk,
    input logic  rst_n,
    input kill_t kill,

    hps_srch_job_if.sink job_in,

    // JOB TABLE
    input  logic                    space,
    input  logic      [JobIdxW-1:0] tail_index,
    output logic                    accept_valid,
    output srch_job_t               accept_job,
    output logic                    skip_valid,
    output logic      [JobIdxW-1:0] skip_job,
    output logic                    invalid_valid,
    output logic      [JobIdxW-1:0] invalid_job,
    output logic                    blk_valid,
    output logic      [JobIdxW-1:0] blk_job,
    output uci_blk_t                blk_out,

    // UCI RESULT STORE AND TABLE ROOM
    input  logic                          store_space,
    input  logic [UciStoreIdxW-1:0]       store_free,
    output logic                          store_take,
    output logic [JobIdxW-1:0]            store_job,
    output logic [UciStoreIdxW-1:0]       store_index,
    input  logic                          table_room,
    input  logic                          table_room_two,

    // LOOKUPS, one a cycle
    output logic                    look_valid,
    output logic                    look_end,
    output logic     [ JobIdxW-1:0] look_job,
    output logic     [OrdinalW-1:0] look_ord,
    output dec_key_t                look_key,
    output logic                    look_parity  // epoch parity of the job
);

  localparam int unsigned AlCodes = 1 << AlCodeW;

  typedef enum logic [2:0] {
    Idle,
    Run,
    UciSize,
    UciCheck,
    UciWait,
    UciIssue,
    BchCheck,
    BchIssue
  } enum_state_e;

  // CURRENT JOB
  enum_state_e state;
  logic live;  // OK and not killed since intake
  logic [JobIdxW-1:0] job;
  logic [SlotW-1:0] job_slot;
  logic job_parity;
  logic [CinitW-1:0] job_c_init;
  logic [SizeNum-1:0][AW-1:0] job_size;
  // Indexed by the 3-bit AL code, so the unused codes 5 to 7 are held at zero
  logic [AlCodes-1:0][CandCountW-1:0] job_count;
  logic [AlCodes-1:0][CandPerAl-1:0][CceW-1:0] job_cce;
  al_code_t al;
  logic [CandCountW-1:0] index;
  logic size_index;

  // UCI JOB
  logic [UciAW-1:0] uci_a;
  logic [UciEW-1:0] uci_e;
  logic [WordAddrW-1:0] uci_w;
  logic uci_ue_valid;
  uci_blk_t uci_blk;
  logic uci_bad_fields;
  logic uci_bad;
  logic uci_block;

  // PBCH JOB
  localparam int unsigned PbchLastWord = (BankLlrs - PbchE) / LlrsPerWord;  // 1,832

  logic [PbchCellW-1:0] bch_cell;
  lmax_e bch_lmax;
  logic [PbchNuNum-1:0] bch_left;  // hypotheses not yet issued
  logic [PbchNuW-1:0] bch_nu;
  logic bch_last;
  logic bch_bad;

  // INTAKE
  logic [AlNum-1:0][CandCountW-1:0] in_count;
  logic [AlNum-1:0] in_present;
  al_code_t in_first_al;
  logic intake_live;

  assign job_in.ready = state == Idle && space;
  assign accept_valid = job_in.valid && job_in.ready;
  assign accept_job   = job_in.job;

  always_comb begin
    in_first_al = '0;
    for (int code = AlNum - 1; code >= 0; code--) begin
      in_count[code] = job_in.job.desc.count[code] > CandCountW'(CandPerAl) ?
          CandCountW'(CandPerAl) : job_in.job.desc.count[code];
      in_present[code] = in_count[code] != '0;
      if (in_present[code]) begin
        in_first_al = al_code_t'(code);
      end
    end
    intake_live = job_in.job.meta.status == StOk && !kill_hits(kill, job_in.job.desc.slot)
        && (job_in.job.desc.kind != KindPdcch || in_present != '0);
  end

  // ITERATION
  logic [AlNum-1:0] later_present;
  al_code_t next_al;
  logic last_start;
  logic last_candidate;
  logic stop;

  always_comb begin
    next_al = al;
    later_present = '0;
    for (int code = AlNum - 1; code >= 0; code--) begin
      if (al_code_t'(code) > al && job_count[code] != '0) begin
        later_present[code] = 1'b1;
        next_al = al_code_t'(code);
      end
    end
    last_start = index + 1'b1 == job_count[al];
    last_candidate = size_index && last_start && later_present == '0;
    stop = !live || kill_hits(kill, job_slot);
  end

  // UCI CHECKS
  // The sizes are registered before the rate rule to keep the adders apart.
  logic [UciPcNum-1:0] uci_pc;
  logic uci_last_block;
  logic uci_room;

  always_comb begin
    uci_bad_fields = uci_a < UciAW'(UciAMin) || uci_a > UciAW'(UciAMax) || uci_e[0]
        || uci_e < UciEW'(UciEMin) || uci_e > UciEW'(UciEMax)
        || (UciEW + 1)'({uci_w, 2'b00}) + (UciEW + 1)'(uci_e) > (UciEW + 1)'(BankLlrs)
        || !uci_ue_valid;
    uci_pc = uci_blk.long_crc ? '0 : UciPcNum'(UciPcNum);
    uci_bad = uci_bad_fields || UciEW'(uci_blk.k) + UciEW'(uci_pc) > uci_blk.e;
    uci_last_block = uci_block == uci_blk.two_blocks;
    uci_room = store_space && (uci_blk.two_blocks ? table_room_two : table_room);
  end

  // PBCH CHECKS AND HYPOTHESES
  always_comb begin
    bch_bad = bch_cell > PbchCellW'(PbchCellMax) || bch_lmax == LmaxReserved || bch_left == '0
        || (bch_lmax == Lmax4 && bch_left[PbchNuNum-1:PbchNuNum/2] != '0)
        || uci_w > WordAddrW'(PbchLastWord);
    bch_nu = '0;
    for (int nu = PbchNuNum - 1; nu >= 0; nu--) begin
      if (bch_left[nu]) begin
        bch_nu = PbchNuW'(nu);
      end
    end
    bch_last = (bch_left & (bch_left - 1'b1)) == '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= Idle;
      live  <= 1'b0;
    end else begin
      case (state)
        Idle: begin
          if (accept_valid) begin
            case (job_in.job.desc.kind)
              KindUci: state <= UciSize;
              KindPbch: state <= BchCheck;
              default: state <= Run;
            endcase
            live <= intake_live;
          end
        end
        Run: begin
          if (stop || last_candidate) begin
            state <= Idle;
            live  <= 1'b0;
          end
        end
        UciSize: begin
          state <= UciCheck;
          live  <= !stop;
        end
        UciCheck: begin
          state <= UciWait;
          live  <= !stop && !uci_bad;
        end
        UciWait: begin
          if (stop) begin
            state <= Idle;
            live  <= 1'b0;
          end else if (uci_room) begin
            state <= UciIssue;
          end
        end
        UciIssue: begin
          if (stop || uci_last_block) begin
            state <= Idle;
            live  <= 1'b0;
          end
        end
        BchCheck: begin
          state <= BchIssue;
          live  <= !stop && !bch_bad;
        end
        BchIssue: begin
          if (stop || bch_last) begin
            state <= Idle;
            live  <= 1'b0;
          end
        end
        default: state <= Idle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == Idle) begin
      if (accept_valid) begin
        job <= tail_index;
        job_slot <= job_in.job.desc.slot;
        job_parity <= job_in.job.meta.epoch[0];
        case (job_in.job.desc.kind)
          KindUci:
          job_c_init <= uci_c_init_of(job_in.job.meta.cfg.uci_rnti, job_in.job.meta.cfg.uci_nid);
          KindPbch: job_c_init <= CinitW'(job_in.job.desc.pbch.cell_id);
          default: job_c_init <= c_init_of(job_in.job.meta.cfg.n_rnti, job_in.job.meta.cfg.n_id);
        endcase
        job_size <= job_in.job.meta.cfg.size;
        job_count <= (AlCodes * CandCountW)'(in_count);
        job_cce <= (AlCodes * CandPerAl * CceW)'(job_in.job.desc.cce);
        al <= in_first_al;
        index <= '0;
        size_index <= 1'b0;
        uci_a <= job_in.job.desc.a;
        uci_e <= job_in.job.desc.e;
        uci_w <= job_in.job.desc.llr_word;
        uci_ue_valid <= job_in.job.meta.cfg.valid;
        uci_block <= 1'b0;
        bch_cell <= job_in.job.desc.pbch.cell_id;
        bch_lmax <= job_in.job.desc.pbch.lmax;
        bch_left <= job_in.job.desc.pbch.mask;
      end
    end else if (state == Run) begin
      if (!size_index) begin
        size_index <= 1'b1;
      end else begin
        size_index <= 1'b0;
        if (last_start) begin
          al <= next_al;
          index <= '0;
        end else begin
          index <= index + 1'b1;
        end
      end
    end else if (state == UciIssue) begin
      uci_block <= 1'b1;
    end else if (state == BchIssue) begin
      bch_left <= bch_left & (bch_left - 1'b1);
    end
    if (state == UciSize) begin
      uci_blk <= uci_blk_of(uci_a, uci_e);
    end
  end

  // UCI EVENTS
  assign blk_valid = state == UciCheck;
  assign blk_job = job;
  assign blk_out = uci_blk;
  assign invalid_valid = (state == UciCheck && live && uci_bad) || (state == BchCheck && live && bch_bad);
  assign invalid_job = job;
  assign store_take = state == UciWait && !stop && uci_room;
  assign store_job = job;
  assign store_index = store_free;

  // CANDIDATE STAGE
  logic cand_valid;  // a candidate to check
  logic cand_end;  // last item of the job
  logic cand_first;
  logic cand_repeat;  // size 1 equal to size 0
  logic cand_uci;  // UCI or PBCH, no skip rules
  logic [JobIdxW-1:0] cand_job;
  dec_key_t cand_key;
  logic cand_parity;
  logic first_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_valid <= 1'b0;
      cand_end <= 1'b0;
      first_pending <= 1'b0;
    end else begin
      cand_valid <= (state == Run || state == UciIssue || state == BchIssue) && !stop;
      cand_end <= state == Run && (stop || last_candidate)
          || state == UciWait && stop || state == UciIssue && (stop || uci_last_block)
          || state == BchIssue && (stop || bch_last);
      if (accept_valid) begin
        first_pending <= 1'b1;
      end else if (state == Run || state == UciIssue || state == BchIssue) begin
        first_pending <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state != Idle) begin
      cand_first <= first_pending;
      cand_repeat <= state == Run && size_index && job_size[1] == job_size[0];
      cand_uci <= state != Run;
      cand_job <= job;
      cand_parity <= job_parity;
      if (state == Run) begin
        cand_key <= '{
            kind: KindPdcch,
            slot: job_slot,
            al: al,
            cce: job_cce[al][index[CandCountW-2:0]],
            a: job_size[size_index],
            c_init: job_c_init
        };
      end else if (state == BchIssue) begin
        cand_key <= '{
            kind: KindPbch,
            slot: job_slot,
            al: al_code_t'(PbchAlCode),
            cce: CceW'({job, bch_nu}),
            a: AW'(PbchA),
            c_init: job_c_init
        };
      end else begin
        cand_key <= '{
            kind: KindUci,
            slot: job_slot,
            al: '0,
            cce: CceW'({job, uci_block}),
            a: '0,
            c_init: job_c_init
        };
      end
    end
  end

  // CHECK STAGE
  logic bad_size;
  logic bad_cce;
  logic bad_rate;
  logic cand_skip;
  logic cand_look;
  logic [OrdinalW-1:0] ord_next;

  always_comb begin
    bad_size  = cand_key.a < AW'(AMin) || cand_key.a > AW'(AMax);
    bad_cce   = {1'b0, cand_key.cce} + (CceW + 1)'(al_of_code(cand_key.al)) > (CceW + 1)'(CceNum);
    bad_rate  = EW'(cand_key.a) + EW'(CrcW) > e_of_al(cand_key.al);
    cand_skip = cand_valid && !cand_uci && !cand_repeat && (bad_size || bad_cce || bad_rate);
    cand_look = cand_valid && !cand_repeat && !cand_skip && !kill_hits(kill, cand_key.slot);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_valid <= 1'b0;
      look_end   <= 1'b0;
      skip_valid <= 1'b0;
      ord_next   <= '0;
    end else begin
      look_valid <= cand_look;
      look_end   <= cand_end;
      skip_valid <= cand_skip;
      if (cand_valid && cand_first) begin
        ord_next <= OrdinalW'(cand_look);
      end else if (cand_look) begin
        ord_next <= ord_next + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cand_valid || cand_end) begin
      look_job <= cand_job;
      look_ord <= cand_first ? '0 : ord_next;
      look_key <= cand_key;
      look_parity <= cand_parity;
    end
  end

  assign skip_job = look_job;

endmodule
