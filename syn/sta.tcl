# standard cells first, so that the sdc is read in their units
foreach lib $::env(KC_LIBS) {
  read_liberty $lib
}

# the top netlist and, for a top built from separate netlists, those of its children
foreach netlist $::env(KC_NETLIST) {
  read_verilog $netlist
}
set top kc_alpm
if { [info exists ::env(KC_TOP)] } {
  set top $::env(KC_TOP)
}
link_design $top

# the netlist has no reset tree yet, see the reset exception in the sdc
set ::env(KC_PRE_LAYOUT) 1
read_sdc $::env(KC_SDC)

set check $::env(KC_CHECK)

check_setup -verbose

# worst paths
report_checks -path_delay $check -group_path_count 40 -endpoint_path_count 1 -format summary
puts "worst paths in full"
report_checks -path_delay $check -group_path_count 5 -endpoint_path_count 1 -fields {fanout cap slew}

# register to register, apart from the io budget
puts "worst register to register path"
report_checks -path_delay $check -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 1 -fields {fanout cap slew}

# totals
puts "failing endpoints: [sta::endpoint_violation_count $check]"
report_worst_slack -$check -digits 1
report_tns -$check -digits 1
