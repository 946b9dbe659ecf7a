// Sequential miter of the decode table against a mutant copy
// (hps_srch_table_gate), for m235. Both copies take the same inputs and start
// from the same state, with the reset asserted in the first cycle. The
// outputs must match in every cycle after the first.
//
// M217: the commit bypass is never taken, so a lookup one cycle behind the
//       allocation of an equal key would allocate a second entry. The
//       enumerator never issues two lookups in consecutive cycles whose second
//       is a PDCCH lookup with the key of the first (task enum of m235.sby,
//       hps_srch_enum_look_check.sv), and that is assumed here in the weaker
//       form the table can see: a PDCCH lookup never repeats the key held in
//       stage 1 while stage 1 is valid. The bypass matters only for a PDCCH
//       key that commits, so the two copies decide every commit alike.
//
// The state relation names every register of the table. Only the link write
// address may differ, in a cycle without a link write, because it is loaded
// from the commit entry in every cycle. Two lemmas of the design make the
// relation one-step inductive (smtbmc with bitwuzla, depth 2).
module hps_srch_table_miter
  import hps_pkg::*;
  import hps_srch_pkg::*;
#(
    localparam int unsigned Jobs     = 2,
    localparam int unsigned OrdinalW = 2,
    localparam int unsigned Entries  = 4,
    localparam int unsigned JobIdxW  = $clog2(Jobs),
    localparam int unsigned EntIdxW  = $clog2(Entries),
    localparam int unsigned NodeW    = JobIdxW + OrdinalW
) (
    input logic                    clk,
    input logic                    rst_n,
    input kill_t                   kill,
    input logic                    look_valid,
    input logic                    look_end,
    input logic     [ JobIdxW-1:0] look_job,
    input logic     [OrdinalW-1:0] look_ord,
    input dec_key_t                look_key,
    input logic                    look_parity,
    input status_e  [    Jobs-1:0] job_status,
    input logic     [    Jobs-1:0] job_table_full,
    input logic                    disp_take,
    input logic                    walk_begin,
    input logic     [ EntIdxW-1:0] walk_entry,
    input logic                    walk_end,
    input logic                    link_read,
    input logic     [   NodeW-1:0] link_node
);

  // OUTPUTS OF BOTH COPIES
  typedef struct packed {
    logic created_valid;
    logic [JobIdxW-1:0] created_job;
    logic full_valid;
    logic [JobIdxW-1:0] full_job;
    logic done_valid;
    logic [JobIdxW-1:0] done_job;
    logic disp_valid;
    logic [EntIdxW-1:0] disp_entry;
    logic disp_generation;
    dec_key_t disp_key;
    logic disp_parity;
    logic table_room;
    logic table_room_two;
    entry_state_e [Entries-1:0] ent_state;
    logic [Entries-1:0] ent_generation;
    logic [SlotW-1:0] walk_slot;
    al_code_t walk_al;
    logic [CceW-1:0] walk_cce;
    logic [AW-1:0] walk_a;
    kind_e walk_kind;
    logic [NodeW-1:0] walk_head;
    logic [NodeW-1:0] walk_tail;
    logic link_grant;
    logic [NodeW-1:0] link_next;
  } table_out_t;

  table_out_t out_gold;
  table_out_t out_gate;

  hps_srch_table #(
      .Jobs    (Jobs),
      .OrdinalW(OrdinalW),
      .Entries (Entries)
  ) gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .kill           (kill),
      .look_valid     (look_valid),
      .look_end       (look_end),
      .look_job       (look_job),
      .look_ord       (look_ord),
      .look_key       (look_key),
      .look_parity    (look_parity),
      .job_status     (job_status),
      .job_table_full (job_table_full),
      .created_valid  (out_gold.created_valid),
      .created_job    (out_gold.created_job),
      .full_valid     (out_gold.full_valid),
      .full_job       (out_gold.full_job),
      .done_valid     (out_gold.done_valid),
      .done_job       (out_gold.done_job),
      .disp_valid     (out_gold.disp_valid),
      .disp_entry     (out_gold.disp_entry),
      .disp_generation(out_gold.disp_generation),
      .disp_key       (out_gold.disp_key),
      .disp_parity    (out_gold.disp_parity),
      .disp_take      (disp_take),
      .table_room     (out_gold.table_room),
      .table_room_two (out_gold.table_room_two),
      .ent_state      (out_gold.ent_state),
      .ent_generation (out_gold.ent_generation),
      .walk_begin     (walk_begin),
      .walk_entry     (walk_entry),
      .walk_end       (walk_end),
      .walk_slot      (out_gold.walk_slot),
      .walk_al        (out_gold.walk_al),
      .walk_cce       (out_gold.walk_cce),
      .walk_a         (out_gold.walk_a),
      .walk_kind      (out_gold.walk_kind),
      .walk_head      (out_gold.walk_head),
      .walk_tail      (out_gold.walk_tail),
      .link_read      (link_read),
      .link_node      (link_node),
      .link_grant     (out_gold.link_grant),
      .link_next      (out_gold.link_next)
  );

  hps_srch_table_gate #(
      .Jobs    (Jobs),
      .OrdinalW(OrdinalW),
      .Entries (Entries)
  ) gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .kill           (kill),
      .look_valid     (look_valid),
      .look_end       (look_end),
      .look_job       (look_job),
      .look_ord       (look_ord),
      .look_key       (look_key),
      .look_parity    (look_parity),
      .job_status     (job_status),
      .job_table_full (job_table_full),
      .created_valid  (out_gate.created_valid),
      .created_job    (out_gate.created_job),
      .full_valid     (out_gate.full_valid),
      .full_job       (out_gate.full_job),
      .done_valid     (out_gate.done_valid),
      .done_job       (out_gate.done_job),
      .disp_valid     (out_gate.disp_valid),
      .disp_entry     (out_gate.disp_entry),
      .disp_generation(out_gate.disp_generation),
      .disp_key       (out_gate.disp_key),
      .disp_parity    (out_gate.disp_parity),
      .disp_take      (disp_take),
      .table_room     (out_gate.table_room),
      .table_room_two (out_gate.table_room_two),
      .ent_state      (out_gate.ent_state),
      .ent_generation (out_gate.ent_generation),
      .walk_begin     (walk_begin),
      .walk_entry     (walk_entry),
      .walk_end       (walk_end),
      .walk_slot      (out_gate.walk_slot),
      .walk_al        (out_gate.walk_al),
      .walk_cce       (out_gate.walk_cce),
      .walk_a         (out_gate.walk_a),
      .walk_kind      (out_gate.walk_kind),
      .walk_head      (out_gate.walk_head),
      .walk_tail      (out_gate.walk_tail),
      .link_read      (link_read),
      .link_node      (link_node),
      .link_grant     (out_gate.link_grant),
      .link_next      (out_gate.link_next)
  );

  // RESET AT THE START
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  always_comb if (first) assume (!rst_n);

  // ENVIRONMENT
  always_comb begin
    if (look_valid && gold.s1_valid && look_key.kind == KindPdcch) assume (look_key != gold.s1_key);
  end

  // LEMMAS OF THE DESIGN
  // Stage 2 never holds the PDCCH key of the valid item in stage 1, and an
  // allocation at the last edge never has the PDCCH key of stage 2.
  logic stages_differ;
  logic bypass_idle;

  assign stages_differ = !(gold.s1_valid && gold.s2_valid && gold.s1_key.kind == KindPdcch)
      || gold.s1_key != gold.s2_key;
  assign bypass_idle = !(gold.last_alloc_valid && gold.s2_valid && gold.s2_key.kind == KindPdcch)
      || !gold.s2_repeat;

  // STATE RELATION
  logic same_links;
  logic same_state;

  always_comb begin
    same_links = 1'b1;
    for (int node = 0; node < (1 << NodeW); node++) begin
      same_links = same_links && gold.u_links.mem[node] == gate.u_links.mem[node];
    end
    same_state = same_links
              && gold.u_links.rdata == gate.u_links.rdata
              && gold.state == gate.state
              && gold.generation == gate.generation
              && gold.key == gate.key
              && gold.parity == gate.parity
              && gold.head == gate.head
              && gold.tail == gate.tail
              && gold.s1_valid == gate.s1_valid
              && gold.s1_end == gate.s1_end
              && gold.s1_job == gate.s1_job
              && gold.s1_ord == gate.s1_ord
              && gold.s1_key == gate.s1_key
              && gold.s1_parity == gate.s1_parity
              && gold.s1_equal == gate.s1_equal
              && gold.s2_valid == gate.s2_valid
              && gold.s2_end == gate.s2_end
              && gold.s2_job == gate.s2_job
              && gold.s2_ord == gate.s2_ord
              && gold.s2_key == gate.s2_key
              && gold.s2_parity == gate.s2_parity
              && gold.s2_match == gate.s2_match
              && gold.s2_entry == gate.s2_entry
              && gold.s2_repeat == gate.s2_repeat
              && gold.free_any == gate.free_any
              && gold.free_low == gate.free_low
              && gold.free_high == gate.free_high
              && gold.order == gate.order
              && gold.order_write == gate.order_write
              && gold.order_read == gate.order_read
              && gold.order_count == gate.order_count
              && gold.head_live == gate.head_live
              && gold.head_entry == gate.head_entry
              && gold.head_generation == gate.head_generation
              && gold.head_key == gate.head_key
              && gold.head_parity == gate.head_parity
              && gold.changed == gate.changed
              && gold.last_alloc_valid == gate.last_alloc_valid
              && gold.last_alloc_entry == gate.last_alloc_entry
              && gold.last_alloc_key == gate.last_alloc_key
              && gold.link_write == gate.link_write
              && gold.link_write_next == gate.link_write_next
              && (!gold.link_write || gold.link_write_node == gate.link_write_node);
  end

  // The start state is any state that satisfies the lemmas below, which the
  // reset cycle needs: it keeps the commit of that cycle, whose writes of
  // keys, heads and tails no reset clears, the same in both copies.
  always_comb begin
    if (first) begin
      assume (same_state && gold.link_write_node == gate.link_write_node);
      assume (stages_differ && bypass_idle);
    end
  end

  // CHECKS
  always_comb begin
    a_state : assert (same_state);
    if (!first) begin
      a_stages : assert (stages_differ);
      a_bypass : assert (bypass_idle);
      a_outputs : assert (out_gold == out_gate);
    end
  end

endmodule
