// Result walk: screens core results, checks every consumer's RNTIs and stores the hits.
module hps_srch_walk
  import hps_pkg::*;
  import hps_srch_pkg::*;
#(
    parameter  int unsigned Jobs     = SrchJobs,
    parameter  int unsigned OrdinalW = OrdW,
    parameter  int unsigned Entries  = DecEntries,
    localparam int unsigned JobIdxW  = $clog2(Jobs),
    localparam int unsigned EntIdxW  = $clog2(Entries),
    localparam int unsigned NodeW    = JobIdxW + OrdinalW
) (
    input logic  clk,
    input logic  rst_n,
    input kill_t kill,

    hps_core_result_if.sink result0,
    hps_core_result_if.sink result1,
    hps_missing_if.sink     missing_in,

    // DECODE TABLE
    input  entry_state_e [Entries-1:0] ent_state,
    input  logic         [Entries-1:0] ent_generation,
    output logic                       walk_begin,
    output logic         [EntIdxW-1:0] walk_entry,
    output logic                       walk_end,
    input  logic         [  SlotW-1:0] walk_slot,
    input  al_code_t                   walk_al,
    input  logic         [   CceW-1:0] walk_cce,
    input  logic         [     AW-1:0] walk_a,
    input  kind_e                      walk_kind,
    input  logic         [  NodeW-1:0] walk_head,
    input  logic         [  NodeW-1:0] walk_tail,
    output logic                       link_read,
    output logic         [  NodeW-1:0] link_node,
    input  logic                       link_grant,
    input  logic         [  NodeW-1:0] link_next,

    // JOB TABLE
    input  logic [   Jobs-1:0][RntiNum-1:0]            job_rnti_valid,
    input  logic [   Jobs-1:0][RntiNum-1:0][RntiW-1:0] job_rnti,
    input  logic [   Jobs-1:0][     AW-1:0]            job_size0,
    input  uci_job_t [Jobs-1:0]                        job_uci,
    output logic                                       walked_valid,
    output logic [JobIdxW-1:0]                         walked_job,
    output logic [   Jobs-1:0]                         walk_held,
    output logic                                       hit_valid,
    output logic [JobIdxW-1:0]                         hit_job,
    output logic                                       drop_valid,
    output logic [JobIdxW-1:0]                         drop_job,

    // HIT MEMORY
    input  logic                    rec_space,
    input  logic      [HitIdxW-1:0] rec_index,
    output logic                    rec_write,
    output logic      [JobIdxW-1:0] rec_owner,
    output hit_rec_t                rec_data,
    output logic                    list_write,
    output logic      [  NodeW-1:0] list_node,
    output hit_list_t               list_data,

    // UCI RESULT STORE
    output logic                       word_write,
    output logic [       StoreAddrW-1:0] word_addr,
    output logic [  UciPayloadWordW-1:0] word_data,
    output logic                       verdict_write,
    output logic [     UciStoreIdxW-1:0] verdict_index,
    output logic                       verdict_block,
    output uci_verdict_t               verdict_data,

    // PBCH HYPOTHESIS
    output logic                       bch_valid,
    output logic         [JobIdxW-1:0] bch_job,
    output bch_hypothesis_t            bch_hypothesis
);

  typedef enum logic [3:0] {
    Idle,
    Begin,
    Eval,
    Find,
    Select,
    Shape,
    Store,
    List,
    Next,
    Release,
    UciWord,
    UciDone,
    BchPick,
    BchDone
  } walk_state_e;

  walk_state_e state;
  logic port;
  logic [EntIdxW-1:0] entry;
  logic generation;
  logic [ListSize-1:0] result_failed;
  logic [ListSize-1:0][PmBaseW-1:0] result_metric;
  logic [ListSize-1:0][CrcW-1:0] result_syndrome;
  logic [ListSize-1:0][KMax-1:0] result_bits;
  logic [CycleW-1:0] result_cycles;
  logic result_uci_pass;
  logic [PmBaseW-1:0] result_uci_metric;
  logic [StoreWords*UciPayloadWordW-1:0] result_uci_bits;

  always_comb begin
    if (port) begin
      result_failed = result1.result.failed;
      result_metric = result1.result.metric;
      result_syndrome = result1.result.syndrome;
      result_bits = result1.result.bits;
      result_cycles = result1.result.cycles;
      result_uci_pass = result1.result.uci_pass;
      result_uci_metric = result1.result.uci_metric;
      result_uci_bits = (StoreWords * UciPayloadWordW)'(result1.result.uci_bits);
    end else begin
      result_failed = result0.result.failed;
      result_metric = result0.result.metric;
      result_syndrome = result0.result.syndrome;
      result_bits = result0.result.bits;
      result_cycles = result0.result.cycles;
      result_uci_pass = result0.result.uci_pass;
      result_uci_metric = result0.result.uci_metric;
      result_uci_bits = (StoreWords * UciPayloadWordW)'(result0.result.uci_bits);
    end
  end
  assign walk_entry = entry;

  // LLRS MISSING
  // Rate recovery writes an entry's flag at its hand-off to a core, so the
  // flag is in place before the entry's result can arrive. The walk reads it
  // in its begin state.
  logic [Entries-1:0] entry_missing;
  logic missing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_missing <= '0;
    end else if (missing_in.valid) begin
      entry_missing[EntIdxW'(missing_in.entry)] <= missing_in.missing;
    end
  end

  // SCREEN
  // A result whose entry was freed or reallocated is released one cycle after
  // it is seen, whatever the walk is doing, so a stale result never waits.
  logic [CoreNum-1:0] offered;
  logic [CoreNum-1:0] current;
  logic [CoreNum-1:0] busy;
  logic [CoreNum-1:0] drop;
  logic [CoreNum-1:0] release_port;
  logic [CoreNum-1:0] ready;

  always_comb begin
    offered = {result1.valid, result0.valid};
    current[0] = ent_state[result0.result.entry] == EntIssued
        && ent_generation[result0.result.entry] == result0.result.generation;
    current[1] = ent_state[result1.result.entry] == EntIssued
        && ent_generation[result1.result.entry] == result1.result.generation;
    busy = state == Idle ? '0 : CoreNum'(1) << port;
    release_port = state == Release ? CoreNum'(1) << port : '0;
    ready = drop | release_port;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop <= '0;
    end else begin
      drop <= offered & ~current & ~busy & ~ready;
    end
  end

  assign result0.ready = ready[0];
  assign result1.ready = ready[1];

  // CONSUMER CONTEXT
  logic [SlotW-1:0] slot;
  al_code_t al;
  logic [CceW-1:0] cce;
  logic [AW-1:0] a;
  logic [NodeW-1:0] tail;
  logic [NodeW-1:0] node;
  logic [ListSize-1:0] path_ok;
  logic [ListSize-1:0][ListSize-1:0] beats;  // path l ranks before path m
  logic [JobIdxW-1:0] job;
  logic [RntiNum-1:0][ListSize-1:0] best;
  logic [RntiNum-1:0] found;
  logic [RntiNum-1:0][RntiW-1:0] rnti;
  logic size_index;
  logic [2:0] position;  // next RNTI index to look at, 4 when done
  logic [1:0] selected;
  hit_list_t list;
  logic killed;
  logic begin_current;
  logic [StoreWordW-1:0] word;
  logic [StoreWordW-1:0] uci_last_word;

  assign begin_current = ent_state[entry] == EntIssued && ent_generation[entry] == generation;
  assign walk_begin = state == Begin && begin_current;
  assign killed = state == Begin ? kill_hits(kill, walk_slot) : kill_hits(kill, slot);

  // PATH RANKING AND RNTI MATCH
  logic [ListSize-1:0] begin_ok;
  logic [ListSize-1:0][ListSize-1:0] begin_beats;
  logic [JobIdxW-1:0] node_job;
  logic [RntiNum-1:0][ListSize-1:0] match;
  logic [RntiNum-1:0][ListSize-1:0] match_best;

  always_comb begin
    for (int unsigned path = 0; path < ListSize; path++) begin
      begin_ok[path] = !result_failed[path] && result_syndrome[path][CrcW-1:RntiW] == '0;
      for (int unsigned other = 0; other < ListSize; other++) begin
        begin_beats[path][other] = result_metric[path] < result_metric[other]
            || (result_metric[path] == result_metric[other] && path < other);
      end
    end

    node_job = node[NodeW-1:OrdinalW];
    for (int unsigned index = 0; index < RntiNum; index++) begin
      for (int unsigned path = 0; path < ListSize; path++) begin
        match[index][path] = path_ok[path] && job_rnti_valid[node_job][index]
            && result_syndrome[path][RntiW-1:0] == job_rnti[node_job][index];
      end
      for (int unsigned path = 0; path < ListSize; path++) begin
        match_best[index][path] = match[index][path];
        for (int unsigned other = 0; other < ListSize; other++) begin
          if (other != path && match[index][other] && !beats[path][other]) begin
            match_best[index][path] = 1'b0;
          end
        end
      end
    end
  end

  // PBCH CHECK
  // A hypothesis checks on a live path whose whole syndrome is zero, the
  // PDCCH check with RNTI 0. Ranking and the eight late bits come from begin.
  logic [ListSize-1:0] bch_zero;
  logic [ListSize-1:0] bch_best;

  always_comb begin
    for (int unsigned path = 0; path < ListSize; path++) begin
      bch_zero[path] = path_ok[path] && result_syndrome[path][RntiW-1:0] == '0;
    end
    for (int unsigned path = 0; path < ListSize; path++) begin
      bch_best[path] = bch_zero[path];
      for (int unsigned other = 0; other < ListSize; other++) begin
        if (other != path && bch_zero[other] && !beats[path][other]) begin
          bch_best[path] = 1'b0;
        end
      end
    end
  end

  // NEXT RNTI WITH A HIT
  logic more;
  logic [1:0] more_position;

  always_comb begin
    more = 1'b0;
    more_position = '0;
    for (int index = RntiNum - 1; index >= 0; index--) begin
      if (found[index] && 3'(index) >= position) begin
        more = 1'b1;
        more_position = 2'(index);
      end
    end
  end

  // HIT SHAPING
  logic [KMax-1:0] path_bits;
  logic [PmBaseW-1:0] path_metric;
  logic [AMax-1:0] reversed;
  hit_rec_t record;

  always_comb begin
    for (int unsigned index = 0; index < AMax; index++) begin
      reversed[AMax-1-index] = path_bits[index];
    end
  end

  // LINK READ
  logic link_pending;
  logic link_capture;
  logic link_have;
  logic [NodeW-1:0] next_node;

  assign link_read = link_pending;
  assign link_node = node;

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= Idle;
      port <= 1'b0;
      link_pending <= 1'b0;
      link_capture <= 1'b0;
      link_have <= 1'b0;
    end else begin
      if (link_pending && link_grant) begin
        link_pending <= 1'b0;
      end
      link_capture <= link_pending && link_grant;
      if (link_capture) begin
        link_have <= 1'b1;
      end

      case (state)
        Idle: begin
          if (offered[0] && current[0] && !ready[0]) begin
            state <= Begin;
            port  <= 1'b0;
          end else if (offered[1] && current[1] && !ready[1]) begin
            state <= Begin;
            port  <= 1'b1;
          end
        end
        Begin: begin
          if (killed || !begin_current) begin
            state <= Idle;
          end else begin
            case (walk_kind)
              KindUci: state <= UciWord;
              KindPbch: state <= BchPick;
              default: state <= Eval;
            endcase
          end
        end
        UciWord: begin
          if (word == uci_last_word) begin
            state <= UciDone;
          end
        end
        UciDone: state <= Release;
        BchPick: state <= BchDone;
        BchDone: state <= Release;
        Eval: begin
          state <= Find;
          link_pending <= node != tail;
          link_capture <= 1'b0;
          link_have <= 1'b0;
        end
        Find: state <= more ? Select : List;
        Select: state <= Shape;
        Shape: state <= Store;
        Store: state <= Find;
        List: state <= node == tail ? Release : Next;
        Next: begin
          if (link_have) begin
            state <= Eval;
          end
        end
        default: state <= Idle;
      endcase

      if (state != Idle && state != Begin && killed) begin
        state <= Idle;
        link_pending <= 1'b0;
      end
    end
  end

  // DATA
  always_ff @(posedge clk) begin
    case (state)
      Idle: begin
        entry <= offered[0] && current[0] ? result0.result.entry : result1.result.entry;
        generation <= offered[0] && current[0] ? result0.result.generation
            : result1.result.generation;
      end
      Begin: begin
        slot <= walk_slot;
        al <= walk_al;
        cce <= walk_cce;
        a <= walk_a;
        node <= walk_head;
        tail <= walk_tail;
        path_ok <= begin_ok;
        beats <= begin_beats;
        job <= walk_head[NodeW-1:OrdinalW];
        word <= '0;
        missing <= entry_missing[entry];
      end
      UciWord: word <= word + 1'b1;
      Eval: begin
        job  <= node_job;
        best <= match_best;
        for (int unsigned index = 0; index < RntiNum; index++) begin
          found[index] <= match[index] != '0;
        end
        rnti <= job_rnti[node_job];
        size_index <= a != job_size0[node_job];
        position <= '0;
        list <= '0;
      end
      Find: selected <= more_position;
      BchPick: begin
        bch_hypothesis.pass <= bch_best != '0 && !missing;
        bch_hypothesis.missing <= missing;
        bch_hypothesis.nu <= cce[PbchNuW-1:0];
        bch_hypothesis.cycles <= result_cycles;
        bch_hypothesis.metric <= '0;
        bch_hypothesis.bits <= '0;
        for (int unsigned path = 0; path < ListSize; path++) begin
          if (bch_best[path]) begin
            bch_hypothesis.metric <= result_metric[path];
            for (int unsigned index = 0; index < PbchA; index++) begin
              bch_hypothesis.bits[PbchA-1-index] <= result_bits[path][index];
            end
          end
        end
      end
      Select: begin
        path_bits   <= '0;
        path_metric <= '0;
        for (int unsigned path = 0; path < ListSize; path++) begin
          if (best[selected][path]) begin
            path_bits   <= result_bits[path];
            path_metric <= result_metric[path];
          end
        end
      end
      Shape: begin
        record <= '{
            cycles: result_cycles,
            payload: reversed >> (AW'(AMax) - a),
            hit: '{
                reserved: '0,
                metric: path_metric,
                size_index: size_index,
                a: a,
                cce: cce,
                al: al,
                rnti: rnti[selected]
            }
        };
      end
      Store: begin
        position <= {1'b0, selected} + 1'b1;
        if (rec_space) begin
          list.index[list.count[1:0]] <= rec_index;
          list.count <= list.count + 1'b1;
        end
      end
      Next: begin
        if (link_have) begin
          node <= next_node;
        end
      end
      default: begin
      end
    endcase

    if (link_capture) begin
      next_node <= link_next;
    end
  end

  // JOBS NAMED BY THE ENTRY UNDER WALK
  // A job whose records are all walked can report while the entry holding its
  // last record still walks later records, and that entry's list head and the
  // pending link read still name the job. Its index is held until the entry
  // is freed, by the walk's end or by a kill.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_held <= '0;
    end else if (state == Idle || state == Release || killed) begin
      walk_held <= '0;
    end else if (state == List || state == UciDone || state == BchDone) begin
      walk_held[job] <= 1'b1;
    end
  end

  // OUTPUTS
  assign walk_end = state == Release;
  assign rec_write = state == Store && rec_space && !killed;
  assign rec_owner = job;
  assign rec_data = record;
  assign list_write = state == List;
  assign list_node = node;
  assign list_data = list;
  assign walked_valid = state == List || state == UciDone || state == BchDone;
  assign walked_job = job;
  assign hit_valid = rec_write;
  assign hit_job = job;
  assign drop_valid = state == Store && !rec_space;
  assign drop_job = job;

  // UCI BLOCK
  // Block 0 of two goes to the upper region of the entry, any other block to
  // the lower one. The block is the ordinal of the entry's only record. Only
  // the words up to c_(K_r - 1) are written, and report assembly masks the
  // bits of older words that a window of the upper region can reach.
  logic uci_block;
  logic uci_region;

  assign uci_block = node[0];
  assign uci_region = job_uci[job].blk.two_blocks && !uci_block;
  assign uci_last_word = StoreWordW'((job_uci[job].blk.k - 1'b1) >> 6);
  assign word_write = state == UciWord && !killed;
  assign word_addr = {job_uci[job].store, uci_region, word};
  assign word_data = result_uci_bits[word*UciPayloadWordW+:UciPayloadWordW];
  assign verdict_write = state == UciDone && !killed;
  assign verdict_index = job_uci[job].store;
  assign verdict_block = uci_block;
  assign bch_valid = state == BchDone && !killed;
  assign bch_job = job;
  assign verdict_data = '{
          missing: missing,
          pass: result_uci_pass && !missing,
          metric: result_uci_metric,
          cycles: result_cycles
      };

endmodule
