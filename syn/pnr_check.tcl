# run by the flow's "make run" on a finished layout, so every variable of syn/config.mk and of the platform is set
source $::env(SCRIPTS_DIR)/util.tcl

set unit $::env(DESIGN_NAME)
set results $::env(RESULTS_DIR)
set required_period 2500

set failures {}
proc fail { message } {
  lappend ::failures $message
  puts "FAIL: $message"
}

proc section { title } {
  puts ""
  puts "== $title"
}

proc env_or { name default } {
  if { [info exists ::env($name)] && $::env($name) != "" } {
    return $::env($name)
  }
  return $default
}

# an sdc file read by stand-ins for the commands that matter here, so that constraints are seen as written
proc read_sdc_commands { file } {
  set reader [interp create]
  $reader eval {
    set clocks {}
    set input_min {}
    set input_max {}
    set output_min {}
    set output_max {}
    set false_paths {}

    proc get_ports { args } { return [lindex $args end] }
    proc get_pins { args } { return [lindex $args end] }
    proc get_clocks { args } { return [lindex $args end] }
    proc get_cells { args } { return [lindex $args end] }
    proc get_nets { args } { return [lindex $args end] }
    proc unknown { args } { return "" }

    proc create_clock { args } {
      set period [lindex $args [expr { [lsearch -exact $args -period] + 1 }]]
      lappend ::clocks $period
    }

    # a delay given without -min or -max applies to both
    proc port_delay { direction args } {
      set ports [lindex $args end]
      set min [expr { [lsearch -exact $args -min] >= 0 }]
      set max [expr { [lsearch -exact $args -max] >= 0 }]
      if { !$min && !$max } {
        set min 1
        set max 1
      }
      foreach port $ports {
        if { $min } {
          lappend ::${direction}_min $port
        }
        if { $max } {
          lappend ::${direction}_max $port
        }
      }
    }
    proc set_input_delay { args } { port_delay input {*}$args }
    proc set_output_delay { args } { port_delay output {*}$args }

    proc set_false_path { args } { lappend ::false_paths $args }
  }
  $reader eval [list source $file]
  set result {}
  foreach name { clocks input_min input_max output_min output_max false_paths } {
    dict set result $name [$reader eval [list set $name]]
  }
  interp delete $reader
  return $result
}

# both corners as the flow defines them
source_env_var_if_exists PLATFORM_TCL
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $results/6_final.odb

# The sign-off constraints are the source sdc. KC_PRE_LAYOUT stays unset, so recovery and removal of the
# asynchronous clear pins are timed.
if { [info exists ::env(KC_PRE_LAYOUT)] } {
  unset ::env(KC_PRE_LAYOUT)
}
read_sdc $::env(SDC_FILE)
if { [file exists $::env(PLATFORM_DIR)/derate.tcl] } {
  source $::env(PLATFORM_DIR)/derate.tcl
}
source $::env(PLATFORM_DIR)/setRC.tcl
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

set block [ord::get_db_block]

# size
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getType] == "BLOCK" } {
    incr macros
  } elseif { ![is_physical_only_master $master] } {
    incr cells
  }
}
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_area [expr { double([$core dx]) * [$core dy] / $dbu / $dbu }]
set utilization [expr { [rsz::utilization] * 100 }]

section "size"
puts [format "cells %d, macros %d, core area %.0f um2, utilization %.1f%%" $cells $macros $core_area $utilization]

# routing
section "routing"
set unrouted {}
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in { POWER GROUND } } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    lappend unrouted [$net getName]
  }
}
foreach name $unrouted {
  puts "unrouted net: $name"
}
puts "unrouted signal nets: [llength $unrouted]"
if { [llength $unrouted] > 0 || ![$block designIsRouted 1] } {
  fail "[llength $unrouted] signal nets are not routed"
}

# the router's own count, from its report and, as a cross-check, the last count in its log
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
set drc_count "missing"
if { [file exists $drc_report] } {
  set stream [open $drc_report]
  set drc_count [regexp -all -line {^\s*violation type:} [read $stream]]
  close $stream
  puts "router violations in [file tail $drc_report]: $drc_count"
  if { $drc_count != 0 } {
    fail "the router reports $drc_count violations"
  }
} else {
  fail "the router's violation report [file tail $drc_report] is missing"
}
set route_log $::env(LOG_DIR)/5_2_route.log
if { [file exists $route_log] } {
  set stream [open $route_log]
  set counts [regexp -all -inline -line {Number of violations = ([0-9]+)} [read $stream]]
  close $stream
  if { [llength $counts] > 0 } {
    set last [lindex $counts end]
    puts "last violation count in [file tail $route_log]: $last"
    if { $last != 0 } {
      fail "the router's log ends with $last violations"
    }
  }
}

# constraints
section "constraints"
set clocks [all_clocks]
if { [llength $clocks] != 1 } {
  fail "[llength $clocks] clocks are defined, one is expected"
}
foreach clock $clocks {
  set period [get_property $clock period]
  puts "clock [get_name $clock]: period $period ps"
  if { abs($period - $required_period) > 0.001 } {
    fail "clock [get_name $clock] has a period of $period ps, not $required_period ps"
  }
}

# port delays as the constraints hold them after reading
set written [file join [env_or KC_PNR_DIR $results] pnr_check.sdc]
write_sdc -no_timestamp $written
set sdc [read_sdc_commands $written]
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  lappend data_inputs [get_full_name $port]
}
set outputs {}
foreach port [all_outputs] {
  lappend outputs [get_full_name $port]
}
set missing 0
foreach { ports direction } [list $data_inputs input $outputs output] {
  foreach bound { min max } {
    set constrained {}
    foreach port [dict get $sdc ${direction}_$bound] {
      dict set constrained $port 1
    }
    foreach port $ports {
      if { ![dict exists $constrained $port] } {
        puts "no $bound $direction delay: $port"
        incr missing
      }
    }
  }
}
puts "data inputs [llength $data_inputs], outputs [llength $outputs], missing port delays $missing"
if { $missing > 0 } {
  fail "$missing port delays are missing"
}

# the constraints that the flow itself timed against must carry no exception of the synthesized netlist
set flow_sdc [read_sdc_commands $results/6_final.sdc]
foreach period [dict get $flow_sdc clocks] {
  if { abs($period - $required_period) > 0.001 } {
    fail "the flow's final sdc has a clock period of $period ps"
  }
}
foreach exception [dict get $flow_sdc false_paths] {
  if { [lsearch -exact $exception -to] >= 0 } {
    fail "the flow's final sdc holds a false path to endpoints: $exception"
  }
}

# timing
section "timing"
set slacks {}
foreach { corner bound check } { WC max setup BC min hold BC max setup WC min hold } {
  set slack [sta::worst_slack -$bound -corner $corner]
  dict set slacks $check$corner $slack
  puts [format "%s slack at %s: %.1f ps" $check $corner $slack]
  if { $slack < 0 } {
    fail [format "%s slack at %s is %.1f ps" $check $corner $slack]
  }
}
puts "failing setup endpoints: [sta::endpoint_violation_count max]"
puts "failing hold endpoints: [sta::endpoint_violation_count min]"

foreach { corner bound } { WC max BC min BC max WC min } {
  section "worst $bound path at $corner"
  report_checks -path_delay $bound -scenes $corner -format full_clock_expanded -fields { slew cap fanout } \
    -digits 1
}

# recovery and removal of the synchronized reset, part of the totals above
set clear_pins [all_registers -async_pins]
section "asynchronous clear pins: [llength $clear_pins]"
if { [llength $clear_pins] > 0 } {
  foreach { corner bound } { WC max BC min } {
    report_checks -path_delay $bound -scenes $corner -to $clear_pins -format end -digits 1
  }
}

section "electrical checks, reported only"
report_check_types -max_slew -max_capacitance -max_fanout -violators

# result
section "result"
set seconds [env_or KC_PNR_SECONDS -]
set peak [env_or KC_PNR_PEAK_MB -]
set size [env_or KC_PNR_SIZE full]
set verdict [expr { [llength $failures] == 0 ? "pass" : "fail" }]
set row [format "%-18s %-7s %7d %6d %9.0f %5.1f %9.1f %9.1f %9.1f %9.1f %8d %5s %7s %8s  %s" \
  $unit $size $cells $macros $core_area $utilization [dict get $slacks setupWC] [dict get $slacks holdBC] \
  [dict get $slacks setupBC] [dict get $slacks holdWC] [llength $unrouted] $drc_count $seconds $peak $verdict]
puts $row
if { [info exists ::env(KC_PNR_ROW)] } {
  set stream [open $::env(KC_PNR_ROW) w]
  puts $stream $row
  close $stream
}
foreach message $failures {
  puts "failed: $message"
}
puts "result: $verdict"
if { $verdict != "pass" } {
  exit 1
}
