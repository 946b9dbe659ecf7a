// Blind-search controller: candidate enumeration, shared decodes, RNTI check and reports.
module hps_srch
  import hps_pkg::*;
  import hps_srch_pkg::*;
#(
    parameter  int unsigned Jobs     = SrchJobs,
    parameter  int unsigned OrdinalW = OrdW,
    parameter  int unsigned Entries  = DecEntries,
    parameter  int unsigned Records  = HitRecords,
    localparam int unsigned JobIdxW  = $clog2(Jobs),
    localparam int unsigned EntIdxW  = $clog2(Entries),
    localparam int unsigned NodeW    = JobIdxW + OrdinalW
) (
    input logic clk,
    input logic rst_n,

    hps_slot_if.sink        slot_bus,
    hps_srch_job_if.sink    job_in,
    hps_cons_if.client      cons,
    hps_dec_cmd_if.source   dec_cmd,
    hps_stop_if.reader      stop_rd,
    hps_core_result_if.sink result0,
    hps_core_result_if.sink result1,
    hps_missing_if.sink     missing_in,
    hps_rpt_if.source       rpt
);

  kill_t kill;

  assign kill = slot_bus.kill;

  // JOB TABLE
  logic space;
  logic [JobIdxW-1:0] tail_index;
  logic accept_valid;
  srch_job_t accept_job;
  logic skip_valid;
  logic [JobIdxW-1:0] skip_job;
  logic created_valid;
  logic [JobIdxW-1:0] created_job;
  logic full_valid;
  logic [JobIdxW-1:0] full_job;
  logic done_valid;
  logic [JobIdxW-1:0] done_job;
  logic walked_valid;
  logic [JobIdxW-1:0] walked_job;
  logic hit_valid;
  logic [JobIdxW-1:0] hit_job;
  logic drop_valid;
  logic [JobIdxW-1:0] drop_job;
  status_e [Jobs-1:0] job_status;
  logic [Jobs-1:0] job_table_full;
  logic [Jobs-1:0][RntiNum-1:0] job_rnti_valid;
  logic [Jobs-1:0][RntiNum-1:0][RntiW-1:0] job_rnti;
  logic [Jobs-1:0][AW-1:0] job_size0;
  logic head_ready;
  logic [JobIdxW-1:0] head_index;
  status_e head_status;
  logic [SeqW-1:0] head_seq;
  logic [SlotW-1:0] head_slot;
  logic [UeW-1:0] head_ue;
  logic [EpochW-1:0] head_epoch;
  rpt_flags_t head_flags;
  logic [HitCountW-1:0] head_hits;
  logic release_valid;
  logic [Jobs-1:0] walk_held;
  logic invalid_valid;
  logic [JobIdxW-1:0] invalid_job;
  logic blk_valid;
  logic [JobIdxW-1:0] blk_job;
  uci_blk_t blk;
  logic store_take;
  logic [JobIdxW-1:0] store_job;
  logic [UciStoreIdxW-1:0] store_index;
  uci_job_t [Jobs-1:0] job_uci;
  kind_e head_kind;
  uci_job_t head_uci;
  logic head_store_held;
  logic bch_valid;
  logic [JobIdxW-1:0] bch_job;
  bch_hypothesis_t bch_hypothesis;
  pbch_dec_t head_pbch;
  bch_verdict_t head_bch;

  hps_srch_jobs #(
      .Jobs    (Jobs),
      .OrdinalW(OrdinalW)
  ) u_jobs (
      .clk          (clk),
      .rst_n        (rst_n),
      .kill         (kill),
      .space        (space),
      .tail_index   (tail_index),
      .walk_held    (walk_held),
      .accept_valid (accept_valid),
      .accept_job   (accept_job),
      .skip_valid   (skip_valid),
      .skip_job     (skip_job),
      .created_valid(created_valid),
      .created_job  (created_job),
      .full_valid   (full_valid),
      .full_job     (full_job),
      .done_valid   (done_valid),
      .done_job     (done_job),
      .walked_valid (walked_valid),
      .walked_job   (walked_job),
      .hit_valid    (hit_valid),
      .hit_job      (hit_job),
      .drop_valid   (drop_valid),
      .drop_job     (drop_job),
      .invalid_valid(invalid_valid),
      .invalid_job  (invalid_job),
      .blk_valid    (blk_valid),
      .blk_job      (blk_job),
      .blk          (blk),
      .store_take   (store_take),
      .store_job    (store_job),
      .store_index  (store_index),
      .bch_valid    (bch_valid),
      .bch_job      (bch_job),
      .bch_hypothesis(bch_hypothesis),
      .status       (job_status),
      .table_full   (job_table_full),
      .rnti_valid   (job_rnti_valid),
      .rnti         (job_rnti),
      .size0        (job_size0),
      .uci          (job_uci),
      .head_ready   (head_ready),
      .head_index   (head_index),
      .head_status  (head_status),
      .head_seq     (head_seq),
      .head_slot    (head_slot),
      .head_ue      (head_ue),
      .head_epoch   (head_epoch),
      .head_flags   (head_flags),
      .head_hits    (head_hits),
      .head_kind    (head_kind),
      .head_uci     (head_uci),
      .head_store_held(head_store_held),
      .head_pbch    (head_pbch),
      .head_bch     (head_bch),
      .release_valid(release_valid)
  );

  // ENUMERATION
  logic look_valid;
  logic look_end;
  logic [JobIdxW-1:0] look_job;
  logic [OrdinalW-1:0] look_ord;
  dec_key_t look_key;
  logic look_parity;
  logic store_space;
  logic [UciStoreIdxW-1:0] store_free;
  logic table_room;
  logic table_room_two;

  hps_srch_enum #(
      .Jobs    (Jobs),
      .OrdinalW(OrdinalW)
  ) u_enum (
      .clk         (clk),
      .rst_n       (rst_n),
      .kill        (kill),
      .job_in      (job_in),
      .space       (space),
      .tail_index  (tail_index),
      .accept_valid(accept_valid),
      .accept_job  (accept_job),
      .skip_valid  (skip_valid),
      .skip_job    (skip_job),
      .invalid_valid(invalid_valid),
      .invalid_job (invalid_job),
      .blk_valid   (blk_valid),
      .blk_job     (blk_job),
      .blk_out     (blk),
      .store_space (store_space),
      .store_free  (store_free),
      .store_take  (store_take),
      .store_job   (store_job),
      .store_index (store_index),
      .table_room  (table_room),
      .table_room_two(table_room_two),
      .look_valid  (look_valid),
      .look_end    (look_end),
      .look_job    (look_job),
      .look_ord    (look_ord),
      .look_key    (look_key),
      .look_parity (look_parity)
  );

  // DECODE TABLE
  logic disp_valid;
  logic [EntIdxW-1:0] disp_entry;
  logic disp_generation;
  dec_key_t disp_key;
  logic disp_parity;
  logic disp_take;
  entry_state_e [Entries-1:0] ent_state;
  logic [Entries-1:0] ent_generation;
  logic walk_begin;
  logic [EntIdxW-1:0] walk_entry;
  logic walk_end;
  logic [SlotW-1:0] walk_slot;
  al_code_t walk_al;
  logic [CceW-1:0] walk_cce;
  logic [AW-1:0] walk_a;
  kind_e walk_kind;
  logic [NodeW-1:0] walk_head;
  logic [NodeW-1:0] walk_tail;
  logic link_read;
  logic [NodeW-1:0] link_node;
  logic link_grant;
  logic [NodeW-1:0] link_next;

  hps_srch_table #(
      .Jobs    (Jobs),
      .OrdinalW(OrdinalW),
      .Entries (Entries)
  ) u_table (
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
      .created_valid  (created_valid),
      .created_job    (created_job),
      .full_valid     (full_valid),
      .full_job       (full_job),
      .done_valid     (done_valid),
      .done_job       (done_job),
      .disp_valid     (disp_valid),
      .disp_entry     (disp_entry),
      .disp_generation(disp_generation),
      .disp_key       (disp_key),
      .disp_parity    (disp_parity),
      .disp_take      (disp_take),
      .table_room     (table_room),
      .table_room_two (table_room_two),
      .ent_state      (ent_state),
      .ent_generation (ent_generation),
      .walk_begin     (walk_begin),
      .walk_entry     (walk_entry),
      .walk_end       (walk_end),
      .walk_slot      (walk_slot),
      .walk_al        (walk_al),
      .walk_cce       (walk_cce),
      .walk_a         (walk_a),
      .walk_kind      (walk_kind),
      .walk_head      (walk_head),
      .walk_tail      (walk_tail),
      .link_read      (link_read),
      .link_node      (link_node),
      .link_grant     (link_grant),
      .link_next      (link_next)
  );

  // DISPATCH
  hps_srch_disp #(
      .Jobs   (Jobs),
      .Entries(Entries)
  ) u_disp (
      .clk            (clk),
      .rst_n          (rst_n),
      .kill           (kill),
      .disp_valid     (disp_valid),
      .disp_entry     (disp_entry),
      .disp_generation(disp_generation),
      .disp_key       (disp_key),
      .disp_parity    (disp_parity),
      .disp_take      (disp_take),
      .job_uci        (job_uci),
      .cons           (cons),
      .dec_cmd        (dec_cmd),
      .stop_rd        (stop_rd)
  );

  // RESULT WALK
  logic rec_space;
  logic [HitIdxW-1:0] rec_index;
  logic rec_write;
  logic [JobIdxW-1:0] rec_owner;
  hit_rec_t rec_data;
  logic list_write;
  logic [NodeW-1:0] list_node;
  hit_list_t list_data;
  logic word_write;
  logic [StoreAddrW-1:0] word_addr;
  logic [UciPayloadWordW-1:0] word_data;
  logic verdict_write;
  logic [UciStoreIdxW-1:0] verdict_index;
  logic verdict_block;
  uci_verdict_t verdict_data;

  hps_srch_walk #(
      .Jobs    (Jobs),
      .OrdinalW(OrdinalW),
      .Entries (Entries)
  ) u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .kill          (kill),
      .result0       (result0),
      .result1       (result1),
      .missing_in    (missing_in),
      .ent_state     (ent_state),
      .ent_generation(ent_generation),
      .walk_begin    (walk_begin),
      .walk_entry    (walk_entry),
      .walk_end      (walk_end),
      .walk_slot     (walk_slot),
      .walk_al       (walk_al),
      .walk_cce      (walk_cce),
      .walk_a        (walk_a),
      .walk_kind     (walk_kind),
      .walk_head     (walk_head),
      .walk_tail     (walk_tail),
      .link_read     (link_read),
      .link_node     (link_node),
      .link_grant    (link_grant),
      .link_next     (link_next),
      .job_rnti_valid(job_rnti_valid),
      .job_rnti      (job_rnti),
      .job_size0     (job_size0),
      .job_uci       (job_uci),
      .walked_valid  (walked_valid),
      .walked_job    (walked_job),
      .walk_held     (walk_held),
      .hit_valid     (hit_valid),
      .hit_job       (hit_job),
      .drop_valid    (drop_valid),
      .drop_job      (drop_job),
      .rec_space     (rec_space),
      .rec_index     (rec_index),
      .rec_write     (rec_write),
      .rec_owner     (rec_owner),
      .rec_data      (rec_data),
      .list_write    (list_write),
      .list_node     (list_node),
      .list_data     (list_data),
      .word_write    (word_write),
      .word_addr     (word_addr),
      .word_data     (word_data),
      .verdict_write (verdict_write),
      .verdict_index (verdict_index),
      .verdict_block (verdict_block),
      .verdict_data  (verdict_data),
      .bch_valid     (bch_valid),
      .bch_job       (bch_job),
      .bch_hypothesis(bch_hypothesis)
  );

  // HIT MEMORY
  logic list_read;
  logic [NodeW-1:0] list_read_node;
  logic list_grant;
  hit_list_t list_read_data;
  logic rec_read;
  logic [HitIdxW-1:0] rec_read_index;
  logic rec_grant;
  hit_rec_t rec_read_data;
  logic free_valid;
  logic [JobIdxW-1:0] free_owner;

  hps_srch_hits #(
      .Jobs    (Jobs),
      .OrdinalW(OrdinalW),
      .Records (Records)
  ) u_hits (
      .clk           (clk),
      .rst_n         (rst_n),
      .rec_space     (rec_space),
      .rec_index     (rec_index),
      .rec_write     (rec_write),
      .rec_owner     (rec_owner),
      .rec_data      (rec_data),
      .list_write    (list_write),
      .list_node     (list_node),
      .list_data     (list_data),
      .list_read     (list_read),
      .list_read_node(list_read_node),
      .list_grant    (list_grant),
      .list_read_data(list_read_data),
      .rec_read      (rec_read),
      .rec_read_index(rec_read_index),
      .rec_grant     (rec_grant),
      .rec_read_data (rec_read_data),
      .free_valid    (free_valid),
      .free_owner    (free_owner)
  );

  // UCI RESULT STORE
  logic word_read;
  logic [StoreAddrW-1:0] word_read_addr;
  logic [UciPayloadWordW-1:0] word_read_data;
  uci_verdict_t [UciStoreEntries-1:0][UciBlocks-1:0] verdict;
  logic store_release;
  logic [UciStoreIdxW-1:0] store_release_index;

  hps_srch_store u_store (
      .clk           (clk),
      .rst_n         (rst_n),
      .space         (store_space),
      .free_index    (store_free),
      .take          (store_take),
      .release_valid (store_release),
      .release_index (store_release_index),
      .word_write    (word_write),
      .word_addr     (word_addr),
      .word_data     (word_data),
      .verdict_write (verdict_write),
      .verdict_index (verdict_index),
      .verdict_block (verdict_block),
      .verdict_data  (verdict_data),
      .word_read     (word_read),
      .word_read_addr(word_read_addr),
      .word_read_data(word_read_data),
      .verdict       (verdict)
  );

  // PBCH PAYLOAD MASK
  hps_bch_if bch ();

  hps_bch u_bch (
      .clk  (clk),
      .rst_n(rst_n),
      .port (bch)
  );

  // REPORTS
  hps_srch_rpt #(
      .Jobs    (Jobs),
      .OrdinalW(OrdinalW)
  ) u_rpt (
      .clk           (clk),
      .rst_n         (rst_n),
      .kill          (kill),
      .head_ready    (head_ready),
      .head_index    (head_index),
      .head_status   (head_status),
      .head_seq      (head_seq),
      .head_slot     (head_slot),
      .head_ue       (head_ue),
      .head_epoch    (head_epoch),
      .head_flags    (head_flags),
      .head_hits     (head_hits),
      .head_kind     (head_kind),
      .head_uci      (head_uci),
      .head_store_held(head_store_held),
      .head_pbch     (head_pbch),
      .head_bch      (head_bch),
      .release_valid (release_valid),
      .word_read     (word_read),
      .word_read_addr(word_read_addr),
      .word_read_data(word_read_data),
      .verdict       (verdict),
      .store_release (store_release),
      .store_release_index(store_release_index),
      .list_read     (list_read),
      .list_read_node(list_read_node),
      .list_grant    (list_grant),
      .list_read_data(list_read_data),
      .rec_read      (rec_read),
      .rec_read_index(rec_read_index),
      .rec_grant     (rec_grant),
      .rec_read_data (rec_read_data),
      .free_valid    (free_valid),
      .free_owner    (free_owner),
      .bch           (bch),
      .rpt           (rpt)
  );

endmodule
