module hps_srch_inner_chk
  import hps_pkg::*;
  import hps_srch_pkg::*;
#(
    parameter  int unsigned Entries = DecEntries,
    localparam int unsigned EntIdxW = $clog2(Entries)
) (
    input logic clk,
    input logic rst_n,
    // Checking starts with the port checker bound beside this one
    input logic checking,

    input kill_t                      kill,
    input logic                       disp_valid,
    input logic                       disp_take,
    input logic         [        1:0] disp_state,
    input logic         [EntIdxW-1:0] disp_entry,
    input logic                       disp_generation,
    input dec_key_t                   disp_key,
    input logic                       disp_parity,
    input entry_state_e [Entries-1:0] ent_state,
    input logic         [Entries-1:0] ent_generation,
    input dec_key_t     [Entries-1:0] ent_key,
    input logic                       walk_begin,
    input logic         [EntIdxW-1:0] walk_entry,
    input logic                       walk_end,
    input logic                       rec_write,
    input logic                       rec_space,
    input logic                       drop_valid,
    input logic                       full_valid,
    input logic                       head_ready,
    input logic                       release_valid,
    input kind_e                      walk_kind,
    input logic                       missing_valid,
    input logic         [DecIdxW-1:0] missing_entry,
    input logic                       verdict_write,
    input uci_verdict_t               verdict_data
);

  // Open entries never share a key, so a candidate is decoded once. Only an entry
  // allocated at the last edge can break this, so only its key is compared.
  entry_state_e [Entries-1:0] state_before;

  always_ff @(posedge clk) begin
    state_before <= ent_state;
  end

  function automatic logic keys_unique(input entry_state_e [Entries-1:0] state,
                                       input entry_state_e [Entries-1:0] previous,
                                       input dec_key_t [Entries-1:0] key);
    for (int unsigned fresh = 0; fresh < Entries; fresh++) begin
      if (state[fresh] == EntPending && previous[fresh] == EntFree) begin
        for (int unsigned other = 0; other < Entries; other++) begin
          if (other != fresh && (state[other] == EntPending || state[other] == EntIssued)
              && key[other] == key[fresh]) begin
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic logic slot_held(input entry_state_e [Entries-1:0] state,
                                     input dec_key_t [Entries-1:0] key,
                                     input logic [SlotW-1:0] slot);
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (state[entry] != EntFree && key[entry].slot == slot) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction


  // WINDOW EPOCH
  // The jobs taken in and not yet reported are held by the port checker
  function automatic logic epoch_agrees(input logic [SlotW-1:0] slot,
                                        input logic [EpochW-1:0] epoch, input logic parity_only);
    return u_port_chk.epoch_agrees(slot, epoch, parity_only);
  endfunction

  a_dispatch_epoch :
  assert property (@(posedge clk) disable iff (!checking) disp_take |-> epoch_agrees(
      disp_key.slot, EpochW'(disp_parity), 1'b1
  ));

  a_release_complete :
  assert property (@(posedge clk) disable iff (!checking) release_valid |-> head_ready);

  // DECODE TABLE
  a_take_valid :
  assert property (@(posedge clk) disable iff (!checking) disp_take |-> disp_valid);

  // The held head of the dispatch order is offered only while its entry is
  // Pending with the head's generation, and it carries the entry's key.
  a_disp_current :
  assert property (@(posedge clk) disable iff (!checking) disp_valid |->
                   ent_state[disp_entry] == EntPending && ent_generation[disp_entry] == disp_generation
                   && ent_key[disp_entry] == disp_key);

  // DISPATCH ORDER MODEL
  // A FIFO of every allocation (entry and generation) in order, whose head is
  // dropped when its entry is not Pending with its generation, and taken with
  // disp_take. The table must offer exactly the live head of this model, and
  // may refuse a lookup as TABLE_FULL only when at most one entry was free at
  // the edge before or the model holds an item for every entry. An allocation
  // is seen one cycle late, as an entry that was Free and is now Pending, and
  // counts in that cycle.
  localparam int unsigned OrderSize = Entries + 1;  // one more, to see an overflow
  logic [OrderSize-1:0][EntIdxW:0] model_order;
  int unsigned model_read;
  int unsigned model_count;  // without the allocation seen now
  logic model_push;
  logic [EntIdxW:0] model_new;
  int unsigned model_items;
  logic [EntIdxW-1:0] model_entry;
  logic model_generation;
  logic model_live;
  logic model_pop;
  int unsigned free_before;

  always_comb begin
    model_push = 1'b0;
    model_new = '0;
    free_before = 0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (state_before[entry] == EntFree && ent_state[entry] == EntPending) begin
        model_push = 1'b1;
        model_new = {EntIdxW'(entry), ent_generation[entry]};
      end
      if (state_before[entry] == EntFree) begin
        free_before++;
      end
    end
    model_items = model_count + int'(model_push);
    if (model_count != 0) begin
      {model_entry, model_generation} = model_order[model_read];
    end else begin
      {model_entry, model_generation} = model_new;
    end
    model_live = model_items != 0 && ent_state[model_entry] == EntPending
        && ent_generation[model_entry] == model_generation;
    model_pop = model_items != 0 && (!model_live || disp_take);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_read  <= 0;
      model_count <= 0;
    end else begin
      if (model_push && model_items <= OrderSize) begin
        model_order[(model_read+model_count)%OrderSize] <= model_new;
      end
      if (model_pop) begin
        model_read <= (model_read + 1) % OrderSize;
      end
      model_count <= model_items - int'(model_pop);
    end
  end

  a_order_head :
  assert property (@(posedge clk) disable iff (!checking)
                   disp_valid == model_live && (!disp_valid ||
                   (disp_entry == model_entry && disp_generation == model_generation)));

  a_order_bound :
  assert property (@(posedge clk) disable iff (!checking) model_items <= Entries);

  a_order_full :
  assert property (@(posedge clk) disable iff (!checking)
                   full_valid |-> model_items == Entries || free_before <= 1);

  // While the dispatcher is idle, the dispatch order moves by one item a
  // cycle: a live head is taken and a stale one is replaced by the next item.
  // At most Entries - 1 items lie ahead of a new entry, so an entry is Pending
  // for at most Entries - 1 idle cycles before the one in which it is taken.
  logic [Entries-1:0][EntIdxW:0] idle_wait;

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (ent_state[entry] != EntPending || disp_state != 2'd0) begin
        idle_wait[entry] <= '0;
      end else if (idle_wait[entry] != (EntIdxW + 1)'(Entries)) begin
        idle_wait[entry] <= idle_wait[entry] + 1'b1;
      end
    end
  end

  function automatic logic dispatch_waits(input entry_state_e [Entries-1:0] state,
                                          input logic [Entries-1:0][EntIdxW:0] waited);
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (state[entry] == EntPending && waited[entry] == (EntIdxW + 1)'(Entries)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  a_dispatch_progress :
  assert property (@(posedge clk) disable iff (!checking)
                   disp_state == 2'd0 |-> !dispatch_waits(ent_state, idle_wait));

  a_walk_begin_issued :
  assert property (@(posedge clk) disable iff (!checking)
                   walk_begin |-> ent_state[walk_entry] == EntIssued);

  a_walk_end_walking :
  assert property (@(posedge clk) disable iff (!checking)
                   walk_end |-> ent_state[walk_entry] == EntWalking);

  a_keys_unique :
  assert property (@(posedge clk) disable iff (!checking) keys_unique(
      ent_state, state_before, ent_key
  ));

  a_killed_entries_freed :
  assert property (@(posedge clk) disable iff (!checking) kill.valid && kill.srch_en |=> !slot_held(
      ent_state, ent_key, $past(kill.srch_slot)
  ));

  // HIT MEMORY
  a_hit_space :
  assert property (@(posedge clk) disable iff (!checking) rec_write |-> rec_space);

  // The free-record search sees the ownership of two cycles before and passes
  // over the records written at the last two edges, so it always has a free
  // record to offer but after writes in both of the last two cycles. A hit,
  // written or dropped, never comes right after two such writes.
  a_hit_spacing :
  assert property (@(posedge clk) disable iff (!checking)
                   (rec_write || drop_valid) |-> !($past(rec_write) && $past(rec_write, 2)));

  // LLRS MISSING
  // Every UCI entry whose walk begins has had its flag from rate recovery
  // since it was allocated, and a verdict with the flag never passes.
  logic [Entries-1:0] flag_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flag_written <= '0;
    end else begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (ent_state[entry] == EntPending) begin
          flag_written[entry] <= 1'b0;
        end else if (missing_valid && EntIdxW'(missing_entry) == EntIdxW'(entry)) begin
          flag_written[entry] <= 1'b1;
        end
      end
    end
  end

  a_missing_flag_written :
  assert property (@(posedge clk) disable iff (!checking)
                   walk_begin && walk_kind == KindUci |-> flag_written[walk_entry]);

  a_missing_never_passes :
  assert property (@(posedge clk) disable iff (!checking)
                   verdict_write |-> !(verdict_data.missing && verdict_data.pass));

endmodule
