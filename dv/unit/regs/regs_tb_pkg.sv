// Register model of the control block, written from the register map of the Interface note.
package regs_tb_pkg;
  import hps_pkg::*;

  // Values the register file reads from the slot sequencer
  typedef struct packed {
    logic [6:0] gen_count;
    logic [6:0] srch_count;
    logic [7:0] gen_seq;
    logic [7:0] srch_seq;
    logic [15:0] slot;
    logic loaded;
    logic pay_free;
  } regs_ctx_t;

  class regs_model;
    bit [6:0] irq_status;
    bit [6:0] irq_enable;
    bit [15:0] load_value;
    bit load_armed;
    bit [15:0] commit_target;
    bit commit_armed;
    bit [15:0] epoch;
    bit [15:0] gain;
    bit [31:0] llr_drop_count;
    bit [31:0] overrun_count;
    bit [31:0] late_count;
    bit [31:0] table_full_count;
    bit [31:0] hits_dropped_count;
    bit [31:0] gen_words[8];
    bit [31:0] srch_words[12];
    bit [31:0] pay_words[54];
    bit [31:0] shadow[8][6];
    bit [31:0] active[2][8][6];
    bit [15:0] stop_shadow[5][4][3];
    bit [15:0] stop_active[2][5][4][3];
    int unsigned commits;
    int unsigned late_commits;

    function new();
      reset();
    endfunction

    function void reset();
      irq_status = 0;
      irq_enable = 0;
      load_value = 0;
      load_armed = 0;
      commit_target = 0;
      commit_armed = 0;
      epoch = 0;
      gain = 16'h00F8;
      llr_drop_count = 0;
      overrun_count = 0;
      late_count = 0;
      table_full_count = 0;
      hits_dropped_count = 0;
      foreach (gen_words[word]) gen_words[word] = 0;
      foreach (srch_words[word]) srch_words[word] = 0;
      foreach (pay_words[word]) pay_words[word] = 0;
      foreach (shadow[ue, word]) shadow[ue][word] = 0;
      foreach (active[bank, ue, word]) active[bank][ue][word] = 0;
      foreach (stop_shadow[al, bin, point]) stop_shadow[al][bin][point] = StopReset[al][bin][point];
      foreach (stop_active[bank, al, bin, point]) begin
        stop_active[bank][al][bin][point] = StopReset[al][bin][point];
      end
    endfunction

    // Bits of each UE record word that hold a field
    static function bit [31:0] ue_mask(input int unsigned word);
      case (word)
        0: return 32'h03FF_00F1;
        1: return 32'h0000_FFFF;
        2, 3: return 32'hFFFF_FFFF;
        4: return 32'h0000_FFFF;
        5: return 32'h03FF_FFFF;
        default: return 0;
      endcase
    endfunction

    static function bit [31:0] strobe_mask(input bit [3:0] strb);
      bit [31:0] mask;
      for (int lane = 0; lane < 4; lane++) mask[8*lane+:8] = {8{strb[lane]}};
      return mask;
    endfunction

    static function bit in_record(input bit [11:0] addr, input bit [11:0] base);
      return addr >= base && addr < base + 12'h100 && addr[4:0] < 5'h18;
    endfunction

    // Threshold tables: AL code a in bits 8:6, K bin in 5:4, checkpoint in 3:2
    static function bit in_stop(input bit [11:0] addr, input bit [11:0] base);
      return addr >= base && addr < base + 12'h200 && addr[8:6] < 5 && addr[3:2] < 3;
    endfunction

    static function bit in_payload(input bit [11:0] addr);
      return addr >= 12'h200 && addr < 12'h2D8;
    endfunction

    function bit [1:0] gen_kind();
      return gen_words[7][31:30];
    endfunction

    function bit [1:0] srch_kind();
      return srch_words[0][31:30];
    endfunction

    function bit gen_uci();
      return gen_kind() == 2;
    endfunction

    function bit srch_uci();
      return srch_kind() == 2;
    endfunction

    // A push of the reserved kind is refused as an address error before the
    // queue count is looked at
    function bit kind_refused(input bit [11:0] addr, input bit write);
      addr[1:0] = 0;
      if (!write) return 0;
      if (addr == 12'h120) return gen_kind() == 3;
      if (addr == 12'h170) return srch_kind() == 3;
      return 0;
    endfunction

    function bit mapped(input bit [11:0] addr);
      addr[1:0] = 0;
      if (addr <= 12'h03C) return 1;
      if (in_payload(addr)) return 1;
      if (addr >= 12'h100 && addr <= 12'h120) return 1;
      if (addr >= 12'h140 && addr <= 12'h170) return 1;
      if (in_stop(addr, 12'h800) || in_stop(addr, 12'hA00)) return 1;
      return in_record(addr, 12'h400) || in_record(addr, 12'h600);
    endfunction

    function bit error(input bit [11:0] addr, input bit write, input regs_ctx_t ctx);
      addr[1:0] = 0;
      if (!mapped(addr)) return 1;
      if (kind_refused(addr, write)) return 1;
      if (write && addr == 12'h120 && ctx.gen_count >= 64) return 1;
      if (write && addr == 12'h120 && gen_uci() && !ctx.pay_free) return 1;
      if (write && addr == 12'h170 && ctx.srch_count >= 64) return 1;
      return 0;
    endfunction

    function bit [31:0] read(input bit [11:0] addr, input regs_ctx_t ctx);
      addr[1:0] = 0;
      if (in_record(addr, 12'h400)) return shadow[addr[7:5]][addr[4:2]];
      if (in_record(addr, 12'h600)) return active[epoch[0]][addr[7:5]][addr[4:2]];
      if (in_stop(addr, 12'h800)) return {16'd0, stop_shadow[addr[8:6]][addr[5:4]][addr[3:2]]};
      if (in_stop(addr, 12'hA00)) begin
        return {16'd0, stop_active[epoch[0]][addr[8:6]][addr[5:4]][addr[3:2]]};
      end
      if (addr >= 12'h100 && addr < 12'h120) return gen_words[addr[4:2]];
      if (addr >= 12'h140 && addr < 12'h170) return srch_words[(addr-12'h140)>>2];
      if (in_payload(addr)) return pay_words[(addr-12'h200)>>2];
      case (addr)
        12'h000: return 32'h4850_5301;
        12'h004:
        return {
          13'd0, load_armed, ctx.loaded, commit_armed, 1'b0, ctx.srch_count, 1'b0, ctx.gen_count
        };
        12'h008: return {25'd0, irq_status};
        12'h00C: return {25'd0, irq_enable};
        12'h010: return {16'd0, ctx.slot};
        12'h014: return {load_armed, 15'd0, load_value};
        12'h018: return {16'd0, epoch};
        12'h01C: return {commit_armed, 15'd0, commit_target};
        12'h024: return {16'd0, gain};
        12'h028: return llr_drop_count;
        12'h02C: return overrun_count;
        12'h030: return late_count;
        12'h034: return {16'd0, ctx.srch_seq, ctx.gen_seq};
        12'h038: return table_full_count;
        12'h03C: return hits_dropped_count;
        default: return 0;
      endcase
    endfunction

    function void write(input bit [11:0] addr, input bit [31:0] data, input bit [3:0] strb,
                        input regs_ctx_t ctx);
      bit [31:0] mask;
      bit [31:0] merged;
      addr[1:0] = 0;
      mask = strobe_mask(strb);
      merged = (read(addr, ctx) & ~mask) | (data & mask);
      if (in_record(addr, 12'h400)) begin
        shadow[addr[7:5]][addr[4:2]] = merged & ue_mask(addr[4:2]);
      end else if (in_stop(addr, 12'h800)) begin
        stop_shadow[addr[8:6]][addr[5:4]][addr[3:2]] = merged[15:0];
      end else if (addr >= 12'h100 && addr < 12'h120) begin
        gen_words[addr[4:2]] = merged;
      end else if (addr >= 12'h140 && addr < 12'h170) begin
        srch_words[(addr-12'h140)>>2] = merged;
      end else if (in_payload(addr)) begin
        pay_words[(addr-12'h200)>>2] = merged;
      end else begin
        case (addr)
          12'h008: irq_status &= ~(data[6:0] & mask[6:0]);
          12'h00C: irq_enable = merged[6:0];
          12'h014: begin
            load_value = merged[15:0];
            load_armed = merged[31];
          end
          12'h01C: begin
            commit_target = merged[15:0];
            commit_armed  = 1;
          end
          12'h024: gain = merged[15:0];
          12'h028: llr_drop_count = merged;
          12'h02C: overrun_count = merged;
          12'h030: late_count = merged;
          12'h038: table_full_count = merged;
          12'h03C: hits_dropped_count = merged;
          default: ;
        endcase
      end
    endfunction

    // One completed access: errors set their sticky bit and change nothing else
    function void access (input bit [11:0] addr, input bit is_write, input bit [31:0] data,
                          input bit [3:0] strb, input regs_ctx_t ctx);
      if (!mapped(addr) || kind_refused(addr, is_write)) begin
        irq_status[4] = 1;
      end else if (error(addr, is_write, ctx)) begin
        irq_status[0] = 1;
      end else if (is_write) begin
        write(addr, data, strb, ctx);
      end
    endfunction

    // Begin of a slot: commit in the target slot or the first slot after it
    function void slot_begin(input bit [15:0] slot);
      bit signed [15:0] distance;
      distance = slot - commit_target;
      if (commit_armed && distance >= 0) begin
        for (int ue = 0; ue < 8; ue++) begin
          for (int word = 0; word < 6; word++) active[~epoch[0]][ue][word] = shadow[ue][word];
        end
        stop_active[~epoch[0]] = stop_shadow;
        epoch++;
        commit_armed = 0;
        commits++;
        if (distance != 0) begin
          irq_status[2] = 1;
          late_commits++;
        end
      end
    endfunction

    static function bit [31:0] bump(input bit [31:0] count);
      return (count == 32'hFFFF_FFFF) ? count : count + 1;
    endfunction

    // Events of one cycle, counted after a write of the same cycle
    function void events(input bit llr_drop, input bit overrun, input bit late,
                         input bit table_full = 1'b0, input bit hits_dropped = 1'b0);
      if (llr_drop) begin
        llr_drop_count = bump(llr_drop_count);
        irq_status[1]  = 1;
      end
      if (overrun) begin
        overrun_count = bump(overrun_count);
        irq_status[3] = 1;
      end
      if (late) late_count = bump(late_count);
      if (table_full) begin
        table_full_count = bump(table_full_count);
        irq_status[5] = 1;
      end
      if (hits_dropped) begin
        hits_dropped_count = bump(hits_dropped_count);
        irq_status[6] = 1;
      end
    endfunction

    function ue_cfg_t cfg(input bit parity, input int unsigned ue);
      ue_cfg_t rec;
      bit [31:0] w[6];
      foreach (w[word]) w[word] = active[parity][ue][word];
      rec.valid = w[0][0];
      rec.rnti_valid = w[0][7:4];
      rec.n_id = w[0][25:16];
      rec.n_rnti = w[1][15:0];
      rec.rnti[0] = w[2][15:0];
      rec.rnti[1] = w[2][31:16];
      rec.rnti[2] = w[3][15:0];
      rec.rnti[3] = w[3][31:16];
      rec.size[0] = w[4][7:0];
      rec.size[1] = w[4][15:8];
      rec.uci_rnti = w[5][15:0];
      rec.uci_nid = w[5][25:16];
      return rec;
    endfunction

    // Search read of one row; AL codes 5 to 7 read as never firing
    function bit [2:0][15:0] stop_row(input bit parity, input bit [2:0] al, input bit [1:0] bin);
      bit [2:0][15:0] row;
      for (int point = 0; point < 3; point++) begin
        row[point] = (al < 5) ? stop_active[parity][al][bin][point] : 16'hFFFF;
      end
      return row;
    endfunction

    // The register file leaves pay_entry zero
    function gen_desc_t gen_desc();
      gen_desc_t desc;
      bit [159:0] payload;
      desc = '0;
      desc.slot = gen_words[5][15:0];
      if (gen_uci()) begin
        desc.kind = KindUci;
        desc.ue = gen_words[6][18:16];
        desc.a = gen_words[5][26:16];
        desc.e = gen_words[6][13:0];
        desc.llr_word = gen_words[6][29:19];
      end else if (gen_kind() == 1) begin
        desc.kind = KindPbch;
        desc.pbch.mib = gen_words[0][23:0];
        desc.pbch.sfn4 = gen_words[5][19:16];
        desc.pbch.hrf = gen_words[5][20];
        desc.pbch.ssb = gen_words[5][26:21];
        desc.pbch.kssb = gen_words[5][27];
        desc.pbch.lmax = lmax_e'(gen_words[5][29:28]);
        desc.pbch.cell_id = gen_words[6][9:0];
        desc.llr_word = gen_words[6][29:19];
      end else begin
        for (int word = 0; word < 5; word++) payload[32*word+:32] = gen_words[word];
        desc.kind = kind_e'(gen_kind());
        desc.ue = gen_words[6][18:16];
        desc.payload = payload[139:0];
        desc.a = 11'(gen_words[5][23:16]);
        desc.rnti = gen_words[6][15:0];
        desc.al = gen_words[6][21:19];
        desc.cce = gen_words[6][28:22];
      end
      desc.snr = gen_words[7][15:0];
      desc.noise_off = gen_words[7][16];
      desc.loopback = gen_words[7][17];
      desc.sym_out = gen_words[7][18];
      return desc;
    endfunction

    // UCI payload staging as one number, word 0 at the bottom
    function bit [1727:0] payload();
      bit [1727:0] bits;
      foreach (pay_words[word]) bits[32*word+:32] = pay_words[word];
      return bits;
    endfunction

    // Each form leaves the fields of the other zero
    function srch_desc_t srch_desc();
      srch_desc_t desc;
      desc = '0;
      desc.slot = srch_words[0][15:0];
      if (srch_kind() == 1) begin
        desc.kind = KindPbch;
        desc.pbch.cell_id = srch_words[1][9:0];
        desc.pbch.lmax = lmax_e'(srch_words[1][13:12]);
        desc.pbch.mask = srch_words[1][23:16];
        desc.llr_word = srch_words[2][10:0];
        return desc;
      end
      desc.ue = srch_words[0][18:16];
      if (srch_uci()) begin
        desc.kind = KindUci;
        desc.a = srch_words[1][10:0];
        desc.e = srch_words[1][29:16];
        desc.llr_word = srch_words[2][10:0];
        return desc;
      end
      desc.kind = kind_e'(srch_kind());
      for (int al = 0; al < 5; al++) begin
        bit [3:0] count;
        count = srch_words[1][4*al+:4];
        desc.count[al] = (count > 8) ? 4'd8 : count;
        for (int start = 0; start < 8; start++) begin
          desc.cce[al][start] = srch_words[2+2*al+start/4][8*(start%4)+:7];
        end
      end
      return desc;
    endfunction
  endclass

endpackage
