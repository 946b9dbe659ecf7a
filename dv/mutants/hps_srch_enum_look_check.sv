// The enumerator of hps_srch never issues two lookups in consecutive cycles
// whose second is a PDCCH lookup with the key of the first, for m235. Every
// input is free and the reset is asserted in the first cycle.
module hps_srch_enum_look_check
  import hps_pkg::*;
  import hps_srch_pkg::*;
#(
    localparam int unsigned Jobs     = 2,
    localparam int unsigned OrdinalW = OrdW,
    localparam int unsigned JobIdxW  = $clog2(Jobs)
) (
    input logic                          clk,
    input logic                          rst_n,
    input kill_t                         kill,
    input logic                          job_valid,
    input srch_job_t                     job,
    input logic                          space,
    input logic        [    JobIdxW-1:0] tail_index,
    input logic                          store_space,
    input logic        [UciStoreIdxW-1:0] store_free,
    input logic                          table_room,
    input logic                          table_room_two
);

  hps_srch_job_if job_in ();

  assign job_in.valid = job_valid;
  assign job_in.job   = job;

  logic look_valid;
  logic look_end;
  logic [JobIdxW-1:0] look_job;
  logic [OrdinalW-1:0] look_ord;
  dec_key_t look_key;
  logic look_parity;

  /* verilator lint_off PINCONNECTEMPTY */
  hps_srch_enum #(
      .Jobs    (Jobs),
      .OrdinalW(OrdinalW)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .kill          (kill),
      .job_in        (job_in.sink),
      .space         (space),
      .tail_index    (tail_index),
      .accept_valid  (),
      .accept_job    (),
      .skip_valid    (),
      .skip_job      (),
      .invalid_valid (),
      .invalid_job   (),
      .blk_valid     (),
      .blk_job       (),
      .blk_out       (),
      .store_space   (store_space),
      .store_free    (store_free),
      .store_take    (),
      .store_job     (),
      .store_index   (),
      .table_room    (table_room),
      .table_room_two(table_room_two),
      .look_valid    (look_valid),
      .look_end      (look_end),
      .look_job      (look_job),
      .look_ord      (look_ord),
      .look_key      (look_key),
      .look_parity   (look_parity)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // RESET AT THE START
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  always_comb if (first) assume (!rst_n);

  // PREVIOUS LOOKUP
  logic look_valid_q = 1'b0;
  dec_key_t look_key_q;

  always_ff @(posedge clk) begin
    look_valid_q <= look_valid;
    look_key_q   <= look_key;
  end

  always_comb begin
    if (!first && look_valid && look_valid_q && look_key.kind == KindPdcch) begin
      a_new_key : assert (look_key != look_key_q);
    end
  end

endmodule
