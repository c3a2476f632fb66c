# times in ps, capacitances in fF, as in the asap7 standard cell libraries
set clk_period 2500

create_clock -name clk -period $clk_period [get_ports clk]

# io budget
# a neighbouring block uses 20% of the cycle on either side, its fastest clock-to-output at the
# fast corner is taken as 100 ps and the receiving flop's hold requirement as zero
set io_max [expr {0.2 * $clk_period}]
set input_min 100
set output_min 0

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# reset
# rst_n is asynchronous to clk where it enters the reset synchronizer, at the top and in the
# synchronizer alone. Every other block receives the synchronized reset on rst_n, timed against
# the io budget.
set reset_async [expr {[current_design] in {kc_alpm kc_rst_sync}}]

# The synchronized reset reaches every asynchronous clear as one unbuffered net until placement,
# so the timing of the synthesized netlist (syn/sta.tcl sets KC_PRE_LAYOUT) leaves out its recovery
# and removal. The layout flow does not set the variable and times the reset tree it builds.
set pre_layout [info exists ::env(KC_PRE_LAYOUT)]

if {$reset_async || $pre_layout} {
  set_false_path -from [get_ports rst_n]
}
if {$pre_layout} {
  set_false_path -to [all_registers -async_pins]
}
