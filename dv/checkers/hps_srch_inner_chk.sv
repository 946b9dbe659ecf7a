module hps_srch_inner_chk
  import hps_pkg::*;
  import hps_srch_pkg::*;
#(
    parameter  int unsigned Entries = DecEntries,
    localparam int unsigned EntIdxW = $clog2(Entries)
) (
    input logic clk,
    // Checking starts with the port checker bound beside this one
    input logic checking,

    input kill_t                      kill,
    input logic                       disp_valid,
    input logic                       disp_take,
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
    input logic                       head_ready,
    input logic                       release_valid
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

endmodule
