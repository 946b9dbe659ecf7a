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

  // UCI MODEL
  import "DPI-C" function int tb_uci_job(
    input int id,
    input int a,
    input int e,
    input int block,
    input int kind,
    input int noise_milli
  );
  import "DPI-C" function int tb_uci_free(
    input int id,
    input int n_log2,
    input int k,
    input int crc_len,
    input int n_pc,
    input int shared,
    input int upper,
    input int kind,
    input int noise_milli
  );
  import "DPI-C" function int tb_uci_k(input int id);
  import "DPI-C" function int tb_uci_a(input int id);
  import "DPI-C" function int tb_uci_e_r(input int id);
  import "DPI-C" function int tb_uci_crc_len(input int id);
  import "DPI-C" function int tb_uci_blocks(input int id);
  import "DPI-C" function int tb_uci_block(input int id);
  import "DPI-C" function int tb_uci_llr_start(input int id);
  import "DPI-C" function int tb_uci_c_init(input int id);
  import "DPI-C" function int tb_uci_mode(input int id);
  import "DPI-C" function int tb_uci_n_pc(input int id);
  import "DPI-C" function int tb_uci_n_pc_wm(input int id);
  import "DPI-C" function int tb_uci_info(
    input int id,
    input int position
  );
  import "DPI-C" function int tb_uci_pc(
    input int id,
    input int position
  );
  import "DPI-C" function int tb_uci_llr(
    input int id,
    input int position
  );
  import "DPI-C" function int tb_uci_sent(
    input int id,
    input int position
  );
  import "DPI-C" function int tb_uci_shared_residue(input int id);
  import "DPI-C" function int tb_uci_walk_position(
    input int id,
    input int k
  );
  import "DPI-C" function int tb_uci_walk_value(
    input int id,
    input int k
  );
  import "DPI-C" function int tb_uci_shortened(
    input int id,
    input int position
  );
  import "DPI-C" function int tb_uci_node_count(input int id);
  import "DPI-C" function int tb_uci_node_type(
    input int id,
    input int k
  );
  import "DPI-C" function int tb_uci_node_stage(
    input int id,
    input int k
  );
  import "DPI-C" function int tb_uci_pass(input int id);
  import "DPI-C" function int tb_uci_winner(input int id);
  import "DPI-C" function int tb_uci_metric(input int id);
  import "DPI-C" function int tb_uci_bit(
    input int id,
    input int position
  );
  import "DPI-C" function int tb_uci_cycles(input int id);
  import "DPI-C" function int tb_uci_tie(input int id);
  import "DPI-C" function int tb_bch_case(
    input int id,
    input int lmax,
    input int style,
    input int snr_centi,
    input int wrong,
    input int stop_on
  );
  import "DPI-C" function int tb_bch_nu(input int id);
  import "DPI-C" function int tb_bch_true_nu(input int id);
  import "DPI-C" function int tb_bch_sent(input int id);
  import "DPI-C" function int tb_bch_check(input int id);
  import "DPI-C" function int tb_bch_winner(input int id);
  import "DPI-C" function int tb_bch_metric(input int id);
  import "DPI-C" function int tb_bch_scrambled(input int id);

  localparam int unsigned CaseSlots = 128;
  localparam int unsigned Watchdog = 20_000_000;
  localparam int unsigned CycleBound = 1000;  // decode latency target at N = 512
  localparam int unsigned UciPlanCycles = 2000;  // planned UCI decode at N = 1,024, printed only
  localparam int unsigned NodeKinds = 5;
  localparam int unsigned UciNodeKinds = 6;  // with the parity-check leaf
  localparam int unsigned Stages = NLog2Max + 1;
  localparam int unsigned KBins = 6;
  localparam int KBinLow[KBins] = '{18, 26, 64, 128, 256, 512};
  localparam int KBinHigh[KBins] = '{25, 63, 127, 255, 511, 1023};
  localparam int unsigned PbchA = 32;
  localparam int unsigned PbchE = 864;
  localparam int PbchSnrCenti = -799;  // FER 1e-2 point of the floating-point model
  localparam int PbchLmax[3] = '{4, 8, 64};

  typedef enum int {
    KindRandom    = 0,
    KindSmall     = 1,
    KindCodeword  = 2,
    KindExtreme   = 3,
    KindSaturated = 4,
    KindZero      = 5
  } case_kind_e;

  // node kinds as the model numbers them
  typedef enum int {
    NodeRate0 = 0,
    NodeBit   = 1,
    NodeRate1 = 2,
    NodeRep   = 3,
    NodeSpc   = 4,
    NodePc    = 5
  } node_kind_e;

  typedef enum int {
    StopNone   = 0,
    StopRandom = 1,
    StopTable  = 2
  } stop_style_e;

  // PBCH channel of a hypothesis, numbered as the harness takes them
  typedef enum int {
    BchClean = 0,
    BchNoise = 1,
    BchZero  = 2
  } bch_style_e;

  // Decode kinds for the switch counts
  typedef enum int {
    RunPdcch = 0,
    RunPbch  = 1,
    RunUci   = 2
  } run_kind_e;

  // How the channel half is written before a decode
  typedef enum int {
    FillPlain      = 0,  // every position, no clear
    FillSparse     = 1,  // clear, then the nonzero positions
    FillAccumulate = 2   // clear, shortened positions, then rate recovery order
  } fill_style_e;

  typedef struct {
    int id;
    logic uci;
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
    int crc_len;  // UCI only from here
    int block;
    int fill;
    int sweep_bin;  // K_r bin of the UCI cycle sweep, or -1
    logic bank;
    logic bch;  // PBCH only from here
    int lmax;
    int bch_style;
    int snr;  // hundredths of a dB
    logic wrong;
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
  logic model_only = 1'b0;  // results built from the model, to check the testbench alone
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

  // UCI COVER COUNTS
  int uci_passed = 0;
  int uci_node[UciNodeKinds][Stages];
  int uci_per_n[Stages];
  int uci_pass_count = 0;
  int uci_fail_count = 0;
  int uci_clean = 0;  // noiseless decodes of a codeword
  int uci_clean_sent = 0;  // and of those, the winner is the sent block
  int uci_ties = 0;
  int uci_pc_wm = 0;
  int uci_pc_shared = 0;
  int uci_pc_plain = 0;  // three parity-check bits, none of them n_PC^wm
  int uci_k_edge[2];  // K_r of 18 and of 1,023
  int uci_fill[3];
  int uci_mode[3];
  int uci_after_pdcch = 0;  // results that follow one of the other kind
  int pdcch_after_uci = 0;
  logic last_uci = 1'b0;

  // PBCH COVER COUNTS
  int bch_passed = 0;
  int bch_lmax[3];
  int bch_style_count[3];
  int bch_true = 0;
  int bch_wrong = 0;
  int bch_check = 0;  // hypotheses with a live path of zero syndrome
  int bch_no_check = 0;
  int bch_wrong_check = 0;
  int bch_clean_sent = 0;  // clean true hypotheses that give the sent word
  int bch_zero_check = 0;  // zero LLRs that check, the all-zero word
  int bch_accuracy = 0;  // noisy hypotheses at the accuracy point
  int bch_early = 0;  // ended before the last leaf
  int bch_stop_off = 0;
  int bch_worst_cycles = 0;
  int bch_full_cycles = 0;  // the longest decode that ran to the end
  int kind_switch[3][3];  // results by kind of the one before and of this one
  int last_kind = -1;
  int sweep_worst[2][KBins];  // standard and random sets, by K_r bin
  int sweep_worst_k[2][KBins];
  longint sweep_sum[2][KBins];
  int sweep_count[2][KBins];
  int half_model[NMax];  // spare half by the write contract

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
    chbuf.clear = 1'b0;
    chbuf.wr_accumulate = 1'b0;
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

  function automatic dec_cmd_t uci_command(input case_t one);
    dec_cmd_t word;
    int size = 1 << one.n_log2;
    word = '0;
    word.entry = DecIdxW'(one.id);
    word.generation = one.generation;
    word.slot = one.slot;
    word.bank = one.bank;
    word.kind = KindUci;
    word.c_init = CinitW'(tb_uci_c_init(one.id));
    word.uci.block = 1'(one.block);
    word.uci.long_crc = one.crc_len == UciCrcLongW;
    word.uci.e = UciEW'(one.e);
    word.uci.llr_start = BankLlrW'(tb_uci_llr_start(one.id));
    word.cons.n_log2 = NLog2W'(one.n_log2);
    word.cons.mode = rm_mode_e'(tb_uci_mode(one.id));
    for (int position = 0; position < size; position++) begin
      word.cons.info[position] = tb_uci_info(one.id, position) != 0;
      word.cons.pc[position] = tb_uci_pc(one.id, position) != 0;
    end
    return word;
  endfunction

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
    if (one.bch) word.kind = KindPbch;
    if (one.uci) word = uci_command(one);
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
    one.uci = 1'b0;
    one.crc_len = 0;
    one.block = 0;
    one.fill = FillPlain;
    one.sweep_bin = -1;
    one.bank = 1'($urandom_range(0, 1));
    one.bch = 1'b0;
    one.lmax = 0;
    one.bch_style = BchClean;
    one.snr = 0;
    one.wrong = 1'b0;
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
    if (one.uci) fill_uci(one);
    else fill_buffer(one.id, one.n_log2);
    if (model_only) begin
      expected.push_back(one.id);
      check_result(model_result(one));
    end else begin
      offer(one);
    end
  endtask

  // The result a core matching the model gives. With +model_only the
  // checks run on it alone, which tests the stimulus, the contract model
  // and the compare code without the RTL.
  function automatic core_result_t model_result(input case_t one);
    core_result_t word;
    word = '0;
    word.entry = DecIdxW'(one.id);
    word.generation = one.generation;
    if (one.uci) begin
      word.uci_pass = 1'(tb_uci_pass(one.id));
      word.uci_metric = PmBaseW'(tb_uci_metric(one.id));
      for (int position = 0; position < one.k; position++) begin
        word.uci_bits[position] = 1'(tb_uci_bit(one.id, position));
      end
      word.cycles = CycleW'(tb_uci_cycles(one.id));
    end else begin
      for (int path = 0; path < ListSize; path++) begin
        word.failed[path] = 1'(tb_ref_failed(one.id, path));
        if (word.failed[path]) continue;
        word.metric[path] = PmBaseW'(tb_ref_metric(one.id, path));
        word.syndrome[path] = CrcW'(tb_ref_syndrome(one.id, path));
        for (int position = 0; position < one.k; position++) begin
          word.bits[path][position] = 1'(tb_ref_bit(one.id, path, position));
        end
      end
      word.cycles = CycleW'(tb_ref_cycles(one.id));
    end
    return word;
  endfunction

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
    string nodes;
    string held;
    string ending;
    int model_cycles;
    if (one.uci) return describe_uci(id);
    if (one.bch) begin
      code = $sformatf("PBCH L_max %0d nu %0d (sent %0d) style %0d SNR %0d cdB stop %0d,", one.lmax,
                       tb_bch_nu(id), tb_bch_true_nu(id), one.bch_style, one.snr, one.stop);
    end
    nodes = node_summary(id);
    held = table_wait(id);
    ending = tb_ref_terminated(id) != 0 ? "ends early" : "ends";
    model_cycles = tb_ref_cycles(id);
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

    if (one.uci != last_uci) begin
      if (one.uci) uci_after_pdcch++;
      else pdcch_after_uci++;
    end
    last_uci = one.uci;
    begin
      int run_kind = one.uci ? RunUci : one.bch ? RunPbch : RunPdcch;
      if (last_kind >= 0) kind_switch[last_kind][run_kind]++;
      last_kind = run_kind;
    end
    if (one.uci) begin
      mismatches = compare_uci(id, one, got);
      if (mismatches != 0) begin
        fail($sformatf("decode %0d differs from the model: %s", id, describe_uci(id)));
      end else begin
        passed++;
        uci_passed++;
      end
      count_uci(id, one, got);
      return;
    end

    mismatches = compare_paths(id, one, got);
    if (got.uci_pass || got.uci_metric != '0 || got.uci_bits != '0) begin
      $display("  uci_pass %0d, uci_metric %0d and %0d uci_bits set in a PDCCH result",
               got.uci_pass, got.uci_metric, $countones(got.uci_bits));
      mismatches++;
    end
    if (one.bch) mismatches += compare_bch(id, one, got);
    clean = (one.kind == KindCodeword || one.kind == KindSaturated) && one.noise == 0 && !one.bch;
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
    if (one.n_log2 == PdcchNLog2Max && !one.free_set) begin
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
      if (one.bch) bch_passed++;
    end
    count_covers(id, one, got);
    if (one.bch) count_bch(id, one, got);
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

  // Kills that leave the core's jobs alone: one of generate jobs only that
  // names the active slot in srch_slot, then srch_en and the slot without
  // valid. The decode must end as the model says.
  task automatic test_kill_other();
    case_t victim;

    wait_results();
    victim = make_case(new_id(), KindRandom, AMax, LlrPerCce * 4);
    victim.slot = 16'd706;
    run_case(victim);

    // Generate kill
    repeat (100) @(negedge clk);
    check_active(victim.slot);
    slot_bus.kill.valid = 1'b1;
    slot_bus.kill.status = StAborted;
    slot_bus.kill.gen_en = 1'b1;
    slot_bus.kill.gen_slot = victim.slot;
    slot_bus.kill.srch_slot = victim.slot;
    @(negedge clk);
    slot_bus.kill = '0;
    check_active(victim.slot);

    // Search enable without valid
    repeat (50) @(negedge clk);
    check_active(victim.slot);
    slot_bus.kill.status = StAborted;
    slot_bus.kill.srch_en = 1'b1;
    slot_bus.kill.srch_slot = victim.slot;
    @(negedge clk);
    slot_bus.kill = '0;
    check_active(victim.slot);
    wait_results();
  endtask

  // A directed kill is only worth its name while the decode still runs
  task automatic check_active(input logic [SlotW-1:0] slot);
`ifndef HPS_GATE_LEVEL
    if (!u_dut.u_ctrl.active_valid || u_dut.u_ctrl.active_slot != slot) begin
      fail($sformatf("no active decode of slot %0d at a directed kill", slot));
    end
`endif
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
        if (one.n_log2 != PdcchNLog2Max) begin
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

  // UCI CHANNEL HALF
  // Entries of one cycle go to ports 0 to 3 in list order, some cycles
  // leave ports out, and some cycles carry no write. The contract model
  // applies each port in turn.
  task automatic write_list(input int positions[$], input int values[$], input logic accumulate);
    int next = 0;
    while (next < positions.size()) begin
      @(negedge clk);
      chbuf.wr_en = 1'b0;
      chbuf.wr_mask = '0;
      chbuf.wr_accumulate = 1'b0;
      if ($urandom_range(0, 7) != 0) begin
        logic [LlrReadPorts-1:0] mask = '1;
        if ($urandom_range(0, 5) == 0) mask = LlrReadPorts'($urandom_range(1, (1 << LlrReadPorts) - 1));
        chbuf.wr_en = 1'b1;
        chbuf.wr_accumulate = accumulate;
        for (int port = 0; port < LlrReadPorts; port++) begin
          chbuf.wr_addr[port] = NAddrW'($urandom_range(0, NMax - 1));
          chbuf.wr_data[port] = LlrW'($urandom_range(0, 255));
          if (mask[port] && next < positions.size()) begin
            int position = positions[next];
            int value = values[next];
            chbuf.wr_mask[port] = 1'b1;
            chbuf.wr_addr[port] = NAddrW'(position);
            chbuf.wr_data[port] = LlrW'(value);
            if (accumulate) begin
              value += half_model[position];
              if (value > 127) value = 127;
              if (value < -127) value = -127;
            end
            half_model[position] = value;
            next++;
          end
        end
      end
    end
    @(negedge clk);
    chbuf.wr_en = 1'b0;
    chbuf.wr_mask = '0;
    chbuf.wr_accumulate = 1'b0;
  endtask

  // Clear, then plain writes of the nonzero positions in random order, or
  // the shortened positions and the block's LLRs in bank order as
  // accumulate writes. The contract model must then hold the model's LLRs.
  task automatic fill_uci(input case_t one);
    int size = 1 << one.n_log2;
    int positions[$];
    int values[$];
    int mismatches = 0;
    wait_spare();
    @(negedge clk);
    chbuf.clear = 1'b1;
    for (int position = 0; position < NMax; position++) half_model[position] = 0;
    @(negedge clk);
    chbuf.clear = 1'b0;

    if (one.fill == FillAccumulate) begin
      for (int position = 0; position < size; position++) begin
        if (tb_uci_shortened(one.id, position) != 0) begin
          positions.push_back(position);
          values.push_back(127);
        end
      end
      positions.shuffle();
      write_list(positions, values, 1'b0);
      positions.delete();
      values.delete();
      for (int k = 0; k < one.e; k++) begin
        positions.push_back(tb_uci_walk_position(one.id, k));
        values.push_back(tb_uci_walk_value(one.id, k));
      end
      write_list(positions, values, 1'b1);
    end else begin
      int order[$];
      for (int position = 0; position < size; position++) begin
        if (tb_uci_llr(one.id, position) != 0) order.push_back(position);
      end
      order.shuffle();
      foreach (order[index]) begin
        positions.push_back(order[index]);
        values.push_back(tb_uci_llr(one.id, order[index]));
      end
      write_list(positions, values, 1'b0);
    end

    for (int position = 0; position < size; position++) begin
      if (half_model[position] != tb_uci_llr(one.id, position)) mismatches++;
    end
    if (mismatches != 0) begin
      fail($sformatf("uci %0d: contract model differs from the model's LLRs at %0d positions",
                     one.id, mismatches));
    end
  endtask

  // UCI CASES
  // A job of A and E from the coding rules, drawn when not fixed, decoded
  // as one of its blocks. E is drawn near K often enough to puncture and
  // shorten at every N.
  function automatic case_t make_uci(input int id, input int kind, input int a_fixed,
                                     input int e_fixed, input int block_fixed = -1,
                                     input int noise = -1);
    case_t one;
    int n_log2;
    int guard = 0;
    one = blank_case(id, kind);
    one.uci = 1'b1;
    if (noise >= 0) one.noise = noise;
    do begin
      int a = a_fixed;
      int e = e_fixed;
      int block;
      int k_guess;
      if (a <= 0) begin
        case ($urandom_range(0, 4))
          0: a = $urandom_range(UciAMin, UciAShortCrc - 1);
          1: a = $urandom_range(UciAShortCrc, 120);
          2: a = $urandom_range(UciAShortCrc, UciASegShort - 1);
          3: a = $urandom_range(UciASegShort, UciASegLong - 1);
          default: a = $urandom_range(UciASegLong, UciAMax);
        endcase
      end
      k_guess = (a >= UciASegLong) ? a / 2 : a;
      if (e <= 0) begin
        case ($urandom_range(0, 3))
          0: e = $urandom_range(k_guess, k_guess + 80);
          1: e = $urandom_range(UciEMin, 1400);
          2: e = 2 * $urandom_range(k_guess, k_guess + 200);
          default: e = $urandom_range(UciEMin, UciEMax);
        endcase
        e -= e % 2;
      end
      block = (block_fixed >= 0) ? block_fixed : $urandom_range(0, 1);
      n_log2 = tb_uci_job(id, a, e, block, kind, one.noise);
      if (n_log2 < 0 && block == 1) n_log2 = tb_uci_job(id, a, e, 0, kind, one.noise);
      one.a = a;
      guard++;
    end while (n_log2 < 0 && guard < 10000);
    if (n_log2 < 0) $fatal(1, "uci: no valid job for A %0d E %0d", a_fixed, e_fixed);
    one.k = tb_uci_k(id);
    one.e = tb_uci_e_r(id);
    one.n_log2 = n_log2;
    one.crc_len = tb_uci_crc_len(id);
    one.block = tb_uci_block(id);
    one.fill = (kind == KindCodeword || kind == KindSaturated) && $urandom_range(0, 1) ?
        FillAccumulate : FillSparse;
    return one;
  endfunction

  // A block of K_r bits on a random information set of 2^n positions. K_r
  // of 25 or less takes CRC6 and three parity-check bits, as A below 20 does.
  function automatic case_t make_uci_free(input int id, input int kind, input int n_fixed,
                                          input int k_low, input int k_high,
                                          input int noise = -1);
    case_t one;
    int n_log2;
    one = blank_case(id, kind);
    if (noise >= 0) one.noise = noise;
    one.uci = 1'b1;
    one.free_set = 1'b1;
    do begin
      int n = (n_fixed > 0) ? n_fixed : $urandom_range(NLog2Min, NLog2Max);
      int top = (k_high < (1 << n)) ? k_high : (1 << n);
      int k;
      int crc_len;
      int n_pc;
      n_log2 = -1;
      if (top < k_low) continue;
      k = $urandom_range(k_low, top);
      crc_len = (k <= UciAShortCrc - 1 + UciCrcShortW) ? UciCrcShortW : UciCrcLongW;
      n_pc = (crc_len == UciCrcShortW) ? UciPcNum : 0;
      if (k + n_pc > (1 << n)) continue;
      n_log2 = tb_uci_free(id, n, k, crc_len, n_pc, $urandom_range(0, 1),
                           int'($urandom_range(0, 3) == 0), kind, one.noise);
    end while (n_log2 < 0);
    one.k = tb_uci_k(id);
    one.e = 1 << n_log2;
    one.n_log2 = n_log2;
    one.crc_len = tb_uci_crc_len(id);
    one.fill = FillSparse;
    return one;
  endfunction

  function automatic string describe_uci(input int id);
    case_t one = cases[id%CaseSlots];
    string code;
    if (one.free_set) begin
      code = $sformatf("random set K_r %0d N %0d CRC%0d n_PC %0d", one.k, 1 << one.n_log2,
                       one.crc_len, tb_uci_n_pc(id));
    end else begin
      code = $sformatf("A %0d E %0d block %0d K_r %0d E_r %0d N %0d CRC%0d n_PC %0d wm %0d",
                       one.a, tb_uci_e_r(id) * tb_uci_blocks(id), one.block, one.k, one.e,
                       1 << one.n_log2, one.crc_len, tb_uci_n_pc(id), tb_uci_n_pc_wm(id));
    end
    return $sformatf("uci %s mode %0d kind %0d noise %0d fill %0d, model winner %0d pass %0d at cycle %0d",
                     code, tb_uci_mode(id), one.kind, one.noise, one.fill, tb_uci_winner(id),
                     tb_uci_pass(id), tb_uci_cycles(id));
  endfunction

  // UCI RESULT CHECK
  function automatic int compare_uci(input int id, input case_t one, input core_result_t got);
    int mismatches = 0;
    if (got.failed != '0 || got.metric != '0 || got.syndrome != '0 || got.bits != '0) begin
      $display("  PDCCH fields not zero in a UCI result");
      mismatches++;
    end
    if (got.uci_pass != 1'(tb_uci_pass(id))) begin
      $display("  uci_pass %0d, model %0d (winner path %0d)", got.uci_pass, tb_uci_pass(id),
               tb_uci_winner(id));
      mismatches++;
    end
    if (int'(got.uci_metric) != tb_uci_metric(id)) begin
      $display("  uci_metric %0d, model %0d", got.uci_metric, tb_uci_metric(id));
      mismatches++;
    end
    for (int position = 0; position < UciKMax; position++) begin
      int want = (position < one.k) ? tb_uci_bit(id, position) : 0;
      if (got.uci_bits[position] != 1'(want)) begin
        $display("  uci bit %0d is %0d, model %0d", position, got.uci_bits[position], want);
        mismatches++;
        break;
      end
    end
    if (int'(got.cycles) != tb_uci_cycles(id)) begin
      $display("  decode cycles %0d, model %0d", got.cycles, tb_uci_cycles(id));
      mismatches++;
    end
    return mismatches;
  endfunction

  task automatic count_uci(input int id, input case_t one, input core_result_t got);
    logic same = 1'b1;
    for (int k = 0; k < tb_uci_node_count(id); k++) begin
      int kind = tb_uci_node_type(id, k);
      int stage = tb_uci_node_stage(id, k);
      uci_node[kind][stage]++;
    end
    uci_per_n[one.n_log2]++;
    if (tb_uci_pass(id) != 0) uci_pass_count++;
    else uci_fail_count++;
    for (int position = 0; position < one.k; position++) begin
      if (tb_uci_bit(id, position) != tb_uci_sent(id, position)) same = 1'b0;
    end
    if (one.noise == 0 && (one.kind == KindCodeword || one.kind == KindSaturated)) begin
      uci_clean++;
      if (same && tb_uci_pass(id) != 0) uci_clean_sent++;
    end
    if (tb_uci_tie(id) != 0) uci_ties++;
    if (tb_uci_n_pc_wm(id) != 0) uci_pc_wm++;
    else if (tb_uci_n_pc(id) != 0) uci_pc_plain++;
    if (tb_uci_shared_residue(id) != 0) uci_pc_shared++;
    if (one.k == 18) uci_k_edge[0]++;
    if (one.k == UciKMax) uci_k_edge[1]++;
    uci_fill[one.fill]++;
    uci_mode[tb_uci_mode(id)]++;
    if (one.sweep_bin >= 0) begin
      int group = one.free_set ? 1 : 0;
      sweep_sum[group][one.sweep_bin] += longint'(got.cycles);
      sweep_count[group][one.sweep_bin]++;
      if (int'(got.cycles) > sweep_worst[group][one.sweep_bin]) begin
        sweep_worst[group][one.sweep_bin] = int'(got.cycles);
        sweep_worst_k[group][one.sweep_bin] = one.k;
      end
    end
  endtask

  // UCI PARTS
  // A channel kind, clean a quarter of the time
  function automatic case_t uci_kind_noise(input case_t one);
    int pick = $urandom_range(0, 9);
    if (pick < 6) one.kind = KindCodeword;
    else if (pick == 6) one.kind = KindSaturated;
    else if (pick == 7) one.kind = KindSmall;
    else if (pick == 8) one.kind = KindZero;
    else one.kind = $urandom_range(0, 1) ? KindRandom : KindExtreme;
    one.noise = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(0, 9000);
    return one;
  endfunction

  // Standard jobs, random sets at N = 1,024 and below, and PDCCH decodes
  // among them, back to back on one core
  task automatic test_uci_random(input int count);
    for (int index = 0; index < count; index++) begin
      case_t one;
      int id = new_id();
      int pick = $urandom_range(0, 9);
      if (pick < 2) begin
        one = ($urandom_range(0, 1) == 0) ? make_case(id, $urandom_range(0, 4), 0, 0) :
            make_free(id, $urandom_range(0, 4), 0, $urandom_range(0, 3) == 0);
      end else begin
        case_t draw = uci_kind_noise(blank_case(id, KindCodeword));
        if (pick < 6) begin
          one = make_uci(id, draw.kind, 0, 0);
        end else if (pick < 9) begin
          one = make_uci_free(id, draw.kind, NLog2Max, 18, UciKMax);
        end else begin
          one = make_uci_free(id, draw.kind, 0, 18, UciKMax);
        end
      end
      run_case(one);
    end
    wait_results();
  endtask

  // Parity-check cases, segmentation and rate boundaries, the most
  // repetition, codes of N = 32 that are one SPC or Rate-1 node (A 20 and 21
  // at E 32), K_r at both ends, and ties, each noisy and clean and with both
  // write styles where the kind allows
  task automatic test_uci_directed();
    int pairs[$] = '{19, 64, 13, 208, 12, 208, 12, 36, 12, 8192, 19, 8192, 1012, 1086, 359, 1088,
                     360, 1088, 360, 1086, 361, 1088, 360, 1090, 1012, 2048, 1013, 2048, 1013,
                     8192, 1706, 3456, 1706, 8192, 200, 1728, 12, 22, 19, 30, 20, 32, 21, 32};
    for (int index = 0; index < pairs.size(); index += 2) begin
      for (int round = 0; round < 4; round++) begin
        case_t one;
        int noise = (round % 2 == 0) ? 0 : $urandom_range(1000, 7000);
        one = make_uci(new_id(), KindCodeword, pairs[index], pairs[index+1], round / 2, noise);
        one.fill = (round < 2) ? FillAccumulate : FillSparse;
        run_case(one);
      end
    end
    for (int round = 0; round < 6; round++) begin
      case_t one;
      run_case(make_uci_free(new_id(), KindCodeword, NLog2Max, 18, 18, 2000 * round));
      run_case(make_uci_free(new_id(), KindCodeword, NLog2Max, UciKMax, UciKMax, 1000 * round));
      run_case(make_uci(new_id(), ($urandom_range(0, 1) == 0) ? KindZero : KindSmall, 0, 0));
      run_case(make_uci_free(new_id(), KindZero, 0, 18, UciKMax));
    end
    wait_results();
  endtask

  // UCI CYCLE SWEEP
  // Clean codewords at N = 1,024 in every K_r bin, on the standard
  // construction where it reaches N = 1,024 (K_r of 65 and up) and on
  // random sets.
  task automatic test_uci_cycles(input int per_bin);
    for (int bin = 0; bin < KBins; bin++) begin
      for (int group = 0; group < 2; group++) begin
        sweep_worst[group][bin] = 0;
        sweep_worst_k[group][bin] = 0;
        sweep_sum[group][bin] = 0;
        sweep_count[group][bin] = 0;
      end
      for (int round = 0; round < per_bin; round++) begin
        case_t one;
        one = make_uci_free(new_id(), KindCodeword, NLog2Max, KBinLow[bin], KBinHigh[bin], 0);
        one.sweep_bin = bin;
        run_case(one);
      end
      if (KBinHigh[bin] < 65) continue;
      for (int round = 0; round < per_bin; round++) begin
        case_t one;
        int guard = 0;
        do begin
          int low = (KBinLow[bin] < 65) ? 65 : KBinLow[bin];
          int k = (round == 0) ? low : (round == 1) ? KBinHigh[bin] : $urandom_range(low, KBinHigh[bin]);
          int a = k - UciCrcLongW;
          int e;
          if (a >= UciASegShort) e = $urandom_range(k, UciESeg - 2);
          else e = $urandom_range((k > 578) ? k : 578, ($urandom_range(0, 1) == 0) ? 1400 : UciEMax);
          e += e % 2;
          one = make_uci(new_id(), KindCodeword, a, e, 0, 0);
          guard++;
        end while ((one.n_log2 != NLog2Max || one.k < KBinLow[bin] || one.k > KBinHigh[bin])
                   && guard < 200);
        if (one.n_log2 != NLog2Max) begin
          fail($sformatf("uci cycles: no standard job at N = 1,024 in K_r bin %0d", bin));
          continue;
        end
        one.sweep_bin = bin;
        run_case(one);
      end
    end
    wait_results();
    $display("uci decode cycles at N = 1,024 by K_r bin, worst (K_r) and mean, plan about %0d",
             UciPlanCycles);
    for (int bin = 0; bin < KBins; bin++) begin
      string line = $sformatf("uci cycles K_r %4d-%4d", KBinLow[bin], KBinHigh[bin]);
      for (int group = 0; group < 2; group++) begin
        string name = "standard";
        string figure = "none";
        if (group != 0) name = "random set";
        if (sweep_count[group][bin] != 0) begin
          figure = $sformatf("worst %4d (K_r %4d) mean %4d over %0d", sweep_worst[group][bin],
                             sweep_worst_k[group][bin],
                             int'(sweep_sum[group][bin] / longint'(sweep_count[group][bin])),
                             sweep_count[group][bin]);
          if (sweep_worst[group][bin] > UciPlanCycles) figure = {figure, ", above the plan"};
        end
        line = {line, "  ", name, " ", figure};
      end
      $display("%s", line);
    end
  endtask

  // PBCH HYPOTHESES
  // The verdict of a hypothesis from the core's result: the live path of
  // least full metric whose syndrome is zero (an RNTI of 0), the lower path
  // on a tie. It must be the model's, and a clean true hypothesis must give
  // the word that was sent.
  function automatic int compare_bch(input int id, input case_t one, input core_result_t got);
    int mismatches = 0;
    int winner = -1;
    logic [PbchA-1:0] word = '0;
    for (int path = 0; path < ListSize; path++) begin
      if (got.failed[path] || got.syndrome[path] != '0) continue;
      if (winner < 0 || got.metric[path] < got.metric[winner]) winner = path;
    end
    if (winner >= 0) begin
      for (int position = 0; position < PbchA; position++) begin
        word[PbchA-1-position] = got.bits[winner][position];
      end
    end
    if (int'(winner >= 0) != tb_bch_check(id) || winner != tb_bch_winner(id)) begin
      $display("  hypothesis winner %0d, model %0d (check %0d)", winner, tb_bch_winner(id),
               tb_bch_check(id));
      mismatches++;
    end else if (winner >= 0) begin
      if (int'(got.metric[winner]) != tb_bch_metric(id)) begin
        $display("  hypothesis metric %0d, model %0d", got.metric[winner], tb_bch_metric(id));
        mismatches++;
      end
      if (word != PbchA'(tb_bch_scrambled(id))) begin
        $display("  hypothesis word %08h, model %08h", word, PbchA'(tb_bch_scrambled(id)));
        mismatches++;
      end
    end
    if (one.bch_style == BchClean && !one.wrong && (winner < 0 || word != PbchA'(tb_bch_sent(id))))
    begin
      $display("  clean true hypothesis gives %08h, sent %08h", word, PbchA'(tb_bch_sent(id)));
      mismatches++;
    end
    return mismatches;
  endfunction

  task automatic count_bch(input int id, input case_t one, input core_result_t got);
    logic check = tb_bch_check(id) != 0;
    for (int index = 0; index < 3; index++) begin
      if (one.lmax == PbchLmax[index]) bch_lmax[index]++;
    end
    bch_style_count[one.bch_style]++;
    if (one.wrong) bch_wrong++;
    else bch_true++;
    if (check) bch_check++;
    else bch_no_check++;
    if (check && one.wrong) bch_wrong_check++;
    if (one.bch_style == BchClean && !one.wrong && check
        && tb_bch_scrambled(id) == tb_bch_sent(id)) begin
      bch_clean_sent++;
    end
    if (one.bch_style == BchZero && check) bch_zero_check++;
    if (one.bch_style == BchNoise && one.snr == PbchSnrCenti) bch_accuracy++;
    if (tb_ref_terminated(id) != 0) bch_early++;
    else if (int'(got.cycles) > bch_full_cycles) bch_full_cycles = int'(got.cycles);
    if (one.stop == StopNone) bch_stop_off++;
    if (int'(got.cycles) > bch_worst_cycles) bch_worst_cycles = int'(got.cycles);
  endtask

  // One hypothesis of a random job. The channel is clean, noisy at or near
  // the accuracy point, noisy at a higher SNR, or zero, and a third of the
  // hypotheses take a wrong nu.
  function automatic case_t make_bch(input int id, input int style, input int snr,
                                     input logic wrong, input int lmax = 0,
                                     input logic stop_on = 1'b1);
    case_t one;
    int n_log2;
    one = blank_case(id, KindCodeword);
    one.bch = 1'b1;
    one.lmax = (lmax > 0) ? lmax : PbchLmax[$urandom_range(0, 2)];
    one.bch_style = style;
    one.snr = snr;
    one.wrong = wrong;
    one.noise = 0;
    n_log2 = tb_bch_case(id, one.lmax, style, snr, int'(wrong), int'(stop_on));
    if (n_log2 < 0) $fatal(1, "pbch: no case for L_max %0d", one.lmax);
    one.a = PbchA;
    one.k = PbchA + CrcW;
    one.e = PbchE;
    one.n_log2 = n_log2;
    one.stop = stop_on ? StopTable : StopNone;
    return one;
  endfunction

  function automatic case_t draw_bch(input int id);
    int pick = $urandom_range(0, 19);
    logic wrong = $urandom_range(0, 2) == 0;
    logic stop_on = $urandom_range(0, 4) != 0;
    if (pick < 4) return make_bch(id, BchClean, $urandom_range(0, 2300) - 800, wrong, 0, stop_on);
    if (pick < 10) return make_bch(id, BchNoise, PbchSnrCenti, wrong, 0, stop_on);
    if (pick < 16) return make_bch(id, BchNoise, $urandom_range(0, 400) - 1000, wrong, 0, stop_on);
    if (pick < 18) return make_bch(id, BchNoise, $urandom_range(0, 1600) - 600, wrong, 0, stop_on);
    return make_bch(id, BchZero, $urandom_range(0, 2300) - 800, wrong, 0, stop_on);
  endfunction

  // Every L_max with the true and a wrong nu on each channel, then random
  // hypotheses among PDCCH and UCI decodes, back to back on one core
  task automatic test_pbch(input int count);
    for (int index = 0; index < 3; index++) begin
      for (int style = BchClean; style <= BchZero; style++) begin
        for (int wrong = 0; wrong < 2; wrong++) begin
          run_case(make_bch(new_id(), style, (style == BchNoise) ? PbchSnrCenti : 1000, 1'(wrong),
                            PbchLmax[index]));
        end
      end
    end
    for (int index = 0; index < count; index++) begin
      case_t one;
      int id = new_id();
      int pick = $urandom_range(0, 9);
      if (pick < 6) begin
        one = draw_bch(id);
      end else if (pick < 8) begin
        one = ($urandom_range(0, 1) == 0) ? make_case(id, $urandom_range(0, 4), 0, 0) :
            make_free(id, $urandom_range(0, 4), 0, $urandom_range(0, 3) == 0);
        if ($urandom_range(0, 3) == 0) add_stop(one, StopTable);
      end else begin
        case_t draw = uci_kind_noise(blank_case(id, KindCodeword));
        one = make_uci(id, draw.kind, 0, 0);
      end
      run_case(one);
    end
    wait_results();
  endtask

  // Clean and noisy true hypotheses and wrong ones at L_max 8 with the stop
  // table, held to the latency bound by the result check
  task automatic test_pbch_cycles(input int rounds);
    longint sum = 0;
    int count = 0;
    bch_worst_cycles = 0;
    bch_full_cycles = 0;
    for (int round = 0; round < rounds; round++) begin
      run_case(make_bch(new_id(), BchClean, 1000, 1'b0, 8));
      run_case(make_bch(new_id(), BchNoise, PbchSnrCenti, 1'b0, 8));
      run_case(make_bch(new_id(), BchNoise, PbchSnrCenti, 1'b1, 8));
    end
    wait_results();
    $display("pbch decode cycles: worst %0d over %0d hypotheses (L_max 8, clean, at %0d cdB, wrong nu), %0d for a decode that runs to the end, bound %0d",
             bch_worst_cycles, 3 * rounds, PbchSnrCenti, bch_full_cycles, CycleBound);
  endtask

  task automatic report_bch_covers(input logic enforce);
    $display("pbch cover: L_max 4:%0d 8:%0d 64:%0d, clean %0d noise %0d zero %0d, true %0d wrong %0d",
             bch_lmax[0], bch_lmax[1], bch_lmax[2], bch_style_count[BchClean],
             bch_style_count[BchNoise], bch_style_count[BchZero], bch_true, bch_wrong);
    $display("pbch cover: %0d check, %0d do not, %0d wrong nu that check, %0d clean true that give the sent word, %0d zero that check",
             bch_check, bch_no_check, bch_wrong_check, bch_clean_sent, bch_zero_check);
    $display("pbch cover: %0d at the accuracy point, %0d end early, %0d without the stop, worst cycles %0d",
             bch_accuracy, bch_early, bch_stop_off, bch_worst_cycles);
    $display("pbch cover: switches PDCCH to PBCH %0d, PBCH to PDCCH %0d, UCI to PBCH %0d, PBCH to UCI %0d",
             kind_switch[RunPdcch][RunPbch], kind_switch[RunPbch][RunPdcch],
             kind_switch[RunUci][RunPbch], kind_switch[RunPbch][RunUci]);
    if (enforce) begin
      for (int index = 0; index < 3; index++) begin
        if (bch_lmax[index] == 0) fail($sformatf("pbch cover: no L_max %0d", PbchLmax[index]));
      end
      for (int style = BchClean; style <= BchZero; style++) begin
        if (bch_style_count[style] == 0) fail($sformatf("pbch cover: no channel style %0d", style));
      end
      if (bch_true == 0 || bch_wrong == 0) fail("pbch cover: no true or no wrong nu");
      if (bch_check == 0 || bch_no_check == 0) fail("pbch cover: no check or no failed check");
      if (bch_clean_sent == 0) fail("pbch cover: no clean decode of the sent word");
      if (bch_zero_check == 0) fail("pbch cover: zero LLRs never gave the all-zero word");
      if (bch_accuracy == 0 || bch_early == 0 || bch_stop_off == 0) begin
        fail("pbch cover: no decode at the accuracy point, no early end or none without the stop");
      end
      if (kind_switch[RunPdcch][RunPbch] == 0 || kind_switch[RunPbch][RunPdcch] == 0
          || kind_switch[RunUci][RunPbch] == 0 || kind_switch[RunPbch][RunUci] == 0) begin
        fail("pbch cover: the kind never switched between PBCH and another kind");
      end
    end
  endtask

  // UCI COVER REPORT
  function automatic string uci_kind_name(input int kind);
    return (kind == NodePc) ? "pc" : kind_name(kind);
  endfunction

  task automatic report_uci_covers(input logic enforce);
    for (int kind = 0; kind < UciNodeKinds; kind++) begin
      int low = (kind == NodePc) ? 0 : stage_low(kind);
      int high = (kind == NodePc) ? 0 : (kind == NodeRate0) ? NLog2Max - 1 : stage_high(kind);
      string line = $sformatf("uci cover %-5s", uci_kind_name(kind));
      for (int stage = low; stage <= high; stage++) begin
        line = {line, $sformatf(" %0d:%0d", 1 << stage, uci_node[kind][stage])};
        if (enforce && uci_node[kind][stage] == 0) begin
          fail($sformatf("uci cover: no %s node of size %0d", uci_kind_name(kind), 1 << stage));
        end
      end
      $display("%s", line);
    end
    $display("uci decodes per N: 32:%0d 64:%0d 128:%0d 256:%0d 512:%0d 1024:%0d", uci_per_n[5],
             uci_per_n[6], uci_per_n[7], uci_per_n[8], uci_per_n[9], uci_per_n[10]);
    $display("uci cover: %0d pass, %0d fail, %0d ties, %0d clean of which %0d give the sent block",
             uci_pass_count, uci_fail_count, uci_ties, uci_clean, uci_clean_sent);
    $display("uci cover: n_PC^wm %0d, three plain %0d, shared residue %0d, K_r 18 %0d, K_r 1,023 %0d",
             uci_pc_wm, uci_pc_plain, uci_pc_shared, uci_k_edge[0], uci_k_edge[1]);
    $display("uci cover: fill plain %0d sparse %0d accumulate %0d, mode repeat %0d puncture %0d shorten %0d",
             uci_fill[0], uci_fill[1], uci_fill[2], uci_mode[0], uci_mode[1], uci_mode[2]);
    $display("uci cover: %0d UCI results after PDCCH ones, %0d PDCCH results after UCI ones",
             uci_after_pdcch, pdcch_after_uci);
    if (enforce) begin
      if (uci_pass_count == 0 || uci_fail_count == 0) fail("uci cover: no pass or no fail");
      if (uci_clean_sent == 0) fail("uci cover: no clean decode of the sent block");
      if (uci_ties == 0) fail("uci cover: no tie for the winner");
      if (uci_pc_wm == 0 || uci_pc_plain == 0 || uci_pc_shared == 0) begin
        fail("uci cover: a parity-check case is missing");
      end
      if (uci_k_edge[0] == 0 || uci_k_edge[1] == 0) fail("uci cover: no K_r of 18 or of 1,023");
      if (uci_fill[1] == 0 || uci_fill[2] == 0) fail("uci cover: a write style is missing");
      if (uci_mode[0] == 0 || uci_mode[1] == 0 || uci_mode[2] == 0) begin
        fail("uci cover: a rate-matching mode is missing");
      end
      if (uci_after_pdcch == 0 || pdcch_after_uci == 0) fail("uci cover: kinds never follow each other");
      if (uci_per_n[NLog2Max] == 0) fail("uci cover: no decode at N = 1,024");
    end
  endtask

  // COVER REPORT
  // Rate-0 nodes reach stage n - 1, since K > 0 keeps the root out of reach.
  function automatic int stage_low(input int kind);
    case (kind)
      NodeRate0, NodeBit: return 0;
      NodeSpc: return 2;
      default: return 1;
    endcase
  endfunction

  function automatic int stage_high(input int kind);
    case (kind)
      NodeRate0: return PdcchNLog2Max - 1;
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
    if (window_reads == 0 && !model_only) fail("cover: no window read");
`endif
  endtask

  task automatic finish_run();
    logic run_pdcch = test_name == "all" || test_name == "pdcch";
    logic run_uci = test_name == "all" || test_name == "uci";
    logic run_pbch = test_name == "all" || test_name == "pbch";
    $display("decodes per N: 64:%0d 128:%0d 256:%0d 512:%0d", per_n[6], per_n[7], per_n[8],
             per_n[9]);
    report_covers(test_name == "random" || run_pdcch, test_name == "stop" || run_pdcch,
                  test_name == "flush_nodes" || run_pdcch);
    if (uci_passed != 0 || run_uci || test_name == "uci_random") report_uci_covers(run_uci);
    if (uci_passed != 0) $display("%0d UCI decodes passed", uci_passed);
    if (bch_passed != 0 || run_pbch) report_bch_covers(run_pbch);
    if (bch_passed != 0) $display("%0d PBCH hypotheses passed", bch_passed);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("hps_scl_tb: %0d failures", failed);
    $finish;
  endtask

  // MAIN
  initial begin
    automatic int   count = 200;
    automatic int   uci_count = 200;
    automatic int   uci_per_bin = 30;
    automatic int   pbch_count = 200;
    automatic int   pbch_rounds = 20;
    automatic logic run_pdcch;
    automatic logic run_uci;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cases=%d", count));
    void'($value$plusargs("uci_cases=%d", uci_count));
    void'($value$plusargs("uci_per_bin=%d", uci_per_bin));
    void'($value$plusargs("pbch_cases=%d", pbch_count));
    void'($value$plusargs("pbch_rounds=%d", pbch_rounds));
    verbose = $test$plusargs("verbose");
    model_only = $test$plusargs("model_only");
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    run_pdcch = test_name == "all" || test_name == "pdcch";
    run_uci = test_name == "all" || test_name == "uci";
    process::self().srandom(seed);
    tb_seed(seed);
    drive_idle();
    result.ready = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    if (test_name == "random" || run_pdcch) test_random(count);
    if (test_name == "stop" || run_pdcch) test_stop(count / 4 + 10);
    if (test_name == "flush_nodes" || run_pdcch) test_flush_nodes(2);
    if (test_name == "hold" || run_pdcch) test_hold();
    if (test_name == "flush" || run_pdcch) test_flush();
    if (test_name == "kill_intake" || run_pdcch) test_kill_intake();
    if (test_name == "kill_other" || run_pdcch) test_kill_other();
    if (test_name == "reset" || run_pdcch) test_reset();
    if (test_name == "metric" || run_pdcch) test_metric(4);
    if (test_name == "uci_random" || run_uci) test_uci_random(uci_count);
    if (test_name == "uci_directed" || run_uci) test_uci_directed();
    if (test_name == "pbch" || test_name == "all") test_pbch(pbch_count);
    if (test_name == "cycles") begin
      test_cycles();
      test_uci_cycles(uci_per_bin);
      test_pbch_cycles(pbch_rounds);
    end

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
