# One clock at 320 MHz, ASAP7 units in picoseconds

set clk_period 3125
set input_max 1000
set input_min 50
set output_max 1000
set output_min 50

create_clock -name clk -period $clk_period [get_ports clk]

set inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $input_max $inputs
set_input_delay -clock clk -min $input_min $inputs

# A unit synthesized alone keeps 1,000 ps before each input for the logic of the unit that
# drives it. The inputs below come straight from a flop of that unit, or one gate after it, so
# they get the delay of a flop and a gate instead: fm_regs registers the active configuration,
# fm_egress derives status_room from its status counters, and fm_phase registers sel_eps.
set registered_inputs {
  fm_control {active_cfg* status_room*}
  fm_ffe {sel_eps*}
}
set registered_max 150
set unit_name ""
foreach variable {DESIGN_NAME FM_TOP} {
  if {$unit_name eq "" && [info exists ::env($variable)]} {
    set unit_name $::env($variable)
  }
}
set block_top [expr {$unit_name eq "" || [string match fm_mlse_* $unit_name]}]
if {[dict exists $registered_inputs $unit_name]} {
  foreach pattern [dict get $registered_inputs $unit_name] {
    set_input_delay -clock clk -max $registered_max [get_ports $pattern]
  }
}
if {!$block_top && [llength [get_ports -quiet rst_n]] > 0} {
  set_input_delay -clock clk -max $registered_max [get_ports rst_n]
}

# A unit laid out alone (make pnr FM_UNIT=...) takes its inputs from flops of the neighbouring
# units, which hang on the same clock tree. We therefore time their earliest change from the
# clock's arrival at one of the unit's own flops. Otherwise, once the clock is propagated, the
# hold check charges the whole insertion delay to every input that reaches a RAM macro directly.
if {!$block_top} {
  set unit_flops [get_cells -hierarchical -filter "ref_name =~ *DFF*"]
  if {[llength $unit_flops] > 0} {
    set reference [get_pins [get_full_name [lindex $unit_flops 0]]/CLK]
    set_input_delay -clock clk -min $input_min -reference_pin $reference $inputs
  }
}

set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# The block's rst_n has its delays like every other input, but it only reaches the asynchronous
# inputs of the reset synchronizer, whose output is timed. In a unit rst_n is that output, a flop
# of fm_reset_sync, so it keeps the registered delay above and its recovery checks.
if {$block_top} {
  set_false_path -from [get_ports rst_n]
}
