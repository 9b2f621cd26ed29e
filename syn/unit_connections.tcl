# Connections between the units of fm_mlse in one build, for boundary_check.py
#
# Run from the repository root: FM_BUILD=small yosys -c syn/unit_connections.tcl
yosys -import

set build $::env(FM_BUILD)
set top fm_mlse_$build

# Every module that fm_mlse instantiates is a black box, so only the wiring between them is read.
set source [open rtl/fm_mlse.sv]
set units [regexp -all -inline -line {^  (fm_[a-z0-9_]+)(?= #\(| u_)} [read $source]]
close $source
set blackboxes {}
foreach {match unit} $units {
  lappend blackboxes --blackboxed-module $unit
}

yosys read_slang -DSYNTHESIS -f rtl/fm_$build.f --top $top {*}$blackboxes
yosys hierarchy -top $top
yosys flatten
yosys write_json build/boundary/$build.json
