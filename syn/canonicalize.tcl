# Keep FSM extraction off in hierarchical synthesis as well, whose first synth pass ignores SYNTH_ARGS
setattr -set fsm_encoding {"none"} w:*

# A black-boxed submodule (SYNTH_BLACKBOXES) has no liberty area, and keep_hierarchy -min_cost
# stops without one. Its netlist comes from its own run, so it counts as no gates here. The
# = includes black boxes, which a selection leaves out otherwise.
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach module $::env(SYNTH_BLACKBOXES) {
    setattr -mod -set gate_cost_equivalent 0 =$module
  }
}
