// The sequencer of the decoder core loads the CRC window of a node with
// information bits only while the order table is ready (m72). hps_scl_seq
// and hps_scl_crc are connected as hps_scl connects them: both take the same
// start, the sequencer takes the flush and the dead decode, and the CRC unit
// the drop, their OR. Every other input is free, the kind of a start among
// them, as is the start state, with the reset asserted in the first cycle.
// A UCI start makes the table ready at once, so its nodes issue without
// waiting for the walk.
module hps_scl_seq_table_check
  import hps_pkg::*;
  import hps_scl_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            start,
    input logic                            flush,
    input logic                            dead,
    input logic    [   NLog2W-1:0]         start_n_log2,
    input logic    [       AW-1:0]         start_a,
    input kind_e                           start_kind,
    input node_t                           node_head,
    input logic                            node_valid,
    input logic                            split_done,
    input store_t  [ ListSize-1:0]         store,
    input logic                            store_change
);

  logic node_pop;
  logic table_ready;
  step_t step_read;
  step_t step_cross;
  step_t step_compute;
  step_t step_output;
  step_t step_sum;
  step_t step_penalty;
  node_t node_out;
  combine_t combine;
  logic busy;
  logic done;
  logic running;
  window_t window;
  logic [ListSize-1:0][CrcW-1:0] syndrome;
  logic settling;

  hps_scl_seq u_seq (
      .clk, .rst_n, .start, .flush, .start_n_log2, .node_head, .node_valid, .node_pop,
      .table_ready, .split_done, .dead, .step_read, .step_cross, .step_compute, .step_output,
      .step_sum, .step_penalty, .node_out, .combine, .busy, .done, .running
  );

  hps_scl_crc u_crc (
      .clk, .rst_n, .start,
      .flush(flush || dead),
      .start_a, .start_kind, .table_ready, .step_read,
      .node (node_out),
      .window, .store, .store_change, .syndrome, .settling
  );

  // RESET AT THE START
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  always_comb if (first) assume (!rst_n);

  // The step of a node with information bits issues only while the table is
  // ready, and no clear of the table leaves such a step in the read stage.
  logic issue_ok;
  logic load_ok;

  // The sequencer's states SeqRun and SeqGap, by their codes
  localparam logic [2:0] SeqRun = 3'd2;
  localparam logic [2:0] SeqGap = 3'd3;

  assign issue_ok = !((u_seq.state == SeqRun || u_seq.state == SeqGap)
                      && u_seq.current.info_count != '0) || table_ready;
  assign load_ok = !(step_read.valid && step_read.sink != SinkStore && node_out.info_count != '0)
                   || table_ready;

  always_comb begin
    if (!first) begin
      a_issue : assert (issue_ok);
      a_load : assert (load_ok);
    end
  end

endmodule
