# Setup timing of the synthesized netlist at the WC corner, for OpenSTA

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

# Resets are not buffered before placement, so only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

report_tns -digits 1
report_wns -digits 1
report_worst_slack -max -digits 1

puts "worst path"
report_checks -path_delay max -group_path_count 1 -fields {fanout} -digits 1

# A unit synthesized alone sees the SDC's port budgets, so its register-to-register paths are
# given apart from those that start or end at a port
puts "worst register path"
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -group_path_count 1 -fields {fanout} -digits 1

puts "failing paths"
report_checks -path_delay max -group_path_count 5000 -endpoint_path_count 1 \
  -slack_max 0 -fields {fanout} -digits 1
