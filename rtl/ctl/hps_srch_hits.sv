// Hit memory: hit records, per-consumer hit lists and record ownership.
module hps_srch_hits
  import hps_pkg::*;
  import hps_srch_pkg::*;
#(
    parameter  int unsigned Jobs     = SrchJobs,
    parameter  int unsigned OrdinalW = OrdW,
    parameter  int unsigned Records  = HitRecords,
    localparam int unsigned JobIdxW  = $clog2(Jobs),
    localparam int unsigned NodeW    = JobIdxW + OrdinalW
) (
    input logic clk,
    input logic rst_n,

    // WALK SIDE, never stalled
    output logic                    rec_space,
    output logic      [HitIdxW-1:0] rec_index,
    input  logic                    rec_write,
    input  logic      [JobIdxW-1:0] rec_owner,
    input  hit_rec_t                rec_data,
    input  logic                    list_write,
    input  logic      [  NodeW-1:0] list_node,
    input  hit_list_t               list_data,

    // REPORT SIDE
    input  logic                    list_read,
    input  logic      [  NodeW-1:0] list_read_node,
    output logic                    list_grant,
    output hit_list_t               list_read_data,
    input  logic                    rec_read,
    input  logic      [HitIdxW-1:0] rec_read_index,
    output logic                    rec_grant,
    output hit_rec_t                rec_read_data,
    input  logic                    free_valid,
    input  logic      [JobIdxW-1:0] free_owner
);

  localparam int unsigned RecIdxW = $clog2(Records);

  // OWNERSHIP
  logic [Records-1:0] used;
  logic [Records-1:0][JobIdxW-1:0] owner;
  logic free_seen;
  logic [RecIdxW-1:0] free_low;
  logic [RecIdxW-1:0] free_high;
  logic last_write;
  logic [RecIdxW-1:0] last_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used <= '0;
      owner <= '0;
      free_seen <= 1'b0;
      free_low <= '0;
      free_high <= '0;
      last_write <= 1'b0;
      last_index <= '0;
    end else begin
      for (int unsigned record = 0; record < Records; record++) begin
        if (free_valid && used[record] && owner[record] == free_owner) begin
          used[record] <= 1'b0;
        end
      end
      if (rec_write) begin
        used[rec_index[RecIdxW-1:0]]  <= 1'b1;
        owner[rec_index[RecIdxW-1:0]] <= rec_owner;
      end

      free_seen <= used != '1;
      for (int record = Records - 1; record >= 0; record--) begin
        if (!used[record]) begin
          free_low <= RecIdxW'(record);
        end
      end
      for (int unsigned record = 0; record < Records; record++) begin
        if (!used[record]) begin
          free_high <= RecIdxW'(record);
        end
      end
      last_write <= rec_write;
      last_index <= rec_index[RecIdxW-1:0];
    end
  end

  // The free indices are one cycle old, so the record written at the last edge
  // is passed over.
  always_comb begin
    if (last_write && free_low == last_index) begin
      rec_space = free_seen && free_high != free_low;
      rec_index = HitIdxW'(free_high);
    end else begin
      rec_space = free_seen;
      rec_index = HitIdxW'(free_low);
    end
  end

  // RECORDS
  assign rec_grant = rec_read && !rec_write;

  hps_ram_sp #(
      .Depth(Records),
      .Width($bits(hit_rec_t))
  ) u_records (
      .clk  (clk),
      .en   (rec_write || rec_read),
      .we   (rec_write),
      .addr (rec_write ? rec_index[RecIdxW-1:0] : rec_read_index[RecIdxW-1:0]),
      .wdata(rec_data),
      .rdata(rec_read_data)
  );

  // HIT LISTS
  assign list_grant = list_read && !list_write;

  hps_ram_sp #(
      .Depth(1 << NodeW),
      .Width($bits(hit_list_t))
  ) u_lists (
      .clk  (clk),
      .en   (list_write || list_read),
      .we   (list_write),
      .addr (list_write ? list_node : list_read_node),
      .wdata(list_data),
      .rdata(list_read_data)
  );

endmodule
