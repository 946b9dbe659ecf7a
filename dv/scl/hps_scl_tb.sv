// Decoder core testbench, checked path by path against the C list decoder model.
module hps_scl_tb;
  import hps_pkg::*;
  import hps_scl_trace_pkg::*;

  // MODEL
  import "DPI-C" function void tb_seed(input int seed);
  import "DPI-C" function int tb_case_new(
    input int id,
    input int a,
    input int e,
    input int kind,
    input int noise_milli
  );
  import "DPI-C" function int tb_case_free(
    input int id,
    input int a,
    input int n_log2,
    input int upper,
    input int kind,
    input int noise_milli
  );
  import "DPI-C" function int tb_case_split(
    input int id,
    input int a,
    input int style,
    input int noise_milli
  );
  import "DPI-C" function int tb_split_usable(input int id);
  import "DPI-C" function int tb_split_selection(input int id);
  import "DPI-C" function int tb_split_leaf(input int id);
  import "DPI-C" function int tb_split_base(input int id);
  import "DPI-C" function int tb_split_prior(input int id);
  import "DPI-C" function int tb_split_least(input int id);
  import "DPI-C" function int tb_split_live(
    input int id,
    input int cand
  );
  import "DPI-C" function int tb_split_wide(
    input int id,
    input int cand
  );
  import "DPI-C" function int tb_case_stop(
    input int id,
    input int point,
    input int index,
    input int threshold
  );
  import "DPI-C" function int tb_case_stop_index(
    input int id,
    input int point
  );
  import "DPI-C" function int tb_case_stop_threshold(
    input int id,
    input int point
  );
  import "DPI-C" function int tb_stop_reset(
    input int al_code,
    input int k,
    input int point
  );
  import "DPI-C" function int tb_case_mode(input int id);
  import "DPI-C" function int tb_case_info(
    input int id,
    input int position
  );
  import "DPI-C" function int tb_case_llr(
    input int id,
    input int position
  );
  import "DPI-C" function int tb_case_sent(
    input int id,
    input int position
  );
  import "DPI-C" function int tb_node_count(input int id);
  import "DPI-C" function int tb_node_type(
    input int id,
    input int k
  );
  import "DPI-C" function int tb_node_stage(
    input int id,
    input int k
  );
  import "DPI-C" function int tb_node_crc(
    input int id,
    input int k
  );
  import "DPI-C" function int tb_node_leaf(
    input int id,
    input int k
  );
  import "DPI-C" function int tb_node_issue(
    input int id,
    input int k
  );
  import "DPI-C" function int tb_node_final(
    input int id,
    input int k
  );
  import "DPI-C" function int tb_ref_failed(
    input int id,
    input int path
  );
  import "DPI-C" function int tb_ref_metric(
    input int id,
    input int path
  );
  import "DPI-C" function int tb_ref_syndrome(
    input int id,
    input int path
  );
  import "DPI-C" function int tb_ref_bit(
    input int id,
    input int path,
    input int position
  );
  import "DPI-C" function int tb_table_wait(input int id);
  import "DPI-C" function int tb_table_node(input int id);
  import "DPI-C" function int tb_ref_terminated(input int id);
  import "DPI-C" function int tb_ref_cycles(input int id);

  localparam int unsigned CaseSlots = 128;
  localparam int unsigned Watchdog = 20_000_000;
  localparam int unsigned CycleBound = 1000;  // decode latency target at N = 512
  localparam int unsigned NodeKinds = 5;
  localparam int unsigned Stages = 10;

  typedef enum int {
    KindRandom    = 0,
    KindSmall     = 1,
    KindCodeword  = 2,
    KindExtreme   = 3,
    KindSaturated = 4
  } case_kind_e;

  // node kinds as the model numbers them
  typedef enum int {
    NodeRate0 = 0,
    NodeBit   = 1,
    NodeRate1 = 2,
    NodeRep   = 3,
    NodeSpc   = 4
  } node_kind_e;

  typedef enum int {
    StopNone   = 0,
    StopRandom = 1,
    StopTable  = 2
  } stop_style_e;

  typedef struct {
    int id;
    int a;
    int k;
    int e;
    int n_log2;
    int kind;
    int noise;
    logic free_set;
    int stop;
    int sweep_al;  // AL code of the cycle sweep, or -1
    logic [SlotW-1:0] slot;
    logic generation;
  } case_t;

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  hps_slot_if slot_bus ();
  hps_chbuf_if chbuf ();
  hps_dec_cmd_if cmd ();
  hps_core_result_if result ();

  hps_scl u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .slot_bus(slot_bus.sink),
      .chbuf   (chbuf.core),
      .cmd     (cmd.sink),
      .result  (result.source)
  );

  assign slot_bus.slot_start = 1'b0;
  assign slot_bus.slot_loaded = 1'b1;
  assign slot_bus.slot = '0;
  assign slot_bus.fill_bank = 1'b0;

  // SCOREBOARD STATE
  case_t cases[CaseSlots];
  int expected[$];  // ids in the order their results must appear
  int passed = 0;
  int failed = 0;
  int per_n[Stages];
  int ready_mode = 0;  // 0 random, 1 always, 2 never
  int seed = 1;
  int next_id = 0;
  logic verbose = 1'b0;
  string test_name;

  // COVER COUNTS
  int cover_node[NodeKinds][Stages];  // decodes checked with a node of this kind and stage
  int cover_crc[NodeKinds];  // nodes that decide an unmasked CRC bit
  int cover_stop_end = 0;  // stopped decodes that ended early
  int cover_stop_kept = 0;  // stopped decodes with live paths
  int cover_flush[NodeKinds];
  int cover_n512 = 0;  // standard decodes at N = 512, held to the cycle bound
  int cover_split[3];  // splits checked after a penalty past 1,023, by style
  int worst_cycles[AlNum];
  int worst_a[AlNum];

  task automatic fail(input string message);
    $display("ERROR: %s (seed %0d)", message, seed);
    failed++;
  endtask

`ifndef HPS_GATE_LEVEL
  // WINDOW TIMING
  // The CRC window is loaded in the cycle after a node's final step is read.
  // No reader of the path (leaf and REP candidates, selections, fork write)
  // may use it in that cycle, while it still changes.
  int window_reads = 0;
  logic window_loaded = 1'b0;

  always @(negedge clk) begin
    logic reads;
    reads = u_dut.u_path.leaf_offer || u_dut.u_path.rep_offer
         || (u_dut.u_path.sel_valid && !u_dut.u_path.sel_fork)
         || (u_dut.u_path.store_change && !u_dut.u_path.sel_valid);
    if (rst_n && reads) begin
      window_reads++;
      if (window_loaded) fail("window: read in the cycle after a window load");
    end
    window_loaded = rst_n && u_dut.u_crc.window_load;
  end
`endif

  function automatic int new_id();
    next_id = (next_id + 1) % CaseSlots;
    return next_id;
  endfunction

  // STIMULUS DRIVE
  task automatic drive_idle();
    chbuf.wr_en = 1'b0;
    chbuf.wr_mask = '0;
    chbuf.wr_addr = '0;
    chbuf.wr_data = '0;
    cmd.valid = 1'b0;
    cmd.cmd = '0;
    slot_bus.kill = '0;
  endtask

  // A core that never frees its spare half ends the run, since every later
  // case would wait behind it.
  task automatic wait_spare();
    int guard = 0;
    while (!chbuf.spare_free && guard < 100_000) begin
      @(negedge clk);
      guard++;
    end
    if (!chbuf.spare_free) begin
      fail($sformatf(
           "spare half not free for 100000 cycles, %0d results outstanding", expected.size()));
      if (expected.size() != 0)
        $display("  oldest outstanding %0d: %s", expected[0], describe(expected[0]));
      finish_run();
    end
  endtask

  // With at_once set the first write is driven in the current cycle, which
  // is the first cycle after a reset.
  task automatic fill_buffer(input int id, input int n_log2, input logic at_once = 1'b0);
    int   size = 1 << n_log2;
    int   position = 0;
    logic first = at_once;
    if (!at_once) wait_spare();
    while (position < size) begin
      if (!first) @(negedge clk);
      chbuf.wr_en   = 1'b0;
      chbuf.wr_mask = '0;
      if (first || $urandom_range(0, 7) != 0) begin
        chbuf.wr_en = 1'b1;
        for (int port = 0; port < LlrReadPorts; port++) begin
          if (position + port < size) begin
            chbuf.wr_mask[port] = 1'b1;
            chbuf.wr_addr[port] = NAddrW'(position + port);
            chbuf.wr_data[port] = LlrW'(tb_case_llr(id, position + port));
          end
        end
        position += LlrReadPorts;
      end
      first = 1'b0;
    end
    @(negedge clk);
    chbuf.wr_en   = 1'b0;
    chbuf.wr_mask = '0;
  endtask

  task automatic offer(input case_t one, input logic kill = 1'b0);
    dec_cmd_t word;
    word = '0;
    word.entry = DecIdxW'(one.id);
    word.generation = one.generation;
    word.slot = one.slot;
    word.a = AW'(one.a);
    word.cons.n_log2 = NLog2W'(one.n_log2);
    word.cons.mode = rm_mode_e'(tb_case_mode(one.id));
    for (int position = 0; position < NMax; position++) begin
      word.cons.info[position] = (position < (1 << one.n_log2)) &&
          tb_case_info(one.id, position) != 0;
    end
    for (int point = 0; point < StopPoints; point++) begin
      word.stop.index[point] = KW'(tb_case_stop_index(one.id, point));
      word.stop.threshold[point] = PmBaseW'(tb_case_stop_threshold(one.id, point));
    end
    if (verbose) $display("offer %0d: %s", one.id, describe(one.id));
    cmd.cmd   = word;
    cmd.valid = 1'b1;
    while (!cmd.ready) @(negedge clk);
    if (kill) begin
      slot_bus.kill.valid = 1'b1;
      slot_bus.kill.status = StAborted;
      slot_bus.kill.srch_en = 1'b1;
      slot_bus.kill.srch_slot = one.slot;
    end else begin
      expected.push_back(one.id);
    end
    @(negedge clk);
    slot_bus.kill = '0;
    cmd.valid = 1'b0;
    cmd.cmd   = '0;
  endtask

  function automatic case_t blank_case(input int id, input int kind);
    case_t one;
    one.id = id;
    one.kind = kind;
    one.noise = $urandom_range(0, 6000);
    one.free_set = 1'b0;
    one.stop = StopNone;
    one.sweep_al = -1;
    one.slot = SlotW'($urandom_range(0, 1000));
    one.generation = 1'($urandom_range(0, 1));
    return one;
  endfunction

  // A case on the standard construction of A and E, drawn when not fixed.
  // E is drawn near K often enough to reach N = 64.
  function automatic case_t make_case(input int id, input int kind, input int a_fixed,
                                      input int e_fixed);
    case_t one;
    int n_log2;
    one = blank_case(id, kind);
    do begin
      int a = (a_fixed > 0) ? a_fixed : $urandom_range(AMin, AMax);
      int k = a + CrcW;
      int e;
      if (e_fixed > 0) e = e_fixed;
      else if ($urandom_range(0, 3) == 0) e = LlrPerCce << $urandom_range(0, 4);
      else if ($urandom_range(0, 2) == 0) e = $urandom_range(k, k + 40);
      else e = $urandom_range(k, EMax);
      n_log2 = (e >= k) ? tb_case_new(id, a, e, kind, one.noise) : -1;
      one.a  = a;
      one.e  = e;
    end while (n_log2 < 0);
    one.k = one.a + CrcW;
    one.n_log2 = n_log2;
    return one;
  endfunction

  // A case on a random information set, which meets every node kind and
  // size, single bits among them
  function automatic case_t make_free(input int id, input int kind, input int n_fixed,
                                      input logic upper);
    case_t one;
    int n_log2;
    one = blank_case(id, kind);
    one.free_set = 1'b1;
    do begin
      int n = (n_fixed > 0) ? n_fixed : $urandom_range(6, 9);
      int k_top = (KMax < (1 << n)) ? KMax : (1 << n);
      one.a  = $urandom_range(AMin, k_top - CrcW);
      n_log2 = tb_case_free(id, one.a, n, int'(upper), kind, one.noise);
    end while (n_log2 < 0);
    one.k = one.a + CrcW;
    one.e = 1 << n_log2;
    one.n_log2 = n_log2;
    return one;
  endfunction

  // Random checkpoints sit mostly at the controller's indices, with
  // thresholds from tight to never firing; an index past K never fires.
  // Table checkpoints take the reset thresholds of the case's AL.
  task automatic add_stop(inout case_t one, input int style);
    int al_code = -1;
    for (int code = 0; code < AlNum; code++) begin
      if (one.e == (LlrPerCce << code) && !one.free_set) al_code = code;
    end
    if (style == StopTable && al_code < 0) style = StopRandom;
    one.stop = style;
    for (int point = 0; point < StopPoints; point++) begin
      int index = (one.k * int'(StopSixteenths[point])) >> 4;
      int threshold;
      if (style == StopTable) begin
        threshold = tb_stop_reset(al_code, one.k, point);
      end else begin
        int range_pick = $urandom_range(0, 3);
        if ($urandom_range(0, 4) == 0) index = $urandom_range(0, one.k + 20);
        case (range_pick)
          0: threshold = $urandom_range(0, 300);
          1: threshold = $urandom_range(0, 3000);
          2: threshold = $urandom_range(0, 65535);
          default: threshold = int'(StopOff);
        endcase
      end
      void'(tb_case_stop(one.id, point, index, threshold));
    end
  endtask

  task automatic run_case(input case_t one);
    cases[one.id%CaseSlots] = one;
    fill_buffer(one.id, one.n_log2);
    offer(one);
  endtask

  // RESULT CHECK
  // Every path's failed flag is compared; a live path's full metric,
  // syndrome and K bits must match the model, and bits above K must be zero.
  function automatic int compare_paths(input int id, input case_t one, input core_result_t got);
    int mismatches = 0;
    for (int path = 0; path < ListSize; path++) begin
      if (got.failed[path] != 1'(tb_ref_failed(id, path))) begin
        $display("  path %0d failed %0d, model %0d", path, got.failed[path], tb_ref_failed(id, path
                 ));
        mismatches++;
      end else if (!got.failed[path]) begin
        if (int'(got.metric[path]) != tb_ref_metric(id, path)) begin
          $display("  path %0d metric %0d, model %0d", path, got.metric[path], tb_ref_metric(
                   id, path));
          mismatches++;
        end
        if (int'(got.syndrome[path]) != tb_ref_syndrome(id, path)) begin
          $display("  path %0d syndrome %06h, model %06h", path, got.syndrome[path],
                   tb_ref_syndrome(id, path));
          mismatches++;
        end
        for (int position = 0; position < KMax; position++) begin
          int want = (position < one.k) ? tb_ref_bit(id, path, position) : 0;
          if (got.bits[path][position] != 1'(want)) begin
            $display("  path %0d bit %0d is %0d, model %0d", path, position,
                     got.bits[path][position], want);
            mismatches++;
            break;
          end
        end
      end
    end
    return mismatches;
  endfunction

  // Without noise the transmitted word must be on the list.
  function automatic logic sent_on_list(input int id, input case_t one, input core_result_t got);
    logic found = 1'b0;
    for (int path = 0; path < ListSize; path++) begin
      logic same = !got.failed[path];
      for (int position = 0; position < one.k; position++) begin
        if (got.bits[path][position] != 1'(tb_case_sent(id, position))) same = 1'b0;
      end
      found |= same;
    end
    return found;
  endfunction

  function automatic string kind_name(input int kind);
    case (kind)
      NodeRate0: return "rate0";
      NodeBit:   return "bit";
      NodeRate1: return "rate1";
      NodeRep:   return "rep";
      default:   return "spc";
    endcase
  endfunction

  function automatic string node_summary(input int id);
    string text = "";
    int count[NodeKinds];
    for (int kind = 0; kind < NodeKinds; kind++) count[kind] = 0;
    for (int k = 0; k < tb_node_count(id); k++) count[tb_node_type(id, k)]++;
    return $sformatf(
        "nodes rate0 %0d bit %0d rate1 %0d rep %0d spc %0d",
        count[0],
        count[1],
        count[2],
        count[3],
        count[4]
    );
  endfunction

  function automatic string table_wait(input int id);
    int node = tb_table_node(id);
    int wait_cycles = tb_table_wait(id);
    string kind;
    int size;
    int leaf;
    if (node < 0) return "no table wait";
    kind = kind_name(tb_node_type(id, node));
    size = 1 << tb_node_stage(id, node);
    leaf = tb_node_leaf(id, node);
    return $sformatf(
        "table wait %0d at node %0d (%s, size %0d, leaf %0d)", wait_cycles, node, kind, size, leaf
    );
  endfunction

  function automatic string describe(input int id);
    case_t one = cases[id%CaseSlots];
    string code = $sformatf("A %0d K %0d E %0d N %0d", one.a, one.k, one.e, 1 << one.n_log2);
    string set = one.free_set ? "random set" : "standard";
    string nodes = node_summary(id);
    string held = table_wait(id);
    string ending = tb_ref_terminated(id) != 0 ? "ends early" : "ends";
    int model_cycles = tb_ref_cycles(id);
    return $sformatf(
        "%s kind %0d noise %0d %s stop %0d, %s, %s, model %s at cycle %0d",
        code,
        one.kind,
        one.noise,
        set,
        one.stop,
        nodes,
        held,
        ending,
        model_cycles
    );
  endfunction

  task automatic count_covers(input int id, input case_t one, input core_result_t got);
    for (int k = 0; k < tb_node_count(id); k++) begin
      cover_node[tb_node_type(id, k)][tb_node_stage(id, k)]++;
      if (tb_node_crc(id, k) != 0) cover_crc[tb_node_type(id, k)]++;
    end
    if (one.stop != StopNone) begin
      if (tb_ref_terminated(id) != 0) cover_stop_end++;
      else cover_stop_kept++;
    end
    if (one.sweep_al >= 0 && int'(got.cycles) > worst_cycles[one.sweep_al]) begin
      worst_cycles[one.sweep_al] = int'(got.cycles);
      worst_a[one.sweep_al] = one.a;
    end
    per_n[one.n_log2]++;
  endtask

  task automatic check_result(input core_result_t got);
    int id;
    int mismatches;
    logic clean;
    case_t one;

    if (expected.size() == 0) begin
      fail($sformatf("result for entry %0d with no decode outstanding", got.entry));
      return;
    end
    id  = expected.pop_front();
    one = cases[id%CaseSlots];
    if (got.entry != DecIdxW'(id) || got.generation != one.generation) begin
      fail($sformatf(
           "result entry %0d generation %0d, expected %0d generation %0d",
           got.entry,
           got.generation,
           id,
           one.generation
           ));
      return;
    end

    mismatches = compare_paths(id, one, got);
    clean = (one.kind == KindCodeword || one.kind == KindSaturated) && one.noise == 0;
    if (clean && tb_ref_terminated(id) == 0 && !sent_on_list(id, one, got)) begin
      $display("  noiseless codeword not on the list");
      mismatches++;
    end
    if (got.cycles == '0) begin
      $display("  zero decode cycles");
      mismatches++;
    end
    if (int'(got.cycles) != tb_ref_cycles(id)) begin
      $display("  decode cycles %0d, model %0d", got.cycles, tb_ref_cycles(id));
      mismatches++;
    end
    // Random information sets are no codes of the standard, and some of them
    // need more than the bound by the schedule itself.
    if (one.n_log2 == NLog2Max && !one.free_set) begin
      cover_n512++;
      if (int'(got.cycles) > CycleBound) begin
        $display("  decode cycles %0d past the bound of %0d", got.cycles, CycleBound);
        mismatches++;
      end
    end

    if (mismatches != 0) begin
      fail($sformatf("decode %0d differs from the model: %s", id, describe(id)));
    end else begin
      passed++;
    end
    count_covers(id, one, got);
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      case (ready_mode)
        0: result.ready = ($urandom_range(0, 3) != 0);
        1: result.ready = 1'b1;
        default: result.ready = 1'b0;
      endcase
      if (result.valid && result.ready) check_result(result.result);
    end else begin
      result.ready = 1'b0;
    end
  end

  // DIRECTED PARTS
  task automatic kill_slot(input logic [SlotW-1:0] slot);
    @(negedge clk);
    slot_bus.kill.valid = 1'b1;
    slot_bus.kill.status = StAborted;
    slot_bus.kill.srch_en = 1'b1;
    slot_bus.kill.srch_slot = slot;
    @(negedge clk);
    slot_bus.kill = '0;
  endtask

  task automatic wait_results();
    int guard = 0;
    while (expected.size() != 0 && guard < 200_000) begin
      @(negedge clk);
      guard++;
    end
    if (expected.size() != 0) begin
      fail($sformatf("%0d results missing", expected.size()));
      expected.delete();
    end
  endtask

  // Half standard codes and half random information sets, with every LLR
  // kind, and a checkpoint set on some
  task automatic test_random(input int count);
    for (int index = 0; index < count; index++) begin
      int kind = $urandom_range(0, 4);
      int draw = $urandom_range(0, 19);
      case_t one;
      if ($urandom_range(0, 1) == 0) one = make_case(new_id(), kind, 0, 0);
      else one = make_free(new_id(), kind, 0, $urandom_range(0, 3) == 0);
      if (draw < 5) add_stop(one, StopRandom);
      else if (draw < 8) add_stop(one, StopTable);
      run_case(one);
    end
    wait_results();
  endtask

  // Checkpoints on noisy codewords at every AL, by the reset table and at
  // random, so that early ends and survivors both occur
  task automatic test_stop(input int count);
    for (int index = 0; index < count; index++) begin
      int al_code = $urandom_range(0, AlNum - 1);
      int a = $urandom_range(AMin, AMax);
      case_t one;
      if (a + CrcW > (LlrPerCce << al_code)) a = (LlrPerCce << al_code) - CrcW;
      if (a > AMax) a = AMax;
      one = make_case(new_id(), ($urandom_range(0, 3) == 0) ? KindRandom : KindCodeword, a,
                      LlrPerCce << al_code);
      add_stop(one, ($urandom_range(0, 1) != 0) ? StopTable : StopRandom);
      run_case(one);
    end
    wait_results();
  endtask

  // A kill of the active decode in the middle of a node of each kind, by the
  // model's schedule, then a clean decode
  task automatic test_flush_nodes(input int rounds);
    for (int kind = 0; kind < NodeKinds; kind++) begin
      for (int round = 0; round < rounds; round++) begin
        case_t victim;
        case_t after;
        int choices[$];
        int node;
        int span_end;
        int middle;
        int guard = 0;

        do begin
          victim = make_free(new_id(), KindRandom, 0, $urandom_range(0, 3) == 0);
          choices.delete();
          for (int k = 0; k < tb_node_count(victim.id); k++) begin
            // a decode that ends early in the model never reaches its later nodes
            logic reached = tb_node_issue(victim.id, k) + 2 < tb_ref_cycles(victim.id);
            if (tb_node_type(victim.id, k) == kind && reached) choices.push_back(k);
          end
          guard++;
        end while (choices.size() == 0 && guard < 200);
        if (choices.size() == 0) begin
          fail($sformatf("flush: no random information set with a node of kind %0d", kind));
          continue;
        end

        node = choices[$urandom_range(0, choices.size()-1)];
        span_end = (node + 1 < tb_node_count(victim.id)) ? tb_node_issue(victim.id, node + 1) :
            tb_ref_cycles(victim.id);
        if (span_end > tb_ref_cycles(victim.id)) span_end = tb_ref_cycles(victim.id);
        middle = (tb_node_issue(victim.id, node) + span_end) / 2;
        if (middle < 1) middle = 1;
        victim.slot = SlotW'(600 + kind);

        ready_mode  = 1;
        wait_results();
        cases[victim.id%CaseSlots] = victim;
        fill_buffer(victim.id, victim.n_log2);
        fork
          offer(victim);
          begin
            @(posedge clk iff (rst_n && u_dut.start === 1'b1));
            repeat (middle - 1) @(posedge clk);
          end
        join
        if (expected.size() != 0 && expected[$] == victim.id) begin
          void'(expected.pop_back());
        end else begin
          fail($sformatf(
               "flush: decode %0d complete before cycle %0d in its %s node %0d",
               victim.id,
               middle,
               kind_name(
                   kind
               ),
               node
               ));
        end
        if (verbose) begin
          $display("flush %0d at cycle %0d, node %0d (%s, size %0d, cycles %0d to %0d)", victim.id,
                   middle, node, kind_name(kind), 1 << tb_node_stage(victim.id, node),
                   tb_node_issue(victim.id, node), span_end);
        end
        @(negedge clk);
        slot_bus.kill.valid = 1'b1;
        slot_bus.kill.status = StAborted;
        slot_bus.kill.srch_en = 1'b1;
        slot_bus.kill.srch_slot = victim.slot;
        @(negedge clk);
        slot_bus.kill = '0;
        cover_flush[kind]++;

        repeat (8) @(negedge clk);
        if (!chbuf.spare_free) fail($sformatf("flush in node kind %0d: buffer not released", kind));
        after = make_case(new_id(), KindCodeword, 0, 0);
        after.noise = 0;
        void'(tb_case_new(after.id, after.a, after.e, KindCodeword, 0));
        after.slot = SlotW'(650 + kind);
        run_case(after);
        wait_results();
        ready_mode = 0;
      end
    end
  endtask

  // Three decodes finish while the result register is held: the first is
  // latched, the second waits at its end and the third waits as pending.
  // The second is then flushed while it waits, and the third must take its
  // place behind the first.
  task automatic test_hold();
    case_t held[3];
    ready_mode = 2;
    wait_results();
    for (int index = 0; index < 3; index++) begin
      held[index] = make_case(new_id(), KindCodeword, 0, LlrPerCce * 4);
      held[index].slot = SlotW'(800 + index);
      run_case(held[index]);
    end
    repeat (6000) @(negedge clk);
    if (!result.valid || expected.size() != 3) begin
      fail($sformatf("hold: result register empty or released (%0d outstanding)", expected.size()));
    end
`ifndef HPS_GATE_LEVEL
    if (!u_dut.u_ctrl.active_held || !u_dut.u_ctrl.pending_valid) begin
      fail("hold: second decode not waiting at its end behind a pending third");
    end
`endif
    kill_slot(held[1].slot);
    expected.delete();
    expected.push_back(held[0].id);
    expected.push_back(held[2].id);
    repeat (6000) @(negedge clk);
    ready_mode = 1;
    wait_results();
    ready_mode = 0;
  endtask

  // A reset in mid-decode, then a buffer write in the first cycle after it
  // and a clean decode.
  task automatic test_reset();
    case_t victim;
    case_t after;
    victim = make_case(new_id(), KindRandom, AMax, LlrPerCce * 4);
    run_case(victim);
    repeat (300) @(negedge clk);
    rst_n = 1'b0;
    drive_idle();
    repeat (3) @(negedge clk);
    expected.delete();
    after = make_case(new_id(), KindCodeword, 0, 0);
    cases[after.id%CaseSlots] = after;
    rst_n = 1'b1;
    fill_buffer(after.id, after.n_log2, 1'b1);
    offer(after);
    wait_results();
  endtask

  // A kill of the active decode's slot in mid-decode, then of a pending
  // command, then a kill of an unrelated slot; every later decode is checked.
  task automatic test_flush();
    case_t victim;
    case_t waiting;
    case_t after;

    wait_results();
    victim = make_case(new_id(), KindRandom, AMax, LlrPerCce * 4);
    victim.slot = 16'd700;
    run_case(victim);
    repeat (200) @(negedge clk);
    void'(expected.pop_back());
    kill_slot(victim.slot);
    repeat (4) @(negedge clk);
    if (!chbuf.spare_free) begin
      fail("buffer not released after flush");
    end
    after = make_case(new_id(), KindCodeword, AMax, LlrPerCce * 4);
    after.slot = 16'd701;
    run_case(after);

    waiting = make_case(new_id(), KindRandom, 60, LlrPerCce * 2);
    waiting.slot = 16'd702;
    run_case(waiting);
    void'(expected.pop_back());
    kill_slot(waiting.slot);
    kill_slot(16'd999);
    wait_results();

    after = make_case(new_id(), KindCodeword, 0, 0);
    after.slot = 16'd703;
    run_case(after);
    wait_results();
  endtask

  // A kill of a command's slot in the cycle that the core takes it drops the
  // command and keeps its buffer half free; the next decode is checked.
  task automatic test_kill_intake();
    case_t victim;
    case_t after;

    wait_results();
    victim = make_case(new_id(), KindCodeword, 60, LlrPerCce * 2);
    victim.slot = 16'd704;
    cases[victim.id%CaseSlots] = victim;
    fill_buffer(victim.id, victim.n_log2);
    offer(victim, 1'b1);
    repeat (4) @(negedge clk);
    if (!chbuf.spare_free) begin
      fail("buffer not free after a kill at intake");
    end
    after = make_case(new_id(), KindCodeword, AMax, LlrPerCce * 4);
    after.slot = 16'd705;
    run_case(after);
    wait_results();
  endtask

  // PENALTIES PAST THE METRIC RANGE
  // The model's split record names the selection after the long frozen run.
  // Its base must have grown by more than 1,023 since the selection before,
  // and for every parent whose two children both survive within 1,023 of rank
  // 0, the children's metrics must differ by the model's flip penalty. The
  // trace of the selection also holds the base before it.
  task automatic check_split(input int id, input int style);
    int k = tb_split_selection(id);
    int checked = 0;
    int mismatches = 0;
    split_t got;
    if (k < 0 || k >= splits.size()) begin
      fail($sformatf("split %0d: selection %0d not in the trace of %0d", id, k, splits.size()));
      return;
    end
    got = splits[k];
    if (tb_split_base(id) - tb_split_prior(id) <= 1023) begin
      fail($sformatf("split %0d: run adds only %0d", id, tb_split_base(id) - tb_split_prior(id)));
    end
    if (int'(got.base_before) != tb_split_base(id)) begin
      $display("  base before the split %0d, model %0d", got.base_before, tb_split_base(id));
      mismatches++;
    end
    for (int cand = 0; cand < CandNum; cand++) begin
      if (got.offered[cand] != 1'(tb_split_live(id, cand))) begin
        $display("  candidate %0d offered %0d, model %0d", cand, got.offered[cand],
                 tb_split_live(id, cand));
        mismatches++;
      end
    end
    for (int parent = 0; parent < ListSize; parent++) begin
      int keep = -1;
      int flip = -1;
      int least = tb_split_least(id);
      int keep_wide = tb_split_wide(id, 2 * parent);
      int flip_wide = tb_split_wide(id, 2 * parent + 1);
      for (int rank = 0; rank < ListSize; rank++) begin
        if (got.live[rank] && int'(got.index[rank]) == 2 * parent) keep = rank;
        if (got.live[rank] && int'(got.index[rank]) == 2 * parent + 1) flip = rank;
      end
      if (keep < 0 || flip < 0 || keep_wide == flip_wide) continue;
      if (keep_wide - least >= 1023 || flip_wide - least >= 1023) continue;
      checked++;
      if (int'(got.metric[flip]) - int'(got.metric[keep]) != flip_wide - keep_wide) begin
        $display("  parent %0d: children %0d and %0d, flip penalty %0d by the model", parent,
                 got.metric[keep], got.metric[flip], flip_wide - keep_wide);
        mismatches++;
      end
    end
    if (checked == 0) mismatches++;
    if (mismatches != 0) begin
      fail($sformatf("split %0d (style %0d, selection %0d at leaf %0d, %0d pairs) differs: %s", id,
                     style, k, tb_split_leaf(id), checked, describe(id)));
    end else begin
      cover_split[style]++;
    end
  endtask

  // Style 0 draws AL 16 repetition at low SNR, style 1 a directed LLR pattern
  // with the same long frozen run, style 2 a Rate-0 node of 128 leaves between
  // two forks. Draws whose run stays within the range are skipped.
  task automatic test_metric(input int rounds);
    ready_mode = 0;
    for (int style = 0; style < 3; style++) begin
      for (int round = 0; round < rounds; round++) begin
        case_t one;
        int guard = 0;
        int n_log2;
        one = blank_case(new_id(), KindCodeword);
        do begin
          one.a = $urandom_range(AMin, AMax);
          one.noise = $urandom_range(30000, 70000);
          n_log2 = tb_case_split(one.id, one.a, style, one.noise);
          guard++;
        end while ((n_log2 < 0 || tb_split_usable(one.id) == 0) && guard < 200);
        if (n_log2 < 0 || tb_split_usable(one.id) == 0) begin
          fail($sformatf("metric: no usable draw of style %0d in 200", style));
          continue;
        end
        one.k = one.a + CrcW;
        one.e = (style == 2) ? NMax : LlrPerCce * 16;
        one.n_log2 = n_log2;
        one.free_set = style == 2;
        wait_results();
        run_case(one);
        wait_results();
        check_split(one.id, style);
      end
    end
    $display("cover split: %0d noise, %0d pattern, %0d Rate-0 gap", cover_split[0], cover_split[1],
             cover_split[2]);
  endtask

  // Every A at AL 4, 8 and 16 where N = 512, back to back
  task automatic test_cycles();
    int skipped = 0;
    ready_mode = 0;
    for (int al_code = 2; al_code <= 4; al_code++) begin
      worst_cycles[al_code] = 0;
      for (int a = AMin; a <= AMax; a++) begin
        case_t one;
        if (a + CrcW > (LlrPerCce << al_code)) continue;
        one = make_case(new_id(), KindCodeword, a, LlrPerCce << al_code);
        if (one.n_log2 != NLog2Max) begin
          skipped++;
          continue;
        end
        one.sweep_al = al_code;
        run_case(one);
      end
      wait_results();
      $display("worst decode cycles at AL %0d: %0d (A %0d)", 1 << al_code, worst_cycles[al_code],
               worst_a[al_code]);
    end
    if (skipped != 0) $display("cycle sweep: %0d codes with N below 512 left out", skipped);
  endtask

  // COVER REPORT
  // Rate-0 nodes reach stage 8, since K > 0 keeps the root out of reach.
  function automatic int stage_low(input int kind);
    case (kind)
      NodeRate0, NodeBit: return 0;
      NodeSpc: return 2;
      default: return 1;
    endcase
  endfunction

  function automatic int stage_high(input int kind);
    case (kind)
      NodeRate0: return NLog2Max - 1;
      NodeBit:   return 0;
      default:   return 5;
    endcase
  endfunction

  task automatic report_covers(input logic nodes, input logic stops, input logic flushes);
    for (int kind = 0; kind < NodeKinds; kind++) begin
      string line = $sformatf("cover %-5s", kind_name(kind));
      for (int stage = stage_low(kind); stage <= stage_high(kind); stage++) begin
        line = {line, $sformatf(" %0d:%0d", 1 << stage, cover_node[kind][stage])};
        if (nodes && cover_node[kind][stage] == 0) begin
          fail($sformatf("cover: no %s node of size %0d", kind_name(kind), 1 << stage));
        end
      end
      line = {line, $sformatf("  crc %0d  flush %0d", cover_crc[kind], cover_flush[kind])};
      $display("%s", line);
      if (nodes && kind != NodeRate0 && cover_crc[kind] == 0) begin
        fail($sformatf("cover: no %s node with an unmasked CRC bit", kind_name(kind)));
      end
      if (flushes && cover_flush[kind] == 0) begin
        fail($sformatf("cover: no flush inside a %s node", kind_name(kind)));
      end
    end
    $display("cover stop: %0d early ends, %0d with survivors; %0d standard decodes at N = 512",
             cover_stop_end, cover_stop_kept, cover_n512);
    if (stops && (cover_stop_end == 0 || cover_stop_kept == 0)) begin
      fail("cover: the metric stop did not both end decodes and keep survivors");
    end
`ifndef HPS_GATE_LEVEL
    $display("cover window: %0d reads", window_reads);
    if (window_reads == 0) fail("cover: no window read");
`endif
  endtask

  task automatic finish_run();
    logic run_all = test_name == "all";
    $display("decodes per N: 64:%0d 128:%0d 256:%0d 512:%0d", per_n[6], per_n[7], per_n[8],
             per_n[9]);
    report_covers(test_name == "random" || run_all, test_name == "stop" || run_all,
                  test_name == "flush_nodes" || run_all);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("hps_scl_tb: %0d failures", failed);
    $finish;
  endtask

  // MAIN
  initial begin
    automatic int   count = 200;
    automatic logic run_all;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cases=%d", count));
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    run_all = test_name == "all";
    process::self().srandom(seed);
    tb_seed(seed);
    drive_idle();
    result.ready = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    if (test_name == "random" || run_all) test_random(count);
    if (test_name == "stop" || run_all) test_stop(count / 4 + 10);
    if (test_name == "flush_nodes" || run_all) test_flush_nodes(2);
    if (test_name == "hold" || run_all) test_hold();
    if (test_name == "flush" || run_all) test_flush();
    if (test_name == "kill_intake" || run_all) test_kill_intake();
    if (test_name == "reset" || run_all) test_reset();
    if (test_name == "metric" || run_all) test_metric(4);
    if (test_name == "cycles") test_cycles();

    finish_run();
  end

  initial begin
    automatic int limit = Watchdog;
    void'($value$plusargs("watchdog=%d", limit));
    repeat (limit) @(posedge clk);
    $display("watchdog: %0d results outstanding, spare_free %0b, cmd.valid %0b, cmd.ready %0b",
             expected.size(), chbuf.spare_free, cmd.valid, cmd.ready);
    $error("watchdog: test did not finish after %0d cycles", limit);
    $finish;
  end

endmodule
