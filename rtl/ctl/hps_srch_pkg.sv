// Types shared by the parts of the search controller.
package hps_srch_pkg;
  import hps_pkg::*;

  localparam int unsigned SrchJobs = 16;  // jobs held between intake and report
  localparam int unsigned OrdW = 7;  // candidate ordinal within a job, 0..79
  localparam int unsigned HitPerNodeW = 3;  // 0..4 hits of one consumer

  typedef enum logic [1:0] {
    EntFree    = 2'd0,
    EntPending = 2'd1,  // allocated, waiting for dispatch
    EntIssued  = 2'd2,  // in construction, rate recovery or a core
    EntWalking = 2'd3   // result walk under way, takes no more consumers
  } entry_state_e;

  // DECODE KEY
  // A UCI key has al and a zero and holds the job index and block in cce, and
  // a PBCH key holds the job index and nu there, so neither is ever equal to
  // another open key.
  typedef struct packed {
    kind_e kind;
    logic [SlotW-1:0] slot;
    al_code_t al;
    logic [CceW-1:0] cce;
    logic [AW-1:0] a;
    logic [CinitW-1:0] c_init;
  } dec_key_t;

  // UCI RESULT STORE
  localparam int unsigned StoreWords = 16;  // 64-bit words per block region
  localparam int unsigned StoreWordW = 4;
  localparam int unsigned StoreAddrW = UciStoreIdxW + 1 + StoreWordW;

  typedef struct packed {
    logic missing;  // a word of the block was not valid
    logic pass;  // clear when missing
    logic [PmBaseW-1:0] metric;
    logic [CycleW-1:0] cycles;
  } uci_verdict_t;

  // UCI JOB FIELDS, kept per job for dispatch, the walk and the report
  typedef struct packed {
    logic [UciAW-1:0] a;
    logic [UciEW-1:0] e;
    logic [WordAddrW-1:0] llr_word;
    uci_blk_t blk;
    logic [UciStoreIdxW-1:0] store;
  } uci_job_t;

  // PBCH HYPOTHESIS, as walked
  typedef struct packed {
    logic pass;  // a live path with a zero syndrome, and no LLRs missing
    logic missing;
    logic [PbchNuW-1:0] nu;
    logic [PmBaseW-1:0] metric;
    logic [CycleW-1:0] cycles;
    logic [PbchA-1:0] bits;  // scrambled payload as decoded, a'_0 at bit 31
  } bch_hypothesis_t;

  // PBCH JOB RESULT, the best passing hypothesis so far
  typedef struct packed {
    logic pass;
    logic missing;
    logic [PbchHypCountW-1:0] passed;
    logic [PbchNuW-1:0] nu;
    logic [PmBaseW-1:0] metric;
    logic [CycleW-1:0] cycles;
    logic [PbchA-1:0] bits;
  } bch_verdict_t;

  // HIT RECORD
  typedef struct packed {
    logic [CycleW-1:0] cycles;
    logic [AMax-1:0] payload;  // a_0 is bit A-1
    rpt_hit_t hit;
  } hit_rec_t;

  // HITS OF ONE CONSUMER, in RNTI index order
  typedef struct packed {
    logic [HitPerNodeW-1:0] count;
    logic [RntiNum-1:0][HitIdxW-1:0] index;
  } hit_list_t;

  // The search side reads only the search half of the broadcast.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic kill_hits(input kill_t kill, input logic [SlotW-1:0] slot);
    return kill.valid && kill.srch_en && kill.srch_slot == slot;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
