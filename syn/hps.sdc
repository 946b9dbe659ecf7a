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

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
