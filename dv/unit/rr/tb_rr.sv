// Rate recovery testbench: a stand-in LLR buffer and two stand-in cores, with every channel
// memory checked against the C model's rate recovery.
module tb;
  import hps_pkg::*;

  import "DPI-C" function void rr_bank_fill(
    input int b,
    input int seed,
    input int fill
  );
  import "DPI-C" function int rr_bank_word(
    input int b,
    input int w
  );
  import "DPI-C" function int rr_expect(
    input int b,
    input int al_code,
    input int cce,
    input int a,
    input int c_init
  );
  import "DPI-C" function int rr_expect_llr(input int i);
  import "DPI-C" function int rr_cons_n_log2(
    input int k,
    input int e
  );
  import "DPI-C" function int rr_cons_mode(
    input int k,
    input int e
  );

  localparam int unsigned PhaseTimeout = 200000;
  localparam int unsigned OverheadCycles = 32;

  typedef struct {
    dec_cmd_t cmd;
    longint accept_cycle;
    bit accepted;
    bit delivered;
  } cmd_rec_t;

  typedef struct {
    longint cycle;
    logic [SlotW-1:0] slot;
  } kill_rec_t;

  // CLOCK AND RESET
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // INTERFACES
  hps_slot_if slot_bus ();
  hps_dec_cmd_if cmd_in ();
  hps_llr_rd_if rd0 ();
  hps_llr_rd_if rd1 ();
  hps_llr_rd_if rd2 ();
  hps_llr_rd_if rd3 ();
  hps_chbuf_if chbuf0 ();
  hps_chbuf_if chbuf1 ();
  hps_dec_cmd_if core_cmd0 ();
  hps_dec_cmd_if core_cmd1 ();

  // DUT
  hps_rr u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .slot_bus (slot_bus.sink),
      .cmd_in   (cmd_in.sink),
      .rd0      (rd0.master),
      .rd1      (rd1.master),
      .rd2      (rd2.master),
      .rd3      (rd3.master),
      .chbuf0   (chbuf0.writer),
      .chbuf1   (chbuf1.writer),
      .core_cmd0(core_cmd0.source),
      .core_cmd1(core_cmd1.source)
  );

  kill_t kill_drive;
  assign slot_bus.slot_start = 1'b0;
  assign slot_bus.slot_loaded = 1'b1;
  assign slot_bus.slot = '0;
  assign slot_bus.fill_bank = 1'b0;
  assign slot_bus.kill = kill_drive;

  // LLR BUFFER STAND-IN, two cycles from address to data
  logic [WordW-1:0] bank_mem[BankNum][BankWords];

  task automatic load_banks();
    for (int b = 0; b < BankNum; b++) begin
      for (int w = 0; w < BankWords; w++) bank_mem[b][w] = WordW'(rr_bank_word(b, w));
    end
  endtask

  logic [LlrReadPorts-1:0] stage_en;
  logic [LlrReadPorts-1:0] stage_bank;
  logic [LlrReadPorts-1:0][WordAddrW-1:0] stage_addr;
  logic [LlrReadPorts-1:0] read_en;
  logic [LlrReadPorts-1:0] read_bank;
  logic [LlrReadPorts-1:0][WordAddrW-1:0] read_addr;
  logic [LlrReadPorts-1:0] data_valid;
  logic [LlrReadPorts-1:0][WordW-1:0] data;

  assign read_en = {rd3.en, rd2.en, rd1.en, rd0.en};
  assign read_bank = {rd3.bank, rd2.bank, rd1.bank, rd0.bank};
  assign read_addr = {rd3.addr, rd2.addr, rd1.addr, rd0.addr};
  assign rd0.data_valid = data_valid[0];
  assign rd1.data_valid = data_valid[1];
  assign rd2.data_valid = data_valid[2];
  assign rd3.data_valid = data_valid[3];
  assign rd0.data = data[0];
  assign rd1.data = data[1];
  assign rd2.data = data[2];
  assign rd3.data = data[3];

  always @(posedge clk) begin
    stage_en   <= rst_n ? read_en : '0;
    stage_bank <= read_bank;
    stage_addr <= read_addr;
    data_valid <= stage_en;
    for (int port = 0; port < LlrReadPorts; port++) begin
      data[port] <= stage_en[port] ? bank_mem[stage_bank[port]][stage_addr[port]] : 'x;
    end
  end

  // SCOREBOARD STATE
  cmd_rec_t recs[$];
  kill_rec_t kills[$];
  int push_index;
  int accept_index;
  int errors;
  int delivered;
  int killed;
  int latency_max[NLog2Max+1];
  int cmd_gap_max;
  int spare_busy_max;
  int core_ready_percent;
  bit check_latency;
  string phase_name;

  // COMMAND DRIVER
  logic driver_clear;

  always @(posedge clk) begin
    if (driver_clear) begin
      cmd_in.valid <= 1'b0;
    end else begin
      if (cmd_in.valid && cmd_in.ready) begin
        recs[accept_index].accepted = 1'b1;
        recs[accept_index].accept_cycle = cycle;
        accept_index++;
        cmd_in.valid <= 1'b0;
      end
      if ((!cmd_in.valid || cmd_in.ready) && push_index < recs.size() && $urandom_range(
              cmd_gap_max
          ) == 0) begin
        cmd_in.valid <= 1'b1;
        cmd_in.cmd   <= recs[push_index].cmd;
        push_index++;
      end
    end
  end

  // KILL LOG
  always @(posedge clk) begin
    if (rst_n && kill_drive.valid && kill_drive.srch_en) begin
      kills.push_back('{cycle: cycle, slot: kill_drive.srch_slot});
    end
  end

  function automatic bit was_killed(input cmd_rec_t rec, input longint limit);
    foreach (kills[i]) begin
      if (kills[i].slot == rec.cmd.slot && kills[i].cycle >= rec.accept_cycle
          && kills[i].cycle < limit) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // CORE STAND-INS
  logic [NMax-1:0][LlrW-1:0] buffer[2];
  logic [NMax-1:0] written[2];
  logic [1:0] spare_free;
  int busy_left[2];
  logic [1:0] ready_roll;
  int deliver_index;

  assign chbuf0.spare_free = spare_free[0];
  assign chbuf1.spare_free = spare_free[1];
  assign core_cmd0.ready   = rst_n && ready_roll[0] && spare_free[0];
  assign core_cmd1.ready   = rst_n && ready_roll[1] && spare_free[1];

  // A fill cut by a kill leaves stale writes in the spare half, which the next
  // command of that core may not cover when its N is smaller.
  longint last_delivery[2];

  function automatic bit kill_since(input longint start);
    foreach (kills[i]) begin
      if (kills[i].cycle >= start) return 1;
    end
    return 0;
  endfunction

  task automatic check_delivery(input int core, input dec_cmd_t cmd);
    int n_size;
    int expect_index;
    expect_index = -1;
    while (deliver_index < accept_index) begin
      if (!was_killed(recs[deliver_index], cycle)) begin
        expect_index = deliver_index;
        deliver_index++;
        break;
      end
      deliver_index++;
      killed++;
    end
    if (expect_index < 0 || recs[expect_index].cmd != cmd) begin
      $display("ERROR %s: core %0d got an unexpected command (entry %0d)", phase_name, core,
               cmd.entry);
      errors++;
      return;
    end
    recs[expect_index].delivered = 1;
    n_size = rr_expect(int'(cmd.bank), int'(cmd.al), int'(cmd.cce), int'(cmd.a), int'(cmd.c_init));
    if (n_size != (1 << cmd.cons.n_log2)) begin
      $display("ERROR %s: model N %0d for a command with N %0d", phase_name, n_size,
               1 << cmd.cons.n_log2);
      errors++;
      return;
    end
    for (int position = 0; position < NMax; position++) begin
      if (position < n_size) begin
        if (!written[core][position] || buffer[core][position] != LlrW'(rr_expect_llr(
                position
            ))) begin
          $display(
              "ERROR %s: AL code %0d CCE %0d A %0d mode %0d: address %0d holds %0d (written %0d), expected %0d",
              phase_name, cmd.al, cmd.cce, cmd.a, cmd.cons.mode, position, int'($signed
              (buffer[core][position])), written[core][position], rr_expect_llr(position));
          errors++;
          return;
        end
      end else if (written[core][position] && !kill_since(last_delivery[core])) begin
        $display("ERROR %s: address %0d written beyond N %0d", phase_name, position, n_size);
        errors++;
        return;
      end
    end
    last_delivery[core] = cycle;
    begin
      int latency;
      latency = int'(cycle - recs[expect_index].accept_cycle);
      if (latency > latency_max[cmd.cons.n_log2]) latency_max[cmd.cons.n_log2] = latency;
      if (check_latency && latency > (n_size / 4) + OverheadCycles) begin
        $display("ERROR %s: %0d cycles for N %0d", phase_name, latency, n_size);
        errors++;
      end
    end
    delivered++;
  endtask

  always @(posedge clk) begin
    ready_roll[0] <= $urandom_range(99) < core_ready_percent;
    ready_roll[1] <= $urandom_range(99) < core_ready_percent;
    if (!rst_n) begin
      spare_free   <= 2'b11;
      written[0]   <= '0;
      written[1]   <= '0;
      busy_left[0] <= 0;
      busy_left[1] <= 0;
    end else begin
      if (chbuf0.wr_en) begin
        if (!spare_free[0]) begin
          $display("ERROR %s: write to core 0 while its spare is busy", phase_name);
          errors++;
        end
        for (int lane = 0; lane < LlrsPerWord; lane++) begin
          if (chbuf0.wr_mask[lane]) begin
            buffer[0][chbuf0.wr_addr[lane]]  <= chbuf0.wr_data[lane];
            written[0][chbuf0.wr_addr[lane]] <= 1'b1;
          end
        end
      end
      if (chbuf1.wr_en) begin
        if (!spare_free[1]) begin
          $display("ERROR %s: write to core 1 while its spare is busy", phase_name);
          errors++;
        end
        for (int lane = 0; lane < LlrsPerWord; lane++) begin
          if (chbuf1.wr_mask[lane]) begin
            buffer[1][chbuf1.wr_addr[lane]]  <= chbuf1.wr_data[lane];
            written[1][chbuf1.wr_addr[lane]] <= 1'b1;
          end
        end
      end

      if (core_cmd0.valid && core_cmd0.ready) begin
        check_delivery(0, core_cmd0.cmd);
        written[0] <= '0;
        spare_free[0] <= 1'b0;
        busy_left[0] <= $urandom_range(spare_busy_max);
      end else if (!spare_free[0]) begin
        if (busy_left[0] == 0) spare_free[0] <= 1'b1;
        else busy_left[0] <= busy_left[0] - 1;
      end
      if (core_cmd1.valid && core_cmd1.ready) begin
        check_delivery(1, core_cmd1.cmd);
        written[1] <= '0;
        spare_free[1] <= 1'b0;
        busy_left[1] <= $urandom_range(spare_busy_max);
      end else if (!spare_free[1]) begin
        if (busy_left[1] == 0) spare_free[1] <= 1'b1;
        else busy_left[1] <= busy_left[1] - 1;
      end
    end
  end

  // HELPERS
  int entry_next;

  task automatic add_cmd(input int slot, input int al_code, input int cce, input int a,
                         input int c_init);
    cmd_rec_t rec;
    int k;
    int e;
    rec = '{default: 0};
    rec.cmd = '0;
    k = a + CrcW;
    e = LlrPerCce << al_code;
    rec.cmd.entry = DecIdxW'(entry_next);
    rec.cmd.generation = entry_next[DecIdxW];
    rec.cmd.slot = SlotW'(slot);
    rec.cmd.bank = slot[0];
    rec.cmd.al = al_code_t'(al_code);
    rec.cmd.cce = CceW'(cce);
    rec.cmd.a = AW'(a);
    rec.cmd.c_init = CinitW'(c_init);
    rec.cmd.cons.n_log2 = NLog2W'(rr_cons_n_log2(k, e));
    rec.cmd.cons.mode = rm_mode_e'(rr_cons_mode(k, e));
    rec.cmd.cons.info = {NMax{1'b1}};  // unused by rate recovery
    entry_next++;
    recs.push_back(rec);
  endtask

  task automatic kill_slot(input int slot);
    @(posedge clk);
    kill_drive <= '{
        valid: 1'b1,
        status: StAborted,
        gen_en: 1'b0,
        gen_slot: '0,
        srch_en: 1'b1,
        srch_slot: SlotW'(slot)
    };
    @(posedge clk);
    kill_drive <= '0;
  endtask

  task automatic wait_done(input int cycles_max);
    longint start;
    start = cycle;
    while ((push_index < recs.size() || accept_index < recs.size() || u_dut.state != 0
            || cmd_in.valid) && cycle - start < cycles_max) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    // every accepted command is delivered or was killed before delivery
    foreach (recs[i]) begin
      if (!recs[i].delivered && !(recs[i].accepted && was_killed(recs[i], cycle))) begin
        $display("ERROR %s: command %0d neither delivered nor killed", phase_name, i);
        errors++;
      end
    end
  endtask

  int phases_passed;
  int phases_failed;
  int phase_errors;

  task automatic start_phase(input string name);
    phase_name   = name;
    phase_errors = errors;
    rst_n <= 1'b0;
    driver_clear <= 1'b1;
    kill_drive <= '0;
    recs = {};
    kills = {};
    push_index = 0;
    accept_index = 0;
    deliver_index = 0;
    last_delivery[0] = 0;
    last_delivery[1] = 0;
    cmd_gap_max = 0;
    spare_busy_max = 0;
    core_ready_percent = 100;
    check_latency = 1;
    repeat (2) @(posedge clk);
    driver_clear <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic end_phase();
    if (errors == phase_errors) begin
      phases_passed++;
      $display("PASS %s (%0d commands)", phase_name, recs.size());
    end else begin
      phases_failed++;
      $display("FAIL %s (%0d errors)", phase_name, errors - phase_errors);
    end
  endtask

  // PHASES
  task automatic phase_sweep();
    int sizes[$];
    start_phase("every AL and size");
    rr_bank_fill(0, 11, 0);
    rr_bank_fill(1, 12, 0);
    load_banks();
    sizes = '{12, 23, 24, 40, 57, 70, 71, 84, 85, 100, 120, 140};
    for (int code = 0; code < AlNum; code++) begin
      foreach (sizes[i]) begin
        int cce;
        if (sizes[i] + CrcW > (LlrPerCce << code)) continue;
        cce = i % 3 == 0 ? 0 :
            i % 3 == 1 ? CceNum - (1 << code) : $urandom_range(CceNum - (1 << code));
        add_cmd(500 + i % 2, code, cce, sizes[i], $urandom & 32'h7FFF_FFFF);
      end
    end
    wait_done(PhaseTimeout);
    end_phase();
  endtask

  task automatic phase_extremes();
    start_phase("saturated LLRs and repetition");
    for (int fill = 1; fill <= 4; fill++) begin
      rr_bank_fill(0, 20 + fill, fill);
      rr_bank_fill(1, 30 + fill, 3 - fill % 3);
      load_banks();
      recs = {};
      push_index = 0;
      accept_index = 0;
      deliver_index = 0;
      add_cmd(600, 4, 59, 140, 0);
      add_cmd(600, 4, 0, 12, 32'h7FFF_FFFF);
      add_cmd(601, 3, 67, 100, 32'h1234_5678);
      add_cmd(601, 0, 74, 23, 32'h0000_0001);
      add_cmd(600, 1, 73, 70, 32'h4000_0000);
      add_cmd(601, 2, 71, 140, 32'h7FFF_0000);
      wait_done(PhaseTimeout);
    end
    end_phase();
  endtask

  task automatic phase_stress(input int seed);
    int count;
    start_phase($sformatf("random seed %0d", seed));
    void'($urandom(seed));
    check_latency = 0;
    cmd_gap_max = 40;
    spare_busy_max = 300;
    core_ready_percent = 60;
    rr_bank_fill(0, seed, 0);
    rr_bank_fill(1, seed + 100, 3);
    load_banks();
    count = 60;
    for (int i = 0; i < count; i++) begin
      int code;
      int a;
      code = $urandom_range(4);
      a = 12 + $urandom_range(128);
      if (a + CrcW > (LlrPerCce << code)) a = (LlrPerCce << code) - CrcW - $urandom_range(4);
      add_cmd(700 + $urandom_range(2), code, $urandom_range(CceNum - (1 << code)), a,
              $urandom & 32'h7FFF_FFFF);
    end
    fork
      begin
        for (int i = 0; i < 6; i++) begin
          repeat ($urandom_range(1500)) @(posedge clk);
          kill_slot(700 + $urandom_range(2));
        end
      end
      wait_done(PhaseTimeout * 4);
    join
    end_phase();
  endtask

  // SEQUENCE
  int seed;
  string only;

  initial begin
    rst_n = 1'b0;
    driver_clear = 1'b1;
    kill_drive = '0;
    cycle = 0;
    errors = 0;
    delivered = 0;
    killed = 0;
    entry_next = 0;
    phases_passed = 0;
    phases_failed = 0;
    cmd_gap_max = 0;
    spare_busy_max = 0;
    core_ready_percent = 100;
    for (int n = 0; n <= NLog2Max; n++) latency_max[n] = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", only)) only = "all";
    // a name that is not one of the cases below runs them all
    if (!(only inside {"sweep", "extremes", "random"})) only = "all";

    if (only == "all" || only == "sweep") phase_sweep();
    if (only == "all" || only == "extremes") phase_extremes();
    if (only == "all" || only == "random") begin
      phase_stress(seed);
      phase_stress(seed + 1);
    end

    for (int n = NLog2Min; n <= NLog2Max; n++) begin
      if (latency_max[n] != 0) begin
        $display("N %0d: at most %0d cycles from command to hand-off", 1 << n, latency_max[n]);
      end
    end
    $display("commands delivered %0d, killed %0d", delivered, killed);
    $display("%0d passed, %0d failed", phases_passed, phases_failed);
    if (phases_failed != 0 || phases_passed == 0) begin
      $error("rate recovery testbench failed");
    end
    $finish;
  end

endmodule

bind hps_rr hps_rr_chk u_rr_chk (.*);
