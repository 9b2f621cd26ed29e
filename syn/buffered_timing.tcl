# Setup timing at the WC corner after the buffering that placement would add, for OpenROAD
foreach lef $::env(FM_LEFS) {
  read_lef $lef
}
foreach lib $::env(FM_LIBS) {
  read_liberty $lib
}
read_verilog $::env(FM_NETLIST)
# Netlists of black-boxed submodules, each from its own run
if {[info exists ::env(FM_LINK_NETLISTS)]} {
  foreach netlist $::env(FM_LINK_NETLISTS) {
    read_verilog $netlist
  }
}
link_design $::env(FM_TOP)
read_sdc $::env(FM_SDC)
set sta_recovery_removal_checks_enabled 0

# Synthesis leaves nets of several hundred loads on one gate, which placement buffers
repair_design -pre_placement -buffer_gain 4.0

report_tns -digits 1
report_wns -digits 1
report_worst_slack -max -digits 1

puts "worst path"
report_checks -path_delay max -group_path_count 1 -fields {fanout} -digits 1

puts "worst register path"
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 1 -fields {fanout} -digits 1

puts "failing paths"
report_checks -path_delay max -group_path_count 5000 -endpoint_path_count 1 \
  -slack_max 0 -fields {fanout} -digits 1

# Port report of a unit for the boundary check. It comes last because it replaces the SDC's port
# delays.
if {[info exists ::env(FM_PORT_REPORT)]} {
  source [file join [file dirname [info script]] port_timing.tcl]
}
