// Consumer-list model of the decode table, marking the records not yet walked.
module hps_srch_formal_lists #(
    parameter  int unsigned Jobs     = 2,
    parameter  int unsigned Entries  = 2,
    parameter  int unsigned OrdinalW = 2,
    localparam int unsigned JobIdxW  = $clog2(Jobs),
    localparam int unsigned EntIdxW  = $clog2(Entries),
    localparam int unsigned NodeW    = JobIdxW + OrdinalW,
    localparam int unsigned Nodes    = 1 << NodeW,
    localparam int unsigned CountW   = NodeW + 1
) (
    input logic clk,
    input logic rst_n,

    // INTAKE AND LOOKUPS
    input logic                accept,
    input logic [ JobIdxW-1:0] accept_job,
    input logic                lookup_valid,  // a lookup in the commit stage
    input logic [ JobIdxW-1:0] lookup_job,
    input logic [OrdinalW-1:0] lookup_ord,

    // DECODE TABLE
    input logic               commit_alloc,
    input logic               commit_append,
    input logic [EntIdxW-1:0] commit_entry,   // entry allocated or appended to
    input logic [  NodeW-1:0] commit_node,
    input logic [Entries-1:0] freed,          // entries that are free after this edge
    input logic               walk_list,      // the walk counts the record at walk_node
    input logic [EntIdxW-1:0] walk_entry,
    input logic [  NodeW-1:0] walk_node,

    output logic [  Nodes-1:0]              member,         // on a list, not yet walked
    output logic [  Nodes-1:0][EntIdxW-1:0] member_entry,
    output logic [  Nodes-1:0][ CountW-1:0] rank,           // place in its list since allocation
    output logic [Entries-1:0][ CountW-1:0] first_rank,     // rank of the first record not walked
    output logic [Entries-1:0][ CountW-1:0] next_rank,      // rank of the next record appended
    output logic [   Jobs-1:0][ OrdinalW:0] ord_floor,      // above every ordinal the job used
    output logic [Entries-1:0][ CountW-1:0] entry_records,
    output logic [   Jobs-1:0][ CountW-1:0] job_records
);

  localparam int unsigned Ordinals = 1 << OrdinalW;

  // MARKS AND RANKS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      member <= '0;
      for (int node = 0; node < Nodes; node++) begin
        member_entry[node] <= '0;
        rank[node] <= '0;
      end
      first_rank <= '0;
      next_rank  <= '0;
      ord_floor  <= '0;
    end else begin
      if (walk_list) begin
        member[walk_node] <= 1'b0;
        first_rank[walk_entry] <= first_rank[walk_entry] + 1'b1;
      end

      for (int node = 0; node < Nodes; node++) begin
        if (freed[member_entry[node]]) begin
          member[node] <= 1'b0;
        end
      end
      for (int entry = 0; entry < Entries; entry++) begin
        if (freed[entry]) begin
          first_rank[entry] <= '0;
          next_rank[entry]  <= '0;
        end
      end

      if (commit_alloc || commit_append) begin
        member[commit_node] <= 1'b1;
        member_entry[commit_node] <= commit_entry;
      end
      if (commit_alloc) begin
        rank[commit_node] <= '0;
        first_rank[commit_entry] <= '0;
        next_rank[commit_entry] <= CountW'(1);
      end
      if (commit_append) begin
        rank[commit_node] <= next_rank[commit_entry];
        next_rank[commit_entry] <= next_rank[commit_entry] + 1'b1;
      end

      // ORDINALS
      if (lookup_valid) begin
        ord_floor[lookup_job] <= lookup_ord + 1'b1;
      end
      if (accept) begin
        ord_floor[accept_job] <= '0;
      end
    end
  end

  // RECORDS PER ENTRY AND PER JOB
  always_comb begin
    entry_records = '0;
    job_records   = '0;
    for (int node = 0; node < Nodes; node++) begin
      if (member[node]) begin
        entry_records[member_entry[node]] = entry_records[member_entry[node]] + 1'b1;
      end
    end
    for (int job = 0; job < Jobs; job++) begin
      for (int ordinal = 0; ordinal < Ordinals; ordinal++) begin
        if (member[job*Ordinals+ordinal]) begin
          job_records[job] = job_records[job] + 1'b1;
        end
      end
    end
  end

endmodule
