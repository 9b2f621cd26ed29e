# Memories that synthesis infers in one build, for the flow's 4,096-bit limit
#
# Run from the repository root: FM_BUILD=small yosys -c syn/memory_check.tcl
yosys -import

set build $::env(FM_BUILD)
set top fm_mlse_$build

# The macros are black boxes, as in the flow, so only arrays that Yosys would infer are left.
set macros {
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
  fakeram7_64x21 fakeram7_256x32 fakeram7_2048x39
}
set blackboxes {}
foreach macro $macros {
  lappend blackboxes --blackboxed-module $macro
}

yosys read_slang -DSYNTHESIS -DFM_SYNTH_MACROS -f rtl/fm_$build.f -f syn/fm_macros.f \
  {*}$blackboxes --top $top
yosys hierarchy -top $top
yosys proc
yosys opt_clean

# Merging read registers into the ports does not change a memory's size, and it needs more
# memory than the shared machine has to spare on the large build, so we leave it out.
yosys memory -nomap -nordff
yosys write_json build/memories/$build.json
