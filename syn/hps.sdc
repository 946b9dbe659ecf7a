# CLOCK
# Times are in ps, the unit of the ASAP7 standard-cell libraries.
set clock_period 1667
create_clock -name clk -period $clock_period [get_ports clk]

# PORT DELAYS
# The logic on the other side of a port is taken to sit on the same clock
# tree, so port delays count from the clock at one register of this design
# rather than from the clock port. A neighbour gets a quarter of the period.
set data_inputs [all_inputs -no_clocks]
set register_clocks [get_pins -of_objects [all_registers -edge_triggered -cells] \
  -filter "direction == input && is_register_clock == 1"]
set reference_pin [lindex $register_clocks 0]

set input_max [expr {0.25 * $clock_period}]
set input_min 20
set output_max [expr {0.25 * $clock_period}]
set output_min -20

set_input_delay -clock clk -reference_pin $reference_pin -max $input_max $data_inputs
set_input_delay -clock clk -reference_pin $reference_pin -min $input_min $data_inputs
set_output_delay -clock clk -reference_pin $reference_pin -max $output_max [all_outputs]
set_output_delay -clock clk -reference_pin $reference_pin -min $output_min [all_outputs]

# DECODER CORE BUDGETS
# The units of the decoder core are laid out one by one. A signal that
# crosses between two of them through logic on either side gets one split of
# the period: it must reach the sink's port by the arrival below, which is
# the sink's input delay, and the source sees the rest of the period as its
# output delay. Each entry names the port at the source and at the sink, and
# a port that no unit of a run has is skipped.
set core_budgets {
  280  {step_output step_sum step_penalty}
  300  {out_valid sel_valid}
  340  {step_compute}
  350  {step_read step_cross step_write node_out node combine
        llr_own_valid llr_own_stage ps_own_valid ps_own_stage
        result_q leaf_penalty_q zero_sum_q one_sum_q alpha leaf_penalty zero_sum one_sum
        head node_head table_ready}
  400  {head_valid node_valid}
  417  {busy done running}
  500  {fork_busy}
  550  {syndrome}
  600  {split_done store_change}
  640  {cand_penalty in_penalty}
  650  {cand_valid in_valid}
  700  {node_pop pop}
  1000 {start flush dead drop sort_flush latch}
  1300 {cand_live in_live cand_metric in_metric result wr_data}
}

foreach {arrival names} $core_budgets {
  foreach name $names {
    set inputs [get_ports -quiet $name -filter "direction == input"]
    set outputs [get_ports -quiet $name -filter "direction == output"]
    if {[llength $inputs] > 0} {
      set_input_delay -clock clk -reference_pin $reference_pin -max $arrival $inputs
    }
    if {[llength $outputs] > 0} {
      set_output_delay -clock clk -reference_pin $reference_pin -max \
        [expr {$clock_period - $arrival}] $outputs
    }
  }
}

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
