// Path sorter testbench against the model's reference selection.
module hps_sort_tb;
  import hps_pkg::*;
  import hps_scl_pkg::PenaltyW;

  import "DPI-C" function void tb_sort_set(
    input int index,
    input int live,
    input int metric
  );
  import "DPI-C" function void tb_sort_run();
  import "DPI-C" function int tb_sort_live(input int rank);
  import "DPI-C" function int tb_sort_index(input int rank);
  import "DPI-C" function int tb_sort_metric(input int rank);

  localparam int unsigned Latency = 3;

  typedef struct {
    logic [ListSize-1:0] live;
    logic [ListSize-1:0][CandW-1:0] index;
    logic [ListSize-1:0][PmW-1:0] metric;
  } selection_t;

  logic clk = 1'b0;
  logic rst_n;
  logic flush;
  logic in_valid;
  logic [CandNum-1:0] in_live;
  logic [CandNum-1:0][PmW-1:0] in_metric;
  logic [ListSize-1:0][PmW-1:0] in_base;
  logic [CandNum-1:0][PenaltyW-1:0] in_penalty;
  logic out_valid;
  logic [ListSize-1:0] out_live;
  logic [ListSize-1:0][CandW-1:0] out_index;
  logic [ListSize-1:0][PmW-1:0] out_metric;

  always #1 clk = ~clk;

  hps_sort u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .in_valid  (in_valid),
      .in_live   (in_live),
      .in_metric (in_metric),
      .in_base   (in_base),
      .in_penalty(in_penalty),
      .out_valid (out_valid),
      .out_live  (out_live),
      .out_index (out_index),
      .out_metric(out_metric)
  );

  selection_t expected[$];
  int issued_at[$];
  int cycle = 0;
  int errors = 0;
  int checked = 0;
  int seed = 1;

  always @(posedge clk) cycle++;

  // STIMULUS
  // Parent metrics and penalties come from a narrow range to force ties, from
  // the full range, near the 1023 ceiling, or large enough to saturate. A leaf
  // split leaves one penalty of each pair at zero. Live masks run from none to
  // all sixteen.
  function automatic logic [PmW-1:0] saturate(input logic [PmW-1:0] base,
                                              input logic [PenaltyW-1:0] penalty);
    int sum = int'(base) + int'(penalty);
    return (sum > (1 << PmW) - 1) ? '1 : PmW'(sum);
  endfunction

  task automatic draw();
    int style = $urandom_range(0, 4);
    int density = $urandom_range(0, 16);
    bit leaf = $urandom_range(0, 1) != 0;
    int zero_bit[ListSize];
    for (int path = 0; path < ListSize; path++) begin
      int value;
      case (style)
        0: value = $urandom_range(0, 3);
        1: value = $urandom_range(0, 1023);
        2: value = ($urandom_range(0, 1) != 0) ? 1023 : $urandom_range(990, 1023);
        3: value = $urandom_range(0, 1023);
        default: value = $urandom_range(0, 40);
      endcase
      in_base[path]  = PmW'(value);
      zero_bit[path] = $urandom_range(0, 1);
    end
    for (int index = 0; index < CandNum; index++) begin
      int value;
      case (style)
        0: value = $urandom_range(0, 3);
        1: value = $urandom_range(0, 1023);
        2: value = $urandom_range(0, 40);
        3: value = $urandom_range(0, (1 << PenaltyW) - 1);
        default: value = $urandom_range(0, 40);
      endcase
      if (leaf && (index % 2) == zero_bit[index/2]) value = 0;
      in_penalty[index] = PenaltyW'(value);
      in_metric[index]  = saturate(in_base[index/2], in_penalty[index]);
      in_live[index]    = $urandom_range(0, 15) < density;
    end
  endtask

  function automatic selection_t reference();
    selection_t want;
    for (int index = 0; index < CandNum; index++) begin
      tb_sort_set(index, int'(in_live[index]), int'(in_metric[index]));
    end
    tb_sort_run();
    for (int rank = 0; rank < ListSize; rank++) begin
      want.live[rank]   = 1'(tb_sort_live(rank));
      want.index[rank]  = CandW'(tb_sort_index(rank));
      want.metric[rank] = PmW'(tb_sort_metric(rank));
    end
    return want;
  endfunction

  // CHECK
  always @(negedge clk) begin
    if (rst_n && out_valid) begin
      automatic selection_t want;
      automatic int mismatches = 0;
      if (expected.size() == 0) begin
        $display("ERROR: selection with no input outstanding");
        errors++;
      end else begin
        automatic int waited;
        want   = expected.pop_front();
        waited = cycle - issued_at.pop_front();
        if (waited != Latency) begin
          $display("ERROR: latency %0d", waited);
          mismatches++;
        end
        for (int rank = 0; rank < ListSize; rank++) begin
          if (out_live[rank] != want.live[rank]
              || (want.live[rank] && (out_index[rank] != want.index[rank]
                                      || out_metric[rank] != want.metric[rank]))) begin
            $display("ERROR: rank %0d live %0d index %0d metric %0d, model %0d %0d %0d", rank,
                     out_live[rank], out_index[rank], out_metric[rank], want.live[rank],
                     want.index[rank], want.metric[rank]);
            mismatches++;
          end
        end
        if (mismatches != 0) errors++;
        checked++;
      end
    end
  end

  initial begin
    automatic int count = 20000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cases=%d", count));
    process::self().srandom(seed);
    rst_n = 1'b0;
    flush = 1'b0;
    in_valid = 1'b0;
    in_live = '0;
    in_metric = '0;
    in_base = '0;
    in_penalty = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int index = 0; index < count; index++) begin
      @(negedge clk);
      in_valid = $urandom_range(0, 4) != 0;
      flush = 1'b0;
      if (in_valid) begin
        draw();
        expected.push_back(reference());
        issued_at.push_back(cycle);
      end

      // A flush drops every selection in flight, including this cycle's.
      if ($urandom_range(0, 499) == 0) begin
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
        in_valid = 1'b0;
        expected.delete();
        issued_at.delete();
        repeat (Latency) @(negedge clk);
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (Latency + 2) @(negedge clk);
    if (expected.size() != 0) begin
      $display("ERROR: %0d selections never came out", expected.size());
      errors++;
    end
    $display("%0d passed, %0d failed", checked - errors, errors);
    if (errors != 0) $error("hps_sort_tb: %0d errors", errors);
    $finish;
  end

endmodule
