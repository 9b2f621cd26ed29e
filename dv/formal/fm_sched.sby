# fm_sched: round-robin bound, select-bus spacing and step spacing. abc pdr proves the
# round-robin bound after a dc2 rewrite. It did not finish on the spacing tasks within the
# target's time, so they are bounded, and they run several times faster on bitwuzla than on
# abc bmc3.
[tasks]
fairness_small
spacing_small
spacing_tiny

[options]
fairness_small: mode prove
spacing_small: mode bmc
spacing_small: depth 16
spacing_tiny: mode bmc
spacing_tiny: depth 20

[engines]
# dc2 rewrites the AIG before pdr starts, without which pdr did not finish
fairness_small: abc dc2; pdr
spacing_small: smtbmc bitwuzla
spacing_tiny: smtbmc bitwuzla

[script]
fairness_small: read_slang -D FORMAL -G ContextCount=8 -G StateCount=16 -G Columns=1 -G CheckSpacing=0 fm_pkg.sv fm_sched.sv fm_sched_formal.sv --top fm_sched_formal
spacing_small: read_slang -D FORMAL -G ContextCount=8 -G StateCount=16 -G Columns=1 -G CheckFairness=0 fm_pkg.sv fm_sched.sv fm_sched_formal.sv --top fm_sched_formal
spacing_tiny: read_slang -D FORMAL -G ContextCount=4 -G StateCount=4 -G Columns=2 -G CheckFairness=0 fm_pkg.sv fm_sched.sv fm_sched_formal.sv --top fm_sched_formal
prep -top fm_sched_formal

[files]
rtl/fm_pkg.sv
rtl/fm_sched.sv
dv/formal/fm_sched_formal.sv
