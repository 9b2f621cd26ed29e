# Flop and RAM bits per unit of one build, read without technology mapping
#
# Run from the repository root: FM_BUILD=small yosys -c syn/unit_storage.tcl
# Memories are counted as opt_clean leaves them, so an array that nothing reads is gone.
yosys -import

set build $::env(FM_BUILD)
set top fm_mlse_$build
set macro_min_bits 4097

yosys read_slang -DSYNTHESIS -f rtl/fm_$build.f --top $top
yosys hierarchy -check -top $top
yosys proc
yosys opt_clean
yosys memory -nomap -nordff

# Unit of a cell from its flattened name, u_control split into its own units
proc unit_of {name} {
  if {[regexp {u_mlse\.(u_control\.)?(u_[A-Za-z0-9_]+)} $name -> control unit]} {
    return $unit
  }
  return other
}

proc cells_of {selection} {
  set listed [tee -q -s result.string select -list {*}$selection]
  set cells {}
  foreach path [split [string trim $listed] "\n"] {
    if {$path eq ""} {
      continue
    }
    set index [string first "/" $path]
    lappend cells [list [string range $path 0 [expr {$index - 1}]] [string range $path [expr {$index + 1}] end]]
  }
  return $cells
}

proc add {array_name unit bits} {
  upvar $array_name totals
  if {![info exists totals($unit)]} {
    set totals($unit) 0
  }
  incr totals($unit) $bits
}

array set flops {}
array set ram_flop {}
array set ram_macro {}
array set ram_count {}
array set array_flop {}
set units {}

# Flops
set flop_types {t:$dff t:$dffe t:$adff t:$adffe t:$aldff t:$aldffe t:$sdff t:$sdffe t:$sdffce t:$dffsr t:$dffsre t:$ff}
foreach cell [cells_of $flop_types] {
  lassign $cell module name
  set unit [unit_of $name]
  add flops $unit [rtlil::get_param -uint $module $name WIDTH]
  lappend units $unit
}

# Arrays behind the RAM wrappers
foreach cell [cells_of {t:$mem_v2 a:src=*fm_ram_1* %i}] {
  lassign $cell module name
  set unit [unit_of $name]
  set bits [expr {[rtlil::get_param -uint $module $name WIDTH] * [rtlil::get_param -uint $module $name SIZE]}]
  if {$bits >= $macro_min_bits} {
    add ram_macro $unit $bits
  } else {
    add ram_flop $unit $bits
  }
  add ram_count $unit 1
  lappend units $unit
}

# Other arrays, which synthesis maps to flops unless they exceed the flow's limit. Constant
# tables that Yosys turned into ROMs are left out.
foreach cell [cells_of {t:$mem_v2 a:src=*fm_ram_1* %d n:$auto$*rom* %d}] {
  lassign $cell module name
  set unit [unit_of $name]
  set bits [expr {[rtlil::get_param -uint $module $name WIDTH] * [rtlil::get_param -uint $module $name SIZE]}]
  add array_flop $unit $bits
  lappend units $unit
  if {$bits >= $macro_min_bits} {
    puts [format "array above the memory limit: %s, %d bits" $name $bits]
  }
}

# Table
set line [string repeat "-" 84]
puts $line
puts [format "%-12s %10s %10s %8s %12s %12s %12s" unit flops arrays rams "ram <= 4096" "ram > 4096" "flop total"]
puts $line
set sum_flops 0
set sum_arrays 0
set sum_count 0
set sum_ram_flop 0
set sum_ram_macro 0
foreach unit [lsort -unique $units] {
  set values {}
  foreach array_name {flops array_flop ram_count ram_flop ram_macro} {
    if {[info exists ${array_name}($unit)]} {
      lappend values [set ${array_name}($unit)]
    } else {
      lappend values 0
    }
  }
  lassign $values unit_flops unit_arrays unit_count unit_ram_flop unit_ram_macro
  set total [expr {$unit_flops + $unit_arrays + $unit_ram_flop}]
  puts [format "%-12s %10d %10d %8d %12d %12d %12d" $unit $unit_flops $unit_arrays $unit_count $unit_ram_flop $unit_ram_macro $total]
  incr sum_flops $unit_flops
  incr sum_arrays $unit_arrays
  incr sum_count $unit_count
  incr sum_ram_flop $unit_ram_flop
  incr sum_ram_macro $unit_ram_macro
}
puts $line
puts [format "%-12s %10d %10d %8d %12d %12d %12d" total $sum_flops $sum_arrays $sum_count $sum_ram_flop $sum_ram_macro [expr {$sum_flops + $sum_arrays + $sum_ram_flop}]]
