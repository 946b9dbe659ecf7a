// Step rules shared by the proofs of the LLR arrays and the processing elements.
package hps_scl_step_pkg;
  import hps_pkg::*;
  import hps_scl_pkg::*;

  // A step as hps_scl_seq issues it (the seq task of m199 proves it)
  function automatic logic step_ok(input step_t step);
    return !step.valid
        || (step.stage <= StageW'(NLog2Max)
            && (step.src != SrcBypass || step.stage < StageW'(LaneLog2)));
  endfunction

  // Operands that hps_scl_pe reads in its compute step
  function automatic logic reads_a(input step_t step);
    return step.valid && step.src != SrcBypass;
  endfunction

  function automatic logic reads_b(input step_t step);
    return reads_a(step) && step.stage >= StageW'(LaneLog2);
  endfunction

endpackage
