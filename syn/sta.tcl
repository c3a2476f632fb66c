# standard cells first, so that the sdc is read in their units
foreach lib $::env(KC_LIBS) {
  read_liberty $lib
}

read_verilog $::env(KC_NETLIST)
link_design kc_alpm
read_sdc $::env(KC_SDC)

set check $::env(KC_CHECK)

check_setup -verbose

# worst paths
report_checks -path_delay $check -group_path_count 40 -endpoint_path_count 1 -format summary
report_checks -path_delay $check -group_path_count 5 -endpoint_path_count 1 -fields {fanout cap slew}

# totals
set failing [find_timing_paths -path_delay $check -slack_max 0 -group_path_count 1000000 \
  -endpoint_path_count 1]
puts "failing endpoints: [llength $failing]"
report_worst_slack -$check -digits 1
report_tns -$check -digits 1
