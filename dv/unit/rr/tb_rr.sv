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
  import "DPI-C" function int rr_bch_expect(
    input int b,
    input int w,
    input int cell_id,
    input int nu
  );
  import "DPI-C" function int rr_expect_llr(input int i);
  import "DPI-C" function void rr_bank_invalidate(
    input int b,
    input int w
  );
  import "DPI-C" function int rr_bank_valid(
    input int b,
    input int w
  );
  import "DPI-C" function int rr_expect_missing(
    input int b,
    input int first,
    input int count
  );
  import "DPI-C" function int rr_cons_n_log2(
    input int k,
    input int e
  );
  import "DPI-C" function int rr_cons_mode(
    input int k,
    input int e
  );

  import "DPI-C" function int rr_uci_sizes(
    input int a,
    input int e,
    input int w
  );
  import "DPI-C" function int rr_uci_blocks();
  import "DPI-C" function int rr_uci_e_r();
  import "DPI-C" function int rr_uci_n_log2();
  import "DPI-C" function int rr_uci_mode();
  import "DPI-C" function int rr_uci_long_crc();
  import "DPI-C" function int rr_uci_expect(
    input int b,
    input int block,
    input int c_init
  );

  localparam int unsigned PhaseTimeout = 200000;
  localparam int unsigned OverheadCycles = 32;

  typedef struct {
    dec_cmd_t cmd;
    int job_a;  // UCI job sizes, for the model
    int job_e;
    int job_w;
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
  hps_missing_if missing_out ();

  // DUT
  hps_rr u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot_bus   (slot_bus.sink),
      .cmd_in     (cmd_in.sink),
      .rd0        (rd0.master),
      .rd1        (rd1.master),
      .rd2        (rd2.master),
      .rd3        (rd3.master),
      .chbuf0     (chbuf0.writer),
      .chbuf1     (chbuf1.writer),
      .core_cmd0  (core_cmd0.source),
      .core_cmd1  (core_cmd1.source),
      .missing_out(missing_out.source)
  );

  kill_t kill_drive;
  assign slot_bus.slot_start = 1'b0;
  assign slot_bus.slot_loaded = 1'b1;
  assign slot_bus.slot = '0;
  assign slot_bus.fill_bank = 1'b0;
  assign slot_bus.kill = kill_drive;

  // LLR BUFFER STAND-IN, two cycles from address to data
  // A word whose valid bit is clear reads as zero LLRs, as in the buffer.
  logic [WordW-1:0] bank_mem[BankNum][BankWords];
  logic bank_valid[BankNum][BankWords];

  task automatic load_banks();
    for (int b = 0; b < BankNum; b++) begin
      for (int w = 0; w < BankWords; w++) begin
        bank_mem[b][w]   = WordW'(rr_bank_word(b, w));
        bank_valid[b][w] = rr_bank_valid(b, w) != 0;
      end
    end
  endtask

  logic [LlrReadPorts-1:0] stage_en;
  logic [LlrReadPorts-1:0] stage_bank;
  logic [LlrReadPorts-1:0][WordAddrW-1:0] stage_addr;
  logic [LlrReadPorts-1:0] read_en;
  logic [LlrReadPorts-1:0] read_bank;
  logic [LlrReadPorts-1:0][WordAddrW-1:0] read_addr;
  logic [LlrReadPorts-1:0] data_valid;
  logic [LlrReadPorts-1:0] word_valid;
  logic [LlrReadPorts-1:0][WordW-1:0] data;

  assign read_en = {rd3.en, rd2.en, rd1.en, rd0.en};
  assign read_bank = {rd3.bank, rd2.bank, rd1.bank, rd0.bank};
  assign read_addr = {rd3.addr, rd2.addr, rd1.addr, rd0.addr};
  assign rd0.data_valid = data_valid[0];
  assign rd1.data_valid = data_valid[1];
  assign rd2.data_valid = data_valid[2];
  assign rd3.data_valid = data_valid[3];
  assign rd0.word_valid = word_valid[0];
  assign rd1.word_valid = word_valid[1];
  assign rd2.word_valid = word_valid[2];
  assign rd3.word_valid = word_valid[3];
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
      word_valid[port] <= stage_en[port] ? bank_valid[stage_bank[port]][stage_addr[port]] : 1'bx;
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
  int pbch_latency_max;
  int pbch_seen;
  int cmd_gap_max;
  int spare_busy_max;
  int core_ready_percent;
  bit check_latency;
  bit print_cycles;
  int mode_seen[3];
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
  // Each channel memory follows the write contract of hps_chbuf_if: a clear
  // zeroes the spare half, a plain write overwrites, and an accumulate write
  // adds with saturation to -127..+127, earlier cycles first and then ports 0
  // to 3 of the cycle in turn.
  logic [NMax-1:0][LlrW-1:0] buffer[2];
  logic [NMax-1:0] written[2];
  longint cleared_at[2];
  logic [1:0] spare_free;
  int busy_left[2];
  logic [1:0] ready_roll;
  int deliver_index;

  assign chbuf0.spare_free = spare_free[0];
  assign chbuf1.spare_free = spare_free[1];
  assign core_cmd0.ready   = rst_n && ready_roll[0] && spare_free[0];
  assign core_cmd1.ready   = rst_n && ready_roll[1] && spare_free[1];

  logic [1:0] mem_clear;
  logic [1:0] mem_wr_en;
  logic [1:0] mem_accumulate;
  logic [1:0][LlrReadPorts-1:0] mem_mask;
  logic [1:0][LlrReadPorts-1:0][NAddrW-1:0] mem_addr;
  logic [1:0][LlrReadPorts-1:0][LlrW-1:0] mem_data;

  assign mem_clear = {chbuf1.clear, chbuf0.clear};
  assign mem_wr_en = {chbuf1.wr_en, chbuf0.wr_en};
  assign mem_accumulate = {chbuf1.wr_accumulate, chbuf0.wr_accumulate};
  assign mem_mask = {chbuf1.wr_mask, chbuf0.wr_mask};
  assign mem_addr = {chbuf1.wr_addr, chbuf0.wr_addr};
  assign mem_data = {chbuf1.wr_data, chbuf0.wr_data};

  function automatic logic [LlrW-1:0] saturate_add(input logic [LlrW-1:0] value,
                                                   input logic [LlrW-1:0] delta);
    int total;
    total = int'($signed(value)) + int'($signed(delta));
    if (total > 127) total = 127;
    if (total < -127) total = -127;
    return LlrW'(total);
  endfunction

  task automatic memory_cycle(input int core);
    if (mem_clear[core]) begin
      if (mem_wr_en[core]) begin
        $display("ERROR %s: clear and write to core %0d in one cycle", phase_name, core);
        errors++;
      end
      buffer[core] = '0;
      written[core] = '0;
      cleared_at[core] = cycle;
    end else if (mem_wr_en[core]) begin
      if (!spare_free[core]) begin
        $display("ERROR %s: write to core %0d while its spare is busy", phase_name, core);
        errors++;
      end
      for (int port = 0; port < LlrReadPorts; port++) begin
        if (!mem_mask[core][port]) continue;
        if (!mem_accumulate[core]) begin
          for (int other = 0; other < port; other++) begin
            if (mem_mask[core][other] && mem_addr[core][other] == mem_addr[core][port]) begin
              $display("ERROR %s: plain write names position %0d on two ports", phase_name,
                       mem_addr[core][port]);
              errors++;
            end
          end
          buffer[core][mem_addr[core][port]] = mem_data[core][port];
        end else begin
          buffer[core][mem_addr[core][port]] =
              saturate_add(buffer[core][mem_addr[core][port]], mem_data[core][port]);
        end
        written[core][mem_addr[core][port]] = 1'b1;
      end
    end
  endtask

  // A fill cut by a kill leaves stale writes in the spare half, which the next
  // command of that core may not cover when its N is smaller.
  longint last_delivery[2];

  function automatic bit kill_since(input longint start);
    foreach (kills[i]) begin
      if (kills[i].cycle >= start) return 1;
    end
    return 0;
  endfunction

  function automatic string mode_name(input int mode);
    return mode == 0 ? "repetition" : mode == 1 ? "puncturing" : "shortening";
  endfunction

  task automatic check_delivery(input int core, input dec_cmd_t cmd);
    int n_size;
    int expect_index;
    int latency;
    int bound;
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
    if (cmd.kind == KindUci) begin
      void'(rr_uci_sizes(recs[expect_index].job_a, recs[expect_index].job_e,
                         recs[expect_index].job_w));
      n_size = rr_uci_expect(int'(cmd.bank), int'(cmd.uci.block), int'(cmd.c_init));
      if (cleared_at[core] < recs[expect_index].accept_cycle) begin
        $display("ERROR %s: UCI block handed over without a clear", phase_name);
        errors++;
        return;
      end
    end else if (cmd.kind == KindPbch) begin
      n_size = rr_bch_expect(int'(cmd.bank), int'(cmd.uci.llr_start) / LlrsPerWord,
                             int'(cmd.c_init), int'(cmd.nu));
    end else begin
      n_size = rr_expect(int'(cmd.bank), int'(cmd.al), int'(cmd.cce), int'(cmd.a),
                         int'(cmd.c_init));
    end
    if (n_size != (1 << cmd.cons.n_log2)) begin
      $display("ERROR %s: model N %0d for a command with N %0d", phase_name, n_size,
               1 << cmd.cons.n_log2);
      errors++;
      return;
    end
    for (int position = 0; position < NMax; position++) begin
      if (position < n_size) begin
        if ((cmd.kind != KindUci && !written[core][position])
            || buffer[core][position] != LlrW'(rr_expect_llr(position))) begin
          if (cmd.kind == KindUci) begin
            $display(
                "ERROR %s: UCI A %0d E %0d W %0d block %0d mode %0d: address %0d holds %0d, expected %0d",
                phase_name, recs[expect_index].job_a, recs[expect_index].job_e,
                recs[expect_index].job_w, cmd.uci.block, cmd.cons.mode, position,
                int'($signed(buffer[core][position])), rr_expect_llr(position));
          end else if (cmd.kind == KindPbch) begin
            $display(
                "ERROR %s: PBCH W %0d cell %0d nu %0d: address %0d holds %0d (written %0d), expected %0d",
                phase_name, cmd.uci.llr_start / LlrsPerWord, cmd.c_init, cmd.nu, position,
                int'($signed(buffer[core][position])), written[core][position],
                rr_expect_llr(position));
          end else begin
            $display(
                "ERROR %s: AL code %0d CCE %0d A %0d mode %0d: address %0d holds %0d (written %0d), expected %0d",
                phase_name, cmd.al, cmd.cce, cmd.a, cmd.cons.mode, position, int'($signed
                (buffer[core][position])), written[core][position], rr_expect_llr(position));
          end
          errors++;
          return;
        end
      end else if (written[core][position]
                   && (cmd.kind == KindUci || !kill_since(last_delivery[core]))) begin
        $display("ERROR %s: address %0d written beyond N %0d", phase_name, position, n_size);
        errors++;
        return;
      end
    end
    last_delivery[core] = cycle;
    latency = int'(cycle - recs[expect_index].accept_cycle);
    if (cmd.kind == KindUci) begin
      mode_seen[cmd.cons.mode]++;
      bound = (int'(cmd.uci.e) + 3) / 4 + n_size / 4 + OverheadCycles;
      if (print_cycles) begin
        $display("UCI A %0d E %0d block %0d: E_r %0d N %0d %s, %0d cycles",
                 recs[expect_index].job_a, recs[expect_index].job_e, cmd.uci.block, cmd.uci.e,
                 n_size, mode_name(cmd.cons.mode), latency);
      end
    end else if (cmd.kind == KindPbch) begin
      pbch_seen++;
      if (check_latency && latency > pbch_latency_max) pbch_latency_max = latency;
      bound = n_size / 4 + OverheadCycles;
    end else begin
      if (latency > latency_max[cmd.cons.n_log2]) latency_max[cmd.cons.n_log2] = latency;
      bound = n_size / 4 + OverheadCycles;
    end
    if (check_latency && latency > bound) begin
      $display("ERROR %s: %0d cycles for N %0d", phase_name, latency, n_size);
      errors++;
    end
    delivered++;
  endtask

  always @(posedge clk) begin
    ready_roll[0] <= $urandom_range(99) < core_ready_percent;
    ready_roll[1] <= $urandom_range(99) < core_ready_percent;
    if (!rst_n) begin
      spare_free   <= 2'b11;
      written[0]   = '0;
      written[1]   = '0;
      busy_left[0] <= 0;
      busy_left[1] <= 0;
    end else begin
      if ((mem_clear[0] || mem_clear[1]) && (mem_wr_en[0] || mem_wr_en[1])) begin
        $display("ERROR %s: clear in a cycle with a write", phase_name);
        errors++;
      end
      memory_cycle(0);
      memory_cycle(1);

      if (core_cmd0.valid && core_cmd0.ready) begin
        check_delivery(0, core_cmd0.cmd);
        written[0] = '0;
        spare_free[0] <= 1'b0;
        busy_left[0] <= $urandom_range(spare_busy_max);
      end else if (!spare_free[0]) begin
        if (busy_left[0] == 0) spare_free[0] <= 1'b1;
        else busy_left[0] <= busy_left[0] - 1;
      end
      if (core_cmd1.valid && core_cmd1.ready) begin
        check_delivery(1, core_cmd1.cmd);
        written[1] = '0;
        spare_free[1] <= 1'b0;
        busy_left[1] <= $urandom_range(spare_busy_max);
      end else if (!spare_free[1]) begin
        if (busy_left[1] == 0) spare_free[1] <= 1'b1;
        else busy_left[1] <= busy_left[1] - 1;
      end
    end
  end

  // LLRS MISSING FLAG
  // Every hand-off expects, one cycle later, the flag of the command's whole
  // LLR range from the reference.
  typedef struct {
    logic [DecIdxW-1:0] entry;
    bit missing;
  } flag_rec_t;

  flag_rec_t flags_due[$];
  int flags_set;
  int flags_clear;

  function automatic bit expect_missing(input dec_cmd_t cmd);
    if (cmd.kind == KindUci) begin
      return rr_expect_missing(int'(cmd.bank), int'(cmd.uci.llr_start), int'(cmd.uci.e)) != 0;
    end
    if (cmd.kind == KindPbch) begin
      return rr_expect_missing(int'(cmd.bank), int'(cmd.uci.llr_start), PbchE) != 0;
    end
    return rr_expect_missing(int'(cmd.bank), LlrPerCce * int'(cmd.cce), int'(e_of_al(cmd.al)))
        != 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      flags_due = {};
    end else begin
      if (missing_out.valid) begin
        if (flags_due.size() == 0) begin
          $display("ERROR %s: missing flag without a hand-off", phase_name);
          errors++;
        end else begin
          if (missing_out.entry != flags_due[0].entry
              || missing_out.missing != flags_due[0].missing) begin
            $display("ERROR %s: missing flag %0b of entry %0d, expected %0b of entry %0d",
                     phase_name, missing_out.missing, missing_out.entry, flags_due[0].missing,
                     flags_due[0].entry);
            errors++;
          end
          if (flags_due[0].missing) flags_set++;
          else flags_clear++;
          void'(flags_due.pop_front());
        end
      end
      if (core_cmd0.valid && core_cmd0.ready) begin
        flags_due.push_back('{entry: core_cmd0.cmd.entry, missing: expect_missing(core_cmd0.cmd)});
      end
      if (core_cmd1.valid && core_cmd1.ready) begin
        flags_due.push_back('{entry: core_cmd1.cmd.entry, missing: expect_missing(core_cmd1.cmd)});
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

  // A PBCH hypothesis carries a random CCE, which rate recovery must ignore.
  task automatic add_pbch(input int slot, input int w, input int cell_id, input int nu);
    cmd_rec_t rec;
    rec = '{default: 0};
    rec.cmd = '0;
    rec.cmd.entry = DecIdxW'(entry_next);
    rec.cmd.generation = entry_next[DecIdxW];
    rec.cmd.slot = SlotW'(slot);
    rec.cmd.bank = slot[0];
    rec.cmd.kind = KindPbch;
    rec.cmd.nu = PbchNuW'(nu);
    rec.cmd.al = al_code_t'(PbchAlCode);
    rec.cmd.cce = CceW'($urandom_range(CceNum - 1));
    rec.cmd.a = AW'(PbchA);
    rec.cmd.c_init = CinitW'(cell_id);
    rec.cmd.uci.e = UciEW'(PbchE);
    rec.cmd.uci.llr_start = BankLlrW'(LlrsPerWord * w);
    rec.cmd.cons.n_log2 = NLog2W'(rr_cons_n_log2(PbchK, PbchE));
    rec.cmd.cons.mode = rm_mode_e'(rr_cons_mode(PbchK, PbchE));
    rec.cmd.cons.info = {NMax{1'b1}};  // unused by rate recovery
    entry_next++;
    recs.push_back(rec);
  endtask

  task automatic add_random_pbch(input int slot);
    add_pbch(slot, $urandom_range(BankWords - PbchWords), $urandom_range(PbchCellMax),
             $urandom_range(PbchNuNum - 1));
  endtask

  // Adds the commands of a UCI job, one a block; returns 0 when the model
  // finds the job invalid.
  function automatic bit add_uci_job(input int slot, input int a, input int e, input int w,
                                     input int c_init);
    int blocks;
    if (rr_uci_sizes(a, e, w) != 0) return 0;
    blocks = rr_uci_blocks();
    for (int block = 0; block < blocks; block++) begin
      cmd_rec_t rec;
      rec = '{default: 0};
      rec.cmd = '0;
      rec.job_a = a;
      rec.job_e = e;
      rec.job_w = w;
      rec.cmd.entry = DecIdxW'(entry_next);
      rec.cmd.generation = entry_next[DecIdxW];
      rec.cmd.slot = SlotW'(slot);
      rec.cmd.bank = slot[0];
      rec.cmd.kind = KindUci;
      rec.cmd.c_init = CinitW'(c_init);
      rec.cmd.uci.block = 1'(block);
      rec.cmd.uci.long_crc = 1'(rr_uci_long_crc());
      rec.cmd.uci.e = UciEW'(rr_uci_e_r());
      rec.cmd.uci.llr_start = BankLlrW'(4 * w + block * rr_uci_e_r());
      rec.cmd.cons.n_log2 = NLog2W'(rr_uci_n_log2());
      rec.cmd.cons.mode = rm_mode_e'(rr_uci_mode());
      rec.cmd.cons.info = {NMax{1'b1}};  // unused by rate recovery
      entry_next++;
      recs.push_back(rec);
    end
    return 1;
  endfunction

  // A random valid UCI job over the whole range of A and E
  task automatic add_random_uci(input int slot);
    int a;
    int e;
    int w;
    do begin
      a = UciAMin + $urandom_range(UciAMax - UciAMin);
      e = 2 * (UciEMin / 2 + $urandom_range((UciEMax - UciEMin) / 2));
      w = $urandom_range((BankLlrs - e) / 4);
    end while (!add_uci_job(slot, a, e, w, $urandom & 32'h7FFF_FFFF));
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
    print_cycles = 0;
    repeat (2) @(posedge clk);
    driver_clear <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic end_phase();
    if (flags_due.size() != 0) begin
      $display("ERROR %s: %0d hand-offs without a missing flag", phase_name, flags_due.size());
      errors++;
    end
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

  task automatic must_add(input int slot, input int a, input int e, input int w, input int c_init);
    if (!add_uci_job(slot, a, e, w, c_init)) begin
      $display("ERROR %s: the model finds UCI A %0d E %0d W %0d invalid", phase_name, a, e, w);
      errors++;
    end
  endtask

  task automatic phase_uci_cases();
    start_phase("UCI cases");
    rr_bank_fill(0, 41, 0);
    rr_bank_fill(1, 42, 0);
    load_banks();
    must_add(800, 12, 36, 5, 32'h0123_4567);  // f6 and f8 land on y1 one cycle apart
    must_add(801, 12, 36, (BankLlrs - 36) / 4, 32'h7FFF_FFFF);  // ends at the bank's last LLR
    must_add(800, 400, 1090, 17, 32'h5A5A_5A5A);  // E/2 odd, block 1 starts inside a word
    must_add(801, 400, 1090, (BankLlrs - 1092) / 4, 32'h0000_0001);
    must_add(800, 400, 1092, 21, 32'h0000_0002);  // block 1 at offset 2
    must_add(801, 400, 1094, 22, 32'h0000_0003);  // block 1 at offset 3
    must_add(800, 1706, 8192, 0, 32'h1357_9BDF);  // two blocks over the whole bank
    must_add(801, 12, 8192, 0, 32'h2468_ACE0);  // most repetition
    must_add(800, 359, 8192, 0, 32'h3000_0003);  // E_r 8,192 at N 1,024
    must_add(801, 426, 1000, 100, 32'h0F0F_0F0F);  // puncturing and shortening at N 1,024
    must_add(800, 427, 1000, 101, 32'h7070_7070);
    must_add(801, 359, 1088, 3, 32'h1111_1111);  // segmentation boundaries
    must_add(800, 360, 1088, 4, 32'h2222_2222);
    must_add(801, 360, 1086, 6, 32'h3333_3333);
    must_add(800, 1012, 1086, 7, 32'h4444_4444);
    must_add(801, 1013, 2100, 9, 32'h5555_5555);
    must_add(800, 13, 208, 11, 32'h6666_6666);
    must_add(801, 19, 64, 13, 32'h0000_0000);
    must_add(800, 12, 22, 2042, 32'h7777_7777);
    must_add(801, 1706, 3414, 1194, 32'h0BAD_CAFE);  // least E of the largest A
    add_cmd(800, 4, 59, 140, 32'h0000_00FF);  // PDCCH between UCI blocks
    must_add(800, 500, 2000, (BankLlrs - 2000) / 4, 32'h0000_F00D);
    add_cmd(801, 0, 0, 12, 32'h0000_0ABC);
    for (int i = 0; i < 24; i++) add_random_uci(800 + i % 2);
    wait_done(PhaseTimeout * 4);
    end_phase();
  endtask

  task automatic phase_uci_saturation();
    start_phase("UCI saturated LLRs");
    for (int fill = 1; fill <= 4; fill++) begin
      rr_bank_fill(0, 50 + fill, fill);
      rr_bank_fill(1, 60 + fill, 3 - fill % 3);
      load_banks();
      recs = {};
      push_index = 0;
      accept_index = 0;
      deliver_index = 0;
      must_add(810, 12, 8192, 0, 32'h7FFF_FFFF);
      must_add(811, 12, 8192, 0, 32'h0000_0000);
      must_add(810, 12, 36, 100, 32'h1234_5678);
      must_add(811, 200, 4000, 1000, 32'h4000_0000);
      must_add(810, 1500, 8000, 48, 32'h0000_0001);
      wait_done(PhaseTimeout * 4);
    end
    end_phase();
  endtask

  // Cycles from the accepted command to the hand-off, with free cores
  task automatic phase_uci_cycles();
    start_phase("UCI cycles");
    print_cycles = 1;
    rr_bank_fill(0, 71, 0);
    rr_bank_fill(1, 72, 0);
    load_banks();
    must_add(820, 12, 8192, 0, 32'h0000_1234);
    must_add(820, 359, 8192, 0, 32'h0000_1234);
    must_add(820, 1706, 8192, 0, 32'h0000_1234);
    must_add(820, 12, 36, 0, 32'h0000_1234);
    must_add(820, 426, 1000, 0, 32'h0000_1234);
    must_add(820, 427, 1000, 0, 32'h0000_1234);
    must_add(820, 300, 600, 0, 32'h0000_1234);
    wait_done(PhaseTimeout);
    end_phase();
  endtask

  task automatic phase_mixed(input int seed);
    int count;
    start_phase($sformatf("UCI and PDCCH random seed %0d", seed));
    void'($urandom(seed));
    check_latency = 0;
    cmd_gap_max = 40;
    spare_busy_max = 300;
    core_ready_percent = 60;
    rr_bank_fill(0, seed + 200, 0);
    rr_bank_fill(1, seed + 300, 3);
    for (int word = 0; word < 8; word++) rr_bank_invalidate(word % 2, $urandom_range(BankWords - 1));
    load_banks();
    count = 40;
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(2) == 0) begin
        int code;
        int a;
        code = $urandom_range(4);
        a = 12 + $urandom_range(128);
        if (a + CrcW > (LlrPerCce << code)) a = (LlrPerCce << code) - CrcW - $urandom_range(4);
        add_cmd(900 + $urandom_range(2), code, $urandom_range(CceNum - (1 << code)), a,
                $urandom & 32'h7FFF_FFFF);
      end else begin
        add_random_uci(900 + $urandom_range(2));
      end
    end
    fork
      begin
        for (int i = 0; i < 6; i++) begin
          repeat ($urandom_range(6000)) @(posedge clk);
          kill_slot(900 + $urandom_range(2));
        end
      end
      wait_done(PhaseTimeout * 8);
    join
    end_phase();
  endtask

  // Every nu at cells 0, 1,007 and random and at W 0, 1,832 and random, back
  // to back with PDCCH candidates and UCI blocks between them.
  task automatic phase_pbch_cases();
    int cells[3];
    int words[3];
    start_phase("PBCH cases");
    rr_bank_fill(0, 91, 0);
    rr_bank_fill(1, 92, 0);
    load_banks();
    for (int nu = 0; nu < PbchNuNum; nu++) begin
      cells = '{0, PbchCellMax, $urandom_range(PbchCellMax)};
      words = '{0, BankWords - PbchWords, $urandom_range(BankWords - PbchWords)};
      foreach (cells[c]) begin
        foreach (words[w]) begin
          add_pbch(840 + (c + w) % 2, words[w], cells[c], nu);
        end
      end
      add_cmd(840 + nu % 2, 3, $urandom_range(CceNum - 8), 32, $urandom & 32'h7FFF_FFFF);
      add_random_uci(841 - nu % 2);
    end
    wait_done(PhaseTimeout * 4);
    end_phase();
  endtask

  task automatic phase_pbch_saturation();
    start_phase("PBCH saturated LLRs");
    for (int fill = 1; fill <= 4; fill++) begin
      rr_bank_fill(0, 95 + fill, fill);
      rr_bank_fill(1, 99 + fill, 3 - fill % 3);
      load_banks();
      recs = {};
      push_index = 0;
      accept_index = 0;
      deliver_index = 0;
      for (int nu = 0; nu < PbchNuNum; nu++) begin
        add_pbch(850 + nu % 2, nu * 37, nu == 0 ? 0 : nu * 143, nu);
      end
      add_pbch(851, BankWords - PbchWords, PbchCellMax, PbchNuNum - 1);
      wait_done(PhaseTimeout);
    end
    end_phase();
  endtask

  // PBCH, PDCCH and UCI commands in random order, with backpressure, busy
  // spares, kills of random slots and random words not valid
  task automatic phase_pbch_mixed(input int seed);
    start_phase($sformatf("PBCH, PDCCH and UCI random seed %0d", seed));
    void'($urandom(seed));
    check_latency = 0;
    cmd_gap_max = 40;
    spare_busy_max = 300;
    core_ready_percent = 60;
    rr_bank_fill(0, seed + 400, 0);
    rr_bank_fill(1, seed + 500, 3);
    for (int word = 0; word < 8; word++) rr_bank_invalidate(word % 2, $urandom_range(BankWords - 1));
    load_banks();
    for (int i = 0; i < 48; i++) begin
      case ($urandom_range(3))
        0: begin
          int code;
          int a;
          code = $urandom_range(4);
          a = 12 + $urandom_range(128);
          if (a + CrcW > (LlrPerCce << code)) a = (LlrPerCce << code) - CrcW - $urandom_range(4);
          add_cmd(860 + $urandom_range(2), code, $urandom_range(CceNum - (1 << code)), a,
                  $urandom & 32'h7FFF_FFFF);
        end
        1: add_random_uci(860 + $urandom_range(2));
        default: add_random_pbch(860 + $urandom_range(2));
      endcase
    end
    fork
      begin
        for (int i = 0; i < 6; i++) begin
          repeat ($urandom_range(4000)) @(posedge clk);
          kill_slot(860 + $urandom_range(2));
        end
      end
      wait_done(PhaseTimeout * 8);
    join
    end_phase();
  endtask

  // A word not valid at the first, last or a middle word of a UCI block or a
  // PDCCH candidate sets the flag of that command alone. Word 153 of bank 0
  // ends block 0 and starts block 1 of one job.
  task automatic phase_missing();
    int set_before;
    int clear_before;
    start_phase("missing words");
    set_before = flags_set;
    clear_before = flags_clear;
    rr_bank_fill(0, 81, 0);
    rr_bank_fill(1, 82, 0);
    rr_bank_invalidate(1, 10);
    rr_bank_invalidate(1, 931);
    rr_bank_invalidate(1, 1200);
    rr_bank_invalidate(0, 153);
    rr_bank_invalidate(0, 600);
    rr_bank_invalidate(0, 850);
    rr_bank_invalidate(0, 1080);
    rr_bank_invalidate(0, 1565);
    rr_bank_invalidate(0, 1800);
    load_banks();
    must_add(831, 200, 1728, 10, 32'h0000_0101);  // first word
    must_add(831, 200, 1728, 500, 32'h0000_0102);  // last word, 931
    must_add(831, 200, 1728, 1000, 32'h0000_0103);  // middle word
    must_add(831, 200, 1728, 1500, 32'h0000_0104);  // all valid
    must_add(830, 400, 1090, 17, 32'h0000_0105);  // both blocks
    must_add(830, 400, 1092, 400, 32'h0000_0106);  // block 1 alone
    must_add(830, 400, 1092, 800, 32'h0000_0107);  // block 0 alone
    add_cmd(830, 2, 40, 57, 32'h0000_0108);  // first word, 1080
    add_cmd(830, 3, 50, 100, 32'h0000_0109);  // last word of the second copy, 1565
    add_cmd(830, 4, 59, 140, 32'h0000_010A);  // middle word
    add_cmd(830, 0, 0, 12, 32'h0000_010B);  // all valid
    add_cmd(831, 4, 59, 140, 32'h0000_010C);  // all valid
    add_pbch(830, 600, 301, 2);  // first word
    add_pbch(830, 1800 - (PbchWords - 1), 1007, 7);  // last word, 1800
    add_pbch(830, 1000, 0, 5);  // middle word of copy 0, 1080
    add_pbch(830, 1415, 77, 1);  // middle word of copy 1, 1565
    add_pbch(830, 200, 512, 0);  // all valid
    add_pbch(831, BankWords - PbchWords, 1006, 6);  // all valid, ends at the bank's last LLR
    wait_done(PhaseTimeout);
    if (flags_set - set_before != 14 || flags_clear - clear_before != 7) begin
      $display("ERROR %s: %0d flags set and %0d clear, expected 14 and 7", phase_name,
               flags_set - set_before, flags_clear - clear_before);
      errors++;
    end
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
    pbch_latency_max = 0;
    pbch_seen = 0;
    for (int mode = 0; mode < 3; mode++) mode_seen[mode] = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", only)) only = "all";
    // a name that is not one of the cases below runs them all
    if (!(only inside {"sweep", "extremes", "random", "uci", "missing", "pbch"})) only = "all";

    if (only == "all" || only == "sweep") phase_sweep();
    if (only == "all" || only == "extremes") phase_extremes();
    if (only == "all" || only == "random") begin
      phase_stress(seed);
      phase_stress(seed + 1);
    end
    if (only == "all" || only == "missing") phase_missing();
    if (only == "all" || only == "uci") begin
      phase_uci_cases();
      phase_uci_saturation();
      phase_uci_cycles();
      phase_mixed(seed);
      phase_mixed(seed + 1);
      for (int mode = 0; mode < 3; mode++) begin
        if (mode_seen[mode] == 0) begin
          $display("ERROR: no UCI block with %s", mode_name(mode));
          phases_failed++;
        end
      end
    end
    if (only == "all" || only == "pbch") begin
      phase_pbch_cases();
      phase_pbch_saturation();
      phase_pbch_mixed(seed);
      phase_pbch_mixed(seed + 1);
      if (pbch_seen == 0) begin
        $display("ERROR: no PBCH hypothesis delivered");
        phases_failed++;
      end
    end

    for (int n = NLog2Min; n <= NLog2Max; n++) begin
      if (latency_max[n] != 0) begin
        $display("N %0d: at most %0d cycles from command to hand-off", 1 << n, latency_max[n]);
      end
    end
    if (pbch_seen != 0) begin
      $display("PBCH: %0d hypotheses, at most %0d cycles from command to hand-off", pbch_seen,
               pbch_latency_max);
    end
    $display("commands delivered %0d, killed %0d", delivered, killed);
    $display("missing flags %0d set, %0d clear", flags_set, flags_clear);
    $display("%0d passed, %0d failed", phases_passed, phases_failed);
    if (phases_failed != 0 || phases_passed == 0) begin
      $error("rate recovery testbench failed");
    end
    $finish;
  end

endmodule

bind hps_rr hps_rr_chk u_rr_chk (.*);
