// Decoder core testbench, checked path by path against the C list decoder model.
module hps_scl_tb;
  import hps_pkg::*;

  // MODEL
  import "DPI-C" function void tb_seed(input int seed);
  import "DPI-C" function int tb_case_new(
    input int id,
    input int a,
    input int e,
    input int kind,
    input int noise_milli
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
  import "DPI-C" function int tb_ref_trace(
    input int id,
    input int j
  );

  localparam int unsigned CaseSlots = 128;
  localparam int unsigned Watchdog = 4_000_000;

  typedef enum int {
    KindRandom   = 0,
    KindSmall    = 1,
    KindCodeword = 2,
    KindExtreme  = 3
  } case_kind_e;

  typedef struct {
    int id;
    int a;
    int k;
    int n_log2;
    int kind;
    int noise;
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

  // METRIC TRACE
  // The smallest full metric in front of every split, kept per entry, locates
  // the first split at which a failing decode leaves the model.
  int trace_of[int][$];
  int trace_entry;

  always @(posedge clk) begin
    if (u_dut.start) begin
      trace_entry = int'(u_dut.u_ctrl.pending.entry);
      trace_of[trace_entry] = {};
    end
    if (u_dut.u_path.leaf_valid) begin
      automatic int smallest = 65535;
      for (int path = 0; path < ListSize; path++) begin
        automatic int full = int'(u_dut.base) + int'(u_dut.metric[path]);
        if (!u_dut.failed[path] && full < smallest) smallest = full;
      end
      trace_of[trace_entry].push_back(smallest);
    end
  end

  // SCOREBOARD STATE
  case_t cases[CaseSlots];
  int expected[$];  // ids in the order their results must appear
  int passed = 0;
  int failed = 0;
  int per_n[10];
  int last_cycles[CaseSlots];
  int ready_mode = 0;  // 0 random, 1 always, 2 never
  int seed = 1;
  string test_name;

  task automatic fail(input string message);
    $display("ERROR: %s (seed %0d)", message, seed);
    failed++;
  endtask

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

  // With at_once set the first write is driven in the current cycle, which
  // is the first cycle after a reset.
  task automatic fill_buffer(input int id, input int n_log2, input logic at_once = 1'b0);
    int   size = 1 << n_log2;
    int   position = 0;
    logic first = at_once;
    if (!at_once) begin
      while (!chbuf.spare_free) @(negedge clk);
    end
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

  task automatic offer(input case_t one);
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
    cmd.cmd   = word;
    cmd.valid = 1'b1;
    while (!cmd.ready) @(negedge clk);
    expected.push_back(one.id);
    @(negedge clk);
    cmd.valid = 1'b0;
    cmd.cmd   = '0;
  endtask

  // Makes a case of random size and kind. E is drawn near K often enough
  // to reach N = 64.
  function automatic case_t make_case(input int id, input int kind, input int a_fixed,
                                      input int e_fixed);
    case_t one;
    int n_log2;
    do begin
      int a = (a_fixed > 0) ? a_fixed : $urandom_range(AMin, AMax);
      int k = a + CrcW;
      int e;
      if (e_fixed > 0) e = e_fixed;
      else if ($urandom_range(0, 3) == 0) e = LlrPerCce << $urandom_range(0, 4);
      else if ($urandom_range(0, 2) == 0) e = $urandom_range(k, k + 40);
      else e = $urandom_range(k, EMax);
      one.noise = $urandom_range(0, 6000);
      n_log2 = (e >= k) ? tb_case_new(id, a, e, kind, one.noise) : -1;
      one.a = a;
    end while (n_log2 < 0);
    one.id = id;
    one.k = one.a + CrcW;
    one.n_log2 = n_log2;
    one.kind = kind;
    one.slot = SlotW'($urandom_range(0, 1000));
    one.generation = 1'($urandom_range(0, 1));
    return one;
  endfunction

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

  task automatic check_result(input core_result_t got);
    int id;
    int mismatches;
    case_t one;
    int trace[$];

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
    if (one.kind == KindCodeword && one.noise == 0 && !sent_on_list(id, one, got)) begin
      $display("  noiseless codeword not on the list");
      mismatches++;
    end
    if (got.cycles == '0) begin
      $display("  zero decode cycles");
      mismatches++;
    end

    if (mismatches != 0) begin
      trace = trace_of[id];
      for (int j = 0; j < trace.size(); j++) begin
        if (trace[j] != tb_ref_trace(id, j)) begin
          $display(
              "  first split that differs: information bit %0d, smallest metric %0d, model %0d", j,
              trace[j], tb_ref_trace(id, j));
          break;
        end
      end
      fail($sformatf(
           "decode %0d differs from the model: A %0d K %0d N %0d kind %0d noise %0d",
           id,
           one.a,
           one.k,
           1 << one.n_log2,
           one.kind,
           one.noise
           ));
    end else begin
      passed++;
    end
    last_cycles[id%CaseSlots] = int'(got.cycles);
    per_n[one.n_log2]++;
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

  task automatic test_random(input int count);
    for (int index = 0; index < count; index++) begin
      int kind = $urandom_range(0, 3);
      run_case(make_case(index % CaseSlots, kind, 0, 0));
    end
    wait_results();
  endtask

  // Three decodes finish while the result register is held: the first is
  // latched, the second waits at its end and the third waits as pending.
  // The second is then flushed while it waits, and the third must take its
  // place behind the first.
  task automatic test_hold();
    case_t held[3];
    ready_mode = 2;
    for (int index = 0; index < 3; index++) begin
      held[index] = make_case(30 + index, KindCodeword, 0, LlrPerCce * 4);
      held[index].slot = SlotW'(800 + index);
      run_case(held[index]);
    end
    repeat (6000) @(negedge clk);
    if (!result.valid || expected.size() != 3) begin
      fail($sformatf("hold: result register empty or released (%0d outstanding)", expected.size()));
    end
    if (!u_dut.u_ctrl.active_held || !u_dut.u_ctrl.pending_valid) begin
      fail("hold: second decode not waiting at its end behind a pending third");
    end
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
    victim = make_case(40, KindRandom, AMax, LlrPerCce * 4);
    run_case(victim);
    repeat (300) @(negedge clk);
    rst_n = 1'b0;
    drive_idle();
    repeat (3) @(negedge clk);
    expected.delete();
    after = make_case(41, KindCodeword, 0, 0);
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

    victim = make_case(10, KindRandom, AMax, LlrPerCce * 4);
    victim.slot = 16'd700;
    run_case(victim);
    repeat (200) @(negedge clk);
    void'(expected.pop_back());
    kill_slot(victim.slot);
    repeat (4) @(negedge clk);
    if (!chbuf.spare_free) begin
      fail("buffer not released after flush");
    end
    after = make_case(11, KindCodeword, AMax, LlrPerCce * 4);
    after.slot = 16'd701;
    run_case(after);

    waiting = make_case(12, KindRandom, 60, LlrPerCce * 2);
    waiting.slot = 16'd702;
    run_case(waiting);
    void'(expected.pop_back());
    kill_slot(waiting.slot);
    kill_slot(16'd999);
    wait_results();

    after = make_case(13, KindCodeword, 0, 0);
    after.slot = 16'd703;
    run_case(after);
    wait_results();
  endtask

  // Decode cycles at N = 512 for K = 36, 81 and 164, at AL 4 (puncturing)
  // and AL 8 and 16 (repetition)
  task automatic test_cycles();
    int a_list[3] = '{12, 57, 140};
    ready_mode = 1;
    for (int al_code = 2; al_code <= 4; al_code++) begin
      for (int index = 0; index < 3; index++) begin
        case_t one;
        int id = 20 + 3 * (al_code - 2) + index;
        one = make_case(id, KindCodeword, a_list[index], LlrPerCce << al_code);
        run_case(one);
        wait_results();
        $display("decode cycles N = %0d K = %0d AL %0d: %0d", 1 << one.n_log2, one.k, 1 << al_code,
                 last_cycles[id%CaseSlots]);
      end
    end
    ready_mode = 0;
  endtask

  // MAIN
  initial begin
    automatic int count = 200;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cases=%d", count));
    if (!$value$plusargs("test=%s", test_name)) test_name = "all";
    process::self().srandom(seed);
    tb_seed(seed);
    drive_idle();
    result.ready = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    if (test_name == "random" || test_name == "all") test_random(count);
    if (test_name == "hold" || test_name == "all") test_hold();
    if (test_name == "flush" || test_name == "all") test_flush();
    if (test_name == "reset" || test_name == "all") test_reset();
    if (test_name == "cycles" || test_name == "all") test_cycles();

    $display("decodes per N: 64:%0d 128:%0d 256:%0d 512:%0d", per_n[6], per_n[7], per_n[8],
             per_n[9]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("hps_scl_tb: %0d failures", failed);
    $finish;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    $error("watchdog: test did not finish");
    $finish;
  end

endmodule
