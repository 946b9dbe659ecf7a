// Polar encoder: places c' on the information set and encodes 64 bits a cycle.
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
  localparam int unsigned Chunks = NMax / ChunkW;
  localparam int unsigned ChunkIdxW = $clog2(Chunks);
  localparam int unsigned GroupW = 8;
  localparam int unsigned Groups = ChunkW / GroupW;
  localparam int unsigned GroupPosW = $clog2(GroupW);
  localparam int unsigned RankW = ChunkLog2;  // rank of a position inside its chunk
  localparam int unsigned CountW = ChunkLog2 + 1;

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
  function automatic logic [NMax-1:0] cross_transform(input logic [NMax-1:0] chunked);
    logic [NMax-1:0] d = '0;
    for (int unsigned target = 0; target < Chunks; target++) begin
      for (int unsigned source = 0; source < Chunks; source++) begin
        if ((source & target) == target) begin
          d[target*ChunkW+:ChunkW] = d[target*ChunkW+:ChunkW] ^ chunked[source*ChunkW+:ChunkW];
        end
      end
    end
    return d;
  endfunction

  // WORK SLOT
  phase_e phase;
  logic gen_kill;
  gen_job_t job_q;
  cons_rsp_t cons_q;
  logic kill_work;
  logic leave;
  logic [ChunkIdxW:0] issue_left_q;
  logic [ChunkIdxW-1:0] write_chunk_q;
  logic [NMax-1:0] info_q;
  logic [KMax-1:0] bits_q;
  logic [NMax-1:0] buffer_q;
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
  logic [ChunkW-1:0][GroupPosW-1:0] group_rank_q;
  logic [Groups-1:0][GroupPosW:0] group_total_q;

  // Stage 2: ranks inside the chunk
  logic rank_valid_q;
  logic rank_last_q;
  logic [ChunkW-1:0] rank_info_q;
  logic [ChunkW-1:0][RankW-1:0] rank_q;
  logic [CountW-1:0] rank_total_q;
  logic [Groups-1:0][RankW-1:0] group_base;

  // Stage 3: u chunk
  logic place_valid_q;
  logic place_last_q;
  logic [ChunkW-1:0] place_u_q;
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
      place_u[position] = rank_info_q[position] && bits_q[KW'(rank_q[position])];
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
    for (int unsigned position = 0; position < ChunkW; position++) begin
      rank_q[position] <= group_base[position/GroupW] + RankW'(group_rank_q[position]);
    end
    rank_total_q <= CountW'(group_base[Groups-1]) + CountW'(group_total_q[Groups-1]);

    place_last_q <= rank_last_q;
    place_u_q <= place_u;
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
      info_q   <= cbits.cons.info;
      bits_q   <= cbits.cbits;
      buffer_q <= '0;
    end else begin
      if (kill_work) begin
        job_q.meta.status <= slot_bus.kill.status;
      end
      if (issue) begin
        info_q <= info_q >> ChunkW;
      end
      if (rank_valid_q) begin
        bits_q <= bits_q >> rank_total_q;
      end
      if (place_valid_q) begin
        buffer_q[write_chunk_q*ChunkW+:ChunkW] <= chunk_transform(place_u_q);
      end
    end
  end

  // OUTPUT REGISTER
  logic out_valid_q;
  gen_job_t out_job_q;
  cons_rsp_t out_cons_q;
  logic [NMax-1:0] out_codeword_q;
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
      out_codeword_q <= cross_transform(buffer_q);
    end else if (kill_out) begin
      out_job_q.meta.status <= slot_bus.kill.status;
    end
  end

  assign codeword.valid = out_valid_q;
  assign codeword.job = out_job_q;
  assign codeword.cons = out_cons_q;
  assign codeword.codeword = out_codeword_q;

endmodule
