// Selections seen in the path state of the decoder core, read by its testbench.
package hps_scl_trace_pkg;
  import hps_pkg::*;

  typedef struct packed {
    logic [CandNum-1:0] offered;  // live candidates of the offer
    logic [ListSize-1:0] live;
    logic [ListSize-1:0][CandW-1:0] index;
    logic [ListSize-1:0][PmW-1:0] metric;  // after the selection
    logic [PmBaseW-1:0] base_before;
    logic [PmBaseW-1:0] base_after;
  } split_t;

  split_t splits[$];  // selections of the current decode

endpackage
