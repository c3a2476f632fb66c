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

# OpenSTA gives every input delay a search tag of its own, and seeding them takes time that grows with the square
# of their number (38 s for 10,000 input bits, 122 s for 20,000). A unit with more input bits than one pass holds
# is therefore timed in passes, each with the input delays of one slice of its inputs and every other constraint
# of the sdc. An input without a delay starts no path, so every path is timed in exactly one pass, or in every
# pass where it starts at a register.
set pass_inputs 8192
set data_inputs [all_inputs -no_clocks]
set passes [expr {max(1, ([llength $data_inputs] + $pass_inputs - 1) / $pass_inputs)}]

# An endpoint counts as unconstrained in a pass where no input of the slice reaches it, so the unconstrained
# endpoints are those of every pass, and the other checks run once on the full set of input delays.
check_setup -verbose -no_input_delay -no_output_delay -multiple_clock -no_clock -loops -generated_clocks
if {$passes > 1} {
  unset_input_delay -clock clk $data_inputs
}

proc select_pass {pass} {
  global passes pass_inputs data_inputs
  if {$passes == 1} {
    return
  }
  read_sdc $::env(KC_SDC)
  set first [expr {$pass * $pass_inputs}]
  set last [expr {$first + $pass_inputs - 1}]
  set others [concat [lrange $data_inputs 0 [expr {$first - 1}]] [lrange $data_inputs [expr {$last + 1}] end]]
  if {[llength $others] > 0} {
    unset_input_delay -clock clk $others
  }
  puts "pass [expr {$pass + 1}] of $passes: input delays on inputs $first to [expr {min($last, [llength $data_inputs] - 1)}]"
}

# every endpoint's worst slack over the passes
set worst_pass 0
set worst_slack ""
array set endpoint_slack {}
array set unconstrained_passes {}
for {set pass 0} {$pass < $passes} {incr pass} {
  select_pass $pass
  set slack [sta::worst_slack_cmd $check]
  if {$worst_slack eq "" || $slack < $worst_slack} {
    set worst_slack $slack
    set worst_pass $pass
  }
  foreach path_end [find_timing_paths -path_delay $check -slack_max 0 -group_path_count 1000000 \
    -endpoint_path_count 1] {
    set endpoint [get_full_name [get_property $path_end endpoint]]
    set slack [get_property $path_end slack]
    if {$slack >= 0} {
      continue
    }
    if {![info exists endpoint_slack($endpoint)] || $slack < $endpoint_slack($endpoint)} {
      set endpoint_slack($endpoint) $slack
    }
  }

  with_output_to_variable text {
    check_setup -verbose -unconstrained_endpoints
  }
  foreach line [split $text "\n"] {
    if {[regexp {^  (\S+)$} $line -> endpoint]} {
      incr unconstrained_passes($endpoint)
    } elseif {$line ne "" && ![regexp {^Warning: There (is|are) [0-9]+ unconstrained endpoints?\.$} $line]} {
      error "unexpected line from check_setup: $line"
    }
  }
}
set unconstrained {}
foreach endpoint [array names unconstrained_passes] {
  if {$unconstrained_passes($endpoint) == $passes} {
    lappend unconstrained $endpoint
  }
}
if {[llength $unconstrained] > 0} {
  puts "Warning: [llength $unconstrained] unconstrained endpoints over every pass."
  foreach endpoint [lsort $unconstrained] {
    puts "  $endpoint"
  }
}

# worst paths, from the pass that holds the worst slack
select_pass $worst_pass
report_checks -path_delay $check -group_path_count 40 -endpoint_path_count 1 -format summary
puts "worst paths in full"
report_checks -path_delay $check -group_path_count 5 -endpoint_path_count 1 -fields {fanout cap slew}

# register to register, apart from the io budget
puts "worst register to register path"
if {[llength [all_registers]] > 0} {
  report_checks -path_delay $check -from [all_registers -clock_pins] -to [all_registers -data_pins] \
    -group_path_count 1 -fields {fanout cap slew}
} else {
  puts "none, the netlist has no register"
}

# totals over every pass
set tns 0.0
foreach endpoint [array names endpoint_slack] {
  set tns [expr {$tns + $endpoint_slack($endpoint)}]
}
puts "failing endpoints: [array size endpoint_slack]"
puts [format "worst slack %s %.1f" $check [sta::time_sta_ui $worst_slack]]
puts [format "tns %s %.1f" $check $tns]
