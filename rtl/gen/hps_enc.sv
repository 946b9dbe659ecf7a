// Polar encoder: places c' and the parity-check bits on u and encodes 64 bits a cycle.
module hps_enc
  import hps_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          hps_slot_if.sink  slot_bus,
          hps_cbits_if.sink cbits,
          hps_cw_if.source  codeword
);

  localparam int unsigned ChunkW = 64;
  localparam int unsigned ChunkLog2 = $clog2(ChunkW);
  localparam int unsigned Chunks = UciNMax / ChunkW;
  localparam int unsigned ChunkIdxW = $clog2(Chunks);
  localparam int unsigned GroupW = 8;
  localparam int unsigned Groups = ChunkW / GroupW;
  localparam int unsigned GroupPosW = $clog2(GroupW);
  localparam int unsigned RankW = ChunkLog2;  // rank of a position inside its chunk
  localparam int unsigned CountW = ChunkLog2 + 1;
  localparam int unsigned PcCycle = 5;  // length of the parity-check register

  typedef enum logic [1:0] {
    Idle,
    Place,
    Combine
  } phase_e;

  // HELPERS
  function automatic logic gen_killed(input gen_job_t held, input logic kill_valid,
                                      input logic [SlotW-1:0] kill_slot);
    return kill_valid && held.desc.slot == kill_slot && held.meta.status == StOk;
  endfunction

  // d = u F^{(x)6} inside one chunk
  function automatic logic [ChunkW-1:0] chunk_transform(input logic [ChunkW-1:0] u);
    logic [ChunkW-1:0] d = u;
    for (int unsigned half = 1; half < ChunkW; half = half * 2) begin
      for (int unsigned index = 0; index < ChunkW; index++) begin
        if ((index & half) == 0) begin
          d[index] = d[index] ^ d[index+half];
        end
      end
    end
    return d;
  endfunction

  // Chunk c of d is the XOR of every chunk whose index covers the bits of c
  function automatic logic [UciNMax-1:0] cross_transform(input logic [UciNMax-1:0] chunked);
    logic [UciNMax-1:0] d = '0;
    for (int unsigned target = 0; target < Chunks; target++) begin
      for (int unsigned source = 0; source < Chunks; source++) begin
        if ((source & target) == target) begin
          d[target*ChunkW+:ChunkW] = d[target*ChunkW+:ChunkW] ^ chunked[source*ChunkW+:ChunkW];
        end
      end
    end
    return d;
  endfunction

  // Positions of one residue mod 5 below a bound
  function automatic logic [ChunkW-1:0] same_residue(input int unsigned residue,
                                                     input int unsigned below);
    logic [ChunkW-1:0] mask = '0;
    for (int unsigned position = residue; position < below; position += PcCycle) begin
      mask[position] = 1'b1;
    end
    return mask;
  endfunction

  // WORK SLOT
  phase_e phase;
  logic gen_kill;
  gen_job_t job_q;
  gen_cons_rsp_t cons_q;
  uci_blk_t blk_q;
  logic block_q;
  logic last_q;
  logic kill_work;
  logic leave;
  logic [ChunkIdxW:0] issue_left_q;
  logic [ChunkIdxW-1:0] write_chunk_q;
  logic [UciNMax-1:0] info_q;
  logic [UciNMax-1:0] pc_q;
  logic [UciKMax-1:0] bits_q;
  logic [UciNMax-1:0] buffer_q;
  logic accept;
  logic issue;
  logic [ChunkIdxW:0] chunk_count;

  assign accept = cbits.valid && cbits.ready;
  assign gen_kill = slot_bus.kill.valid && slot_bus.kill.gen_en;
  assign kill_work = phase != Idle && gen_killed(job_q, gen_kill, slot_bus.kill.gen_slot);
  assign cbits.ready = phase == Idle;
  assign issue = phase == Place && issue_left_q != '0;

  // N = 32 fills half a chunk, and the zero upper half keeps the low half exact
  assign chunk_count = cbits.cons.n_log2 <= NLog2W'(ChunkLog2) ? (ChunkIdxW + 1)'(1) :
      (ChunkIdxW + 1)'(1) << (cbits.cons.n_log2 - NLog2W'(ChunkLog2));

  // Stage 1: ranks inside groups of eight
  logic group_valid_q;
  logic group_last_q;
  logic [ChunkW-1:0] group_info_q;
  logic [ChunkW-1:0] group_pc_q;
  logic [ChunkW-1:0][GroupPosW-1:0] group_rank_q;
  logic [Groups-1:0][GroupPosW:0] group_total_q;

  // Stage 2: ranks inside the chunk
  logic rank_valid_q;
  logic rank_last_q;
  logic [ChunkW-1:0] rank_info_q;
  logic [ChunkW-1:0] rank_pc_q;
  logic [ChunkW-1:0][RankW-1:0] rank_q;
  logic [CountW-1:0] rank_total_q;
  logic [Groups-1:0][RankW-1:0] group_base;

  // Stage 3: information bits of the chunk
  logic place_valid_q;
  logic place_last_q;
  logic [ChunkW-1:0] place_u_q;
  logic [ChunkW-1:0] place_pc_q;
  logic [ChunkW-1:0] place_u;

  always_comb begin
    logic [RankW-1:0] base;
    base = '0;
    for (int unsigned group = 0; group < Groups; group++) begin
      group_base[group] = base;
      base += RankW'(group_total_q[group]);
    end
  end

  // Bit rank_q[p] of the remaining c' is c'_j for the j-th information position
  always_comb begin
    for (int unsigned position = 0; position < ChunkW; position++) begin
      place_u[position] = rank_info_q[position] && bits_q[UciKW'(rank_q[position])];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid_q <= 1'b0;
      rank_valid_q  <= 1'b0;
      place_valid_q <= 1'b0;
    end else begin
      group_valid_q <= issue && !kill_work;
      rank_valid_q  <= group_valid_q && !kill_work;
      place_valid_q <= rank_valid_q && !kill_work;
    end
  end

  always_ff @(posedge clk) begin
    group_last_q <= issue_left_q == (ChunkIdxW + 1)'(1);
    group_info_q <= info_q[ChunkW-1:0];
    group_pc_q   <= pc_q[ChunkW-1:0];
    for (int unsigned group = 0; group < Groups; group++) begin
      logic [GroupPosW:0] count;
      count = '0;
      for (int unsigned lane = 0; lane < GroupW; lane++) begin
        group_rank_q[group*GroupW+lane] <= GroupPosW'(count);
        count += (GroupPosW + 1)'(info_q[group*GroupW+lane]);
      end
      group_total_q[group] <= count;
    end

    rank_last_q <= group_last_q;
    rank_info_q <= group_info_q;
    rank_pc_q   <= group_pc_q;
    for (int unsigned position = 0; position < ChunkW; position++) begin
      rank_q[position] <= group_base[position/GroupW] + RankW'(group_rank_q[position]);
    end
    rank_total_q <= CountW'(group_base[Groups-1]) + CountW'(group_total_q[Groups-1]);

    place_last_q <= rank_last_q;
    place_u_q <= place_u;
    place_pc_q <= rank_pc_q;
  end

  // PARITY-CHECK BITS
  // Register cell r holds the information bits u_m of the earlier chunks with
  // m - base = r mod 5, for the chunk base. A chunk moves the base on by
  // 64 = 4 mod 5, so the cells turn by one from chunk to chunk. Parity-check
  // bits are read out and never fed back.
  logic [PcCycle-1:0] pc_reg_q;
  logic [PcCycle-1:0] chunk_parity;
  logic [ChunkW-1:0] pc_bits;

  always_comb begin
    for (int unsigned position = 0; position < ChunkW; position++) begin
      pc_bits[position] = place_pc_q[position] && (pc_reg_q[position%PcCycle] ^
          (^(place_u_q & same_residue(position % PcCycle, position))));
    end
    for (int unsigned residue = 0; residue < PcCycle; residue++) begin
      chunk_parity[residue] = ^(place_u_q & same_residue(residue, ChunkW));
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      pc_reg_q <= '0;
    end else if (place_valid_q) begin
      for (int unsigned residue = 0; residue < PcCycle; residue++) begin
        pc_reg_q[(residue+1)%PcCycle] <= pc_reg_q[residue] ^ chunk_parity[residue];
      end
    end
  end

  // Chunk counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_left_q  <= '0;
      write_chunk_q <= '0;
    end else if (accept) begin
      issue_left_q  <= chunk_count;
      write_chunk_q <= '0;
    end else begin
      if (issue) begin
        issue_left_q <= issue_left_q - (ChunkIdxW + 1)'(1);
      end
      if (place_valid_q) begin
        write_chunk_q <= write_chunk_q + ChunkIdxW'(1);
      end
    end
  end

  // Work registers
  always_ff @(posedge clk) begin
    if (accept) begin
      job_q <= cbits.job;
      if (gen_killed(cbits.job, gen_kill, slot_bus.kill.gen_slot)) begin
        job_q.meta.status <= slot_bus.kill.status;
      end
      cons_q   <= cbits.cons;
      blk_q    <= cbits.blk;
      block_q  <= cbits.block;
      last_q   <= cbits.last;
      info_q   <= cbits.cons.info;
      pc_q     <= cbits.cons.pc;
      bits_q   <= cbits.cbits;
      buffer_q <= '0;
    end else begin
      if (kill_work) begin
        job_q.meta.status <= slot_bus.kill.status;
      end
      if (issue) begin
        info_q <= info_q >> ChunkW;
        pc_q   <= pc_q >> ChunkW;
      end
      if (rank_valid_q) begin
        bits_q <= bits_q >> rank_total_q;
      end
      if (place_valid_q) begin
        buffer_q[write_chunk_q*ChunkW+:ChunkW] <= chunk_transform(place_u_q | pc_bits);
      end
    end
  end

  // OUTPUT REGISTER
  logic out_valid_q;
  gen_job_t out_job_q;
  gen_cons_rsp_t out_cons_q;
  uci_blk_t out_blk_q;
  logic out_block_q;
  logic out_last_q;
  logic [UciNMax-1:0] out_codeword_q;
  logic kill_out;

  assign leave = phase == Combine && (!out_valid_q || codeword.ready);
  assign kill_out = out_valid_q && gen_killed(out_job_q, gen_kill, slot_bus.kill.gen_slot);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= Idle;
    end else if (leave) begin
      phase <= Idle;
    end else if (kill_work) begin
      phase <= Combine;
    end else begin
      unique case (phase)
        Idle: begin
          if (accept) begin
            phase <= gen_killed(cbits.job, gen_kill, slot_bus.kill.gen_slot) ||
                cbits.job.meta.status != StOk ? Combine : Place;
          end
        end
        Place: begin
          if (place_valid_q && place_last_q) begin
            phase <= Combine;
          end
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (leave) begin
      out_valid_q <= 1'b1;
    end else if (codeword.ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (leave) begin
      out_job_q <= job_q;
      if (kill_work) begin
        out_job_q.meta.status <= slot_bus.kill.status;
      end
      out_cons_q <= cons_q;
      out_blk_q <= blk_q;
      out_block_q <= block_q;
      out_last_q <= last_q;
      out_codeword_q <= cross_transform(buffer_q);
    end else if (kill_out) begin
      out_job_q.meta.status <= slot_bus.kill.status;
    end
  end

  assign codeword.valid = out_valid_q;
  assign codeword.job = out_job_q;
  assign codeword.cons = out_cons_q;
  assign codeword.blk = out_blk_q;
  assign codeword.block = out_block_q;
  assign codeword.last = out_last_q;
  assign codeword.codeword = out_codeword_q;

endmodule
