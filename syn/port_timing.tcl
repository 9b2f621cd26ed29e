# Internal delay at every port of a unit, for boundary_check.py

# Port delays
# Every maximum port delay of the SDC is set to 0, so the slack of a setup path is the period less
# its internal delay, with the capturing register's setup time for a path that ends at one. The
# minimum delays stay, because OpenSTA crashes when an input delay with -reference_pin is
# removed, and only setup is timed here.
set period [get_property [get_clocks clk] period]
set port_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max 0 $port_inputs
set_output_delay -clock clk -max 0 [all_outputs]

proc port_name {port} {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} name
  return $name
}

# Worst delay per output port over the ends of a path search
proc worst_delays {ends_name period path_ends} {
  upvar $ends_name ends
  foreach path_end $path_ends {
    set name [port_name [get_property $path_end endpoint]]
    set delay [expr {$period - [get_property $path_end slack]}]
    if {![dict exists $ends $name] || $delay > [dict get $ends $name]} {
      dict set ends $name $delay
    }
  }
}

set path_limit 1000000
set register_clocks [all_registers -clock_pins]
set register_data [all_registers -data_pins]
set report [open $::env(FM_PORT_REPORT) w]
puts $report "design\t$::env(FM_TOP)"
puts $report "period\t$period"

# Ports
set inputs [dict create]
foreach port $port_inputs {
  dict lappend inputs [port_name $port] $port
}
set outputs [dict create]
foreach port [all_outputs] {
  dict lappend outputs [port_name $port] $port
}
foreach name [dict keys $inputs] {
  puts $report "input\t$name"
}
foreach name [dict keys $outputs] {
  puts $report "output\t$name"
}

# Register to output
set launch {}
worst_delays launch $period [find_timing_paths -from $register_clocks -to [all_outputs] \
  -path_delay max -group_path_count $path_limit -endpoint_path_count 1]
dict for {name delay} $launch {
  puts $report [format "launch\t%s\t%.1f" $name $delay]
}

# Input to register, and straight through to an output
dict for {name bits} $inputs {
  set capture [find_timing_paths -from $bits -to $register_data -path_delay max \
    -group_path_count 1 -endpoint_path_count 1]
  if {[llength $capture] > 0} {
    set delay [expr {$period - [get_property [lindex $capture 0] slack]}]
    puts $report [format "capture\t%s\t%.1f" $name $delay]
  }
  set through {}
  worst_delays through $period [find_timing_paths -from $bits -to [all_outputs] \
    -path_delay max -group_path_count $path_limit -endpoint_path_count 1]
  dict for {output delay} $through {
    puts $report [format "through\t%s\t%s\t%.1f" $name $output $delay]
  }
}

puts $report "end"
close $report
