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
  localparam int unsigned GroupSize = Records < 16 ? Records : 16;
  localparam int unsigned Groups = Records / GroupSize;
  localparam int unsigned OffsetW = GroupSize > 1 ? $clog2(GroupSize) : 1;

  // OWNERSHIP
  logic [Records-1:0] used;
  logic [Records-1:0][JobIdxW-1:0] owner;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used  <= '0;
      owner <= '0;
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
    end
  end

  // FREE SEARCH
  // The free records are searched in two registered steps, within groups of
  // 16 and then over the groups, so the indices are two cycles old. The
  // records written at the last two edges are passed over, and a freed record
  // is seen two cycles late.
  logic [Groups-1:0] group_free;
  logic [Groups-1:0][OffsetW-1:0] group_low;
  logic [Groups-1:0][OffsetW-1:0] group_high;
  logic free_seen;
  logic [RecIdxW-1:0] free_low;
  logic [RecIdxW-1:0] free_high;
  logic [1:0] recent_write;  // at the last edge, at the one before
  logic [1:0][RecIdxW-1:0] recent_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_free <= '0;
      group_low <= '0;
      group_high <= '0;
      free_seen <= 1'b0;
      free_low <= '0;
      free_high <= '0;
      recent_write <= '0;
      recent_index <= '0;
    end else begin
      for (int unsigned group = 0; group < Groups; group++) begin
        group_free[group] <= used[group*GroupSize+:GroupSize] != '1;
        for (int offset = GroupSize - 1; offset >= 0; offset--) begin
          if (!used[group*GroupSize+offset]) begin
            group_low[group] <= OffsetW'(offset);
          end
        end
        for (int unsigned offset = 0; offset < GroupSize; offset++) begin
          if (!used[group*GroupSize+offset]) begin
            group_high[group] <= OffsetW'(offset);
          end
        end
      end

      free_seen <= group_free != '0;
      for (int group = Groups - 1; group >= 0; group--) begin
        if (group_free[group]) begin
          free_low <= RecIdxW'(group * GroupSize + int'(group_low[group]));
        end
      end
      for (int unsigned group = 0; group < Groups; group++) begin
        if (group_free[group]) begin
          free_high <= RecIdxW'(group * GroupSize + int'(group_high[group]));
        end
      end

      recent_write <= {recent_write[0], rec_write};
      recent_index <= {recent_index[0], rec_index[RecIdxW-1:0]};
    end
  end

  logic low_taken;
  logic high_taken;

  always_comb begin
    low_taken  = 1'b0;
    high_taken = 1'b0;
    for (int unsigned edge_index = 0; edge_index < 2; edge_index++) begin
      low_taken |= recent_write[edge_index] && recent_index[edge_index] == free_low;
      high_taken |= recent_write[edge_index] && recent_index[edge_index] == free_high;
    end
  end

  assign rec_space = free_seen && !(low_taken && high_taken);
  assign rec_index = HitIdxW'(low_taken ? free_high : free_low);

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
