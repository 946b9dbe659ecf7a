// Decode table: parallel key lookup, entry allocation, consumer lists and dispatch order.
module hps_srch_table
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

    // LOOKUPS
    input logic                    look_valid,
    input logic                    look_end,
    input logic     [ JobIdxW-1:0] look_job,
    input logic     [OrdinalW-1:0] look_ord,
    input dec_key_t                look_key,
    input logic                    look_parity,

    // JOB TABLE
    input  status_e [   Jobs-1:0] job_status,
    input  logic    [   Jobs-1:0] job_table_full,
    output logic                  created_valid,
    output logic    [JobIdxW-1:0] created_job,
    output logic                  full_valid,
    output logic    [JobIdxW-1:0] full_job,
    output logic                  done_valid,
    output logic    [JobIdxW-1:0] done_job,

    // DISPATCH IN ALLOCATION ORDER
    output logic                   disp_valid,
    output logic     [EntIdxW-1:0] disp_entry,
    output logic                   disp_generation,
    output dec_key_t               disp_key,
    output logic                   disp_parity,
    input  logic                   disp_take,

    // ROOM FOR THE BLOCKS OF A UCI JOB
    output logic table_room,  // one block
    output logic table_room_two,

    // RESULT WALK
    output entry_state_e [Entries-1:0] ent_state,
    output logic         [Entries-1:0] ent_generation,
    input  logic                       walk_begin,
    input  logic         [EntIdxW-1:0] walk_entry,
    input  logic                       walk_end,
    output logic         [  SlotW-1:0] walk_slot,
    output al_code_t                   walk_al,
    output logic         [   CceW-1:0] walk_cce,
    output logic         [     AW-1:0] walk_a,
    output kind_e                      walk_kind,
    output logic         [  NodeW-1:0] walk_head,
    output logic         [  NodeW-1:0] walk_tail,
    input  logic                       link_read,
    input  logic         [  NodeW-1:0] link_node,
    output logic                       link_grant,
    output logic         [  NodeW-1:0] link_next
);

  // ENTRIES
  entry_state_e [Entries-1:0] state;
  entry_state_e [Entries-1:0] state_next;
  logic [Entries-1:0] generation;
  dec_key_t [Entries-1:0] key;
  logic [Entries-1:0] parity;  // epoch parity of the window
  logic [Entries-1:0][NodeW-1:0] head;
  logic [Entries-1:0][NodeW-1:0] tail;
  logic [Entries-1:0] open;
  logic [Entries-1:0] free;

  assign ent_state = state;
  assign ent_generation = generation;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      open[entry] = state[entry] == EntPending || state[entry] == EntIssued;
      free[entry] = state[entry] == EntFree;
    end
  end

  // STAGE 1: COMPARE AGAINST EVERY ENTRY
  logic s1_valid;
  logic s1_end;
  logic [JobIdxW-1:0] s1_job;
  logic [OrdinalW-1:0] s1_ord;
  dec_key_t s1_key;
  logic s1_parity;
  logic [Entries-1:0] s1_equal;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_end   <= 1'b0;
    end else begin
      s1_valid <= look_valid && !kill_hits(kill, look_key.slot);
      s1_end   <= look_end;
    end
  end

  always_ff @(posedge clk) begin
    s1_job <= look_job;
    s1_ord <= look_ord;
    s1_key <= look_key;
    s1_parity <= look_parity;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      s1_equal[entry] <= open[entry] && key[entry] == look_key && look_key.kind == KindPdcch;
    end
  end

  // STAGE 2: PICK THE MATCH
  // Entries that closed or were reallocated at the last edge are masked, and the
  // allocation made at that edge, which stage 1 could not see, is compared here.
  logic [Entries-1:0] changed;
  logic last_alloc_valid;
  logic [EntIdxW-1:0] last_alloc_entry;
  dec_key_t last_alloc_key;
  logic [Entries-1:0] s1_candidates;
  logic s1_found;
  logic [EntIdxW-1:0] s1_found_entry;
  logic s1_bypass;

  always_comb begin
    s1_candidates = s1_equal & ~changed;
    s1_found = s1_candidates != '0;
    s1_found_entry = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (s1_candidates[entry]) begin
        s1_found_entry = EntIdxW'(entry);
      end
    end
    s1_bypass = last_alloc_valid && last_alloc_key == s1_key;
  end

  logic s2_valid;
  logic s2_end;
  logic [JobIdxW-1:0] s2_job;
  logic [OrdinalW-1:0] s2_ord;
  dec_key_t s2_key;
  logic s2_parity;
  logic s2_match;
  logic [EntIdxW-1:0] s2_entry;
  logic s2_repeat;  // same key as the item ahead

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_end   <= 1'b0;
    end else begin
      s2_valid <= s1_valid && !kill_hits(kill, s1_key.slot);
      s2_end   <= s1_end;
    end
  end

  always_ff @(posedge clk) begin
    s2_job <= s1_job;
    s2_ord <= s1_ord;
    s2_key <= s1_key;
    s2_parity <= s1_parity;
    s2_match <= s1_bypass || s1_found;
    s2_entry <= s1_bypass ? last_alloc_entry : s1_found_entry;
    s2_repeat <= s1_key == s2_key;
  end

  // FREE ENTRIES, lowest and highest, one cycle old
  logic free_any;
  logic [EntIdxW-1:0] free_low;
  logic [EntIdxW-1:0] free_high;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_any  <= 1'b0;
      free_low  <= '0;
      free_high <= '0;
    end else begin
      free_any <= free != '0;
      for (int entry = Entries - 1; entry >= 0; entry--) begin
        if (free[entry]) begin
          free_low <= EntIdxW'(entry);
        end
      end
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (free[entry]) begin
          free_high <= EntIdxW'(entry);
        end
      end
    end
  end

  // DISPATCH ORDER
  // A FIFO of entry index and generation in allocation order. Its first item is
  // held in flops, with the entry's key, parity and liveness (Pending with the
  // item's generation), so that the take depends on flops only. The held copy
  // is refilled one cycle ahead from the FIFO, or straight from an allocation
  // when the FIFO is empty, with the kill, the take and the allocation of that
  // cycle applied. A stale head is dropped at the next edge, as a take frees it.
  logic [Entries-1:0][EntIdxW:0] order;  // entry and generation
  logic [EntIdxW-1:0] order_write;
  logic [EntIdxW-1:0] order_read;
  logic [EntIdxW-1:0] order_count;  // items behind the head
  logic order_push;
  logic order_pop;
  logic [EntIdxW-1:0] order_entry;
  logic order_generation;
  logic order_revive;
  logic order_live;
  logic head_live;
  logic [EntIdxW-1:0] head_entry;
  logic head_generation;
  dec_key_t head_key;
  logic head_parity;
  logic head_free;
  logic head_direct;
  logic head_fresh;

  assign {order_entry, order_generation} = order[order_read];
  assign disp_valid = head_live;
  assign disp_entry = head_entry;
  assign disp_generation = head_generation;
  assign disp_key = head_key;
  assign disp_parity = head_parity;
  assign head_free = !head_live || disp_take;
  assign order_pop = head_free && order_count != '0;

  // STAGE 3: COMMIT
  // An allocation at the last edge was made by the item ahead, with its key, so
  // the key compare of the bypass is taken a stage early to keep it off the
  // commit decision and the entry writes.
  logic commit_go;
  logic commit_bypass;
  logic [EntIdxW-1:0] commit_entry;
  logic commit_open;
  logic commit_append;
  logic commit_alloc;
  logic [EntIdxW-1:0] alloc_entry;
  logic alloc_possible;
  logic [NodeW-1:0] commit_node;

  always_comb begin
    commit_go = s2_valid && job_status[s2_job] == StOk && !job_table_full[s2_job] &&
        !kill_hits(kill, s2_key.slot);
    commit_bypass = last_alloc_valid && s2_repeat;
    commit_entry = commit_bypass ? last_alloc_entry : s2_entry;
    commit_open = (commit_bypass || s2_match) && open[commit_entry] && s2_key.kind == KindPdcch
        && !(walk_begin && walk_entry == commit_entry);
    commit_append = commit_go && commit_open;

    if (last_alloc_valid && free_low == last_alloc_entry) begin
      alloc_entry = free_high;
      alloc_possible = free_any && free_high != free_low;
    end else begin
      alloc_entry = free_low;
      alloc_possible = free_any;
    end
    alloc_possible = alloc_possible && order_count != EntIdxW'(Entries - 1);
    commit_alloc = commit_go && !commit_open && alloc_possible;
    commit_node = {s2_job, s2_ord};
  end

  assign created_valid = commit_append || commit_alloc;
  assign created_job = s2_job;
  assign full_valid = commit_go && !commit_open && !alloc_possible;
  assign full_job = s2_job;
  assign done_valid = s2_end;
  assign done_job = s2_job;

  // DISPATCH HEAD
  // An allocation goes straight to a free head when the FIFO is empty.
  assign head_direct = head_free && order_count == '0 && commit_alloc;
  assign order_push = commit_alloc && !head_direct;

  // The next item's liveness after this cycle's changes: an allocation of its
  // entry makes it live with the new generation, and a kill or the take of its
  // entry ends it.
  always_comb begin
    order_revive = commit_alloc && alloc_entry == order_entry;
    if (order_revive) begin
      order_live = generation[order_entry] != order_generation;
    end else begin
      order_live = state[order_entry] == EntPending && generation[order_entry] == order_generation
          && !kill_hits(kill, key[order_entry].slot) && !(disp_take && head_entry == order_entry);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_live <= 1'b0;
    end else if (order_pop) begin
      head_live <= order_live;
    end else if (head_direct) begin
      head_live <= 1'b1;
    end else if (head_free || kill_hits(kill, head_key.slot)) begin
      head_live <= 1'b0;
    end
  end

  // An entry loaded in the cycle of its allocation, straight or as the next
  // item, takes the key and parity of the commit.
  assign head_fresh = head_direct || order_revive;

  always_ff @(posedge clk) begin
    if (order_pop || head_direct) begin
      head_entry <= order_pop ? order_entry : alloc_entry;
      head_generation <= order_pop ? order_generation : !generation[alloc_entry];
      head_key <= head_fresh ? s2_key : key[order_entry];
      head_parity <= head_fresh ? s2_parity : parity[order_entry];
    end
  end

  // ENTRY STATE
  always_comb begin
    state_next = state;
    if (disp_take) begin
      state_next[head_entry] = EntIssued;
    end
    if (walk_begin && state[walk_entry] == EntIssued) begin
      state_next[walk_entry] = EntWalking;
    end
    if (walk_end && state[walk_entry] == EntWalking) begin
      state_next[walk_entry] = EntFree;
    end
    if (commit_alloc) begin
      state_next[alloc_entry] = EntPending;
    end
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (state[entry] != EntFree && kill_hits(kill, key[entry].slot)) begin
        state_next[entry] = EntFree;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= '{default: EntFree};
      generation <= '0;
      changed <= '0;
      last_alloc_valid <= 1'b0;
      last_alloc_entry <= '0;
      order_write <= '0;
      order_read <= '0;
      order_count <= '0;
    end else begin
      state <= state_next;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        changed[entry] <= open[entry] && !(state_next[entry] == EntPending
            || state_next[entry] == EntIssued);
      end
      if (commit_alloc) begin
        generation[alloc_entry] <= !generation[alloc_entry];
        changed[alloc_entry] <= 1'b1;
      end
      last_alloc_valid <= commit_alloc;
      last_alloc_entry <= alloc_entry;
      if (order_push) begin
        order_write <= order_write + 1'b1;
      end
      if (order_pop) begin
        order_read <= order_read + 1'b1;
      end
      order_count <= order_count + order_push - order_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_alloc) begin
      key[alloc_entry] <= s2_key;
      parity[alloc_entry] <= s2_parity;
      head[alloc_entry] <= commit_node;
      tail[alloc_entry] <= commit_node;
      last_alloc_key <= s2_key;
    end
    if (order_push) begin
      order[order_write] <= {alloc_entry, !generation[alloc_entry]};
    end
    if (commit_append) begin
      tail[commit_entry] <= commit_node;
    end
  end

  // CONSUMER LINKS
  // The link write is registered to keep the commit decision off the RAM inputs.
  // A walk starts at least two cycles after the last append to its entry, so
  // its first link read always sees the write.
  logic link_write;
  logic [NodeW-1:0] link_write_node;
  logic [NodeW-1:0] link_write_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      link_write <= 1'b0;
    end else begin
      link_write <= commit_append;
    end
  end

  always_ff @(posedge clk) begin
    link_write_node <= tail[commit_entry];
    link_write_next <= commit_node;
  end

  assign link_grant = link_read && !link_write;

  hps_ram_sp #(
      .Depth(1 << NodeW),
      .Width(NodeW)
  ) u_links (
      .clk  (clk),
      .en   (link_write || link_read),
      .we   (link_write),
      .addr (link_write ? link_write_node : link_node),
      .wdata(link_write_next),
      .rdata(link_next)
  );

  // UCI ROOM
  // A free entry and FIFO room for each block, with no lookup in the stages
  // and no allocation at the last edge, so the free search is current.
  // Nothing else allocates while the enumerator issues the blocks.
  logic table_quiet;

  assign table_quiet = free_any && !last_alloc_valid && !look_valid && !s1_valid && !s2_valid;
  assign table_room = table_quiet && order_count <= EntIdxW'(Entries - 2);
  assign table_room_two = table_quiet && free_low != free_high
      && {1'b0, order_count} + (EntIdxW + 1)'(2) <= (EntIdxW + 1)'(Entries - 1);

  // WALK VIEW
  assign walk_slot = key[walk_entry].slot;
  assign walk_al = key[walk_entry].al;
  assign walk_cce = key[walk_entry].cce;
  assign walk_a = key[walk_entry].a;
  assign walk_kind = key[walk_entry].kind;
  assign walk_head = head[walk_entry];
  assign walk_tail = tail[walk_entry];

endmodule
