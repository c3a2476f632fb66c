# Hierarchical mapping buffers a net only inside the module that drives it, so a net that fans out into other
# modules (a write select that reaches every macro of a bank) leaves synthesis unbuffered. The flow buffers such
# nets only after global placement, so the netlist is buffered here, before placement, to be timed as it will be
# built.
read_lef $::env(KC_TECH_LEF)
foreach lef $::env(KC_LEFS) {
  read_lef $lef
}
foreach lib $::env(KC_LIBS) {
  read_liberty $lib
}
read_verilog $::env(KC_NETLIST)
link_design $::env(KC_TOP)

set ::env(KC_PRE_LAYOUT) 1
read_sdc $::env(KC_SDC)

# The repair times the netlist, and OpenSTA seeds input delays in time that grows with the square of their number
# (see syn/sta.tcl), so a netlist with more input bits than one timing pass holds is buffered without them.
set data_inputs [all_inputs -no_clocks]
if {[llength $data_inputs] > 8192} {
  unset_input_delay -clock clk $data_inputs
}
repair_design -pre_placement
write_verilog $::env(KC_OUTPUT)
