# fm_acs: slot ownership of the metric and valid memories, two contexts in a 16-row pool, and
# the induction step of the stored spread levels, valid closure and metric update (one
# context, 4-row pool) for trellises of 2 states (D = 1) and of up to 4 states (D = 2, with M
# up to 2 so that a step fits in 22 cycles). A spread task is one step of an induction from a
# free start, issued in the first cycle after reset, so it is bounded at the depth that holds
# that step. The TRAIN task checks that TRAIN steps after INIT keep every valid metric equal,
# coded trellises included. The two-column ownership task lets INIT take either bank, so the
# first steps write both banks within its shorter depth.
[tasks]
spread_step_coded
spread_step_four_states
train_step_coded
owner
owner_two_columns

[options]
spread_step_coded: mode bmc
spread_step_coded: depth 21
spread_step_four_states: mode bmc
spread_step_four_states: depth 22
train_step_coded: mode bmc
train_step_coded: depth 22
owner: mode bmc
owner: depth 40
owner_two_columns: mode bmc
owner_two_columns: depth 32

[engines]
# dc2 rewrites the AIG before it is unrolled, which cut the run time of the ownership tasks
# by half or more. On the TRAIN task bitwuzla was as fast and used less process time.
spread_step_coded: abc dc2; bmc3
spread_step_four_states: abc dc2; bmc3
train_step_coded: smtbmc bitwuzla
owner: abc dc2; bmc3
owner_two_columns: abc dc2; bmc3

[script]
spread_step_coded: read_slang -D FORMAL -G SingleStep=1 -G Contexts=1 -G Slots=4 -G NMax=1 -G CodedTrain=0 -G FreeStart=1 -G CheckOwner=0 fm_pkg.sv fm_ram_1r1w.sv fm_acs_route.sv fm_acs_best.sv fm_acs_compare.sv fm_sova_select.sv fm_acs_select.sv fm_acs.sv fm_formal_traffic.sv fm_formal_owner.sv fm_acs_formal.sv --top fm_acs_formal
spread_step_four_states: read_slang -D FORMAL -G SingleStep=1 -G Contexts=1 -G Slots=4 -G NMax=2 -G MMax=2 -G CodedTrain=0 -G FreeStart=1 -G CheckOwner=0 fm_pkg.sv fm_ram_1r1w.sv fm_acs_route.sv fm_acs_best.sv fm_acs_compare.sv fm_sova_select.sv fm_acs_select.sv fm_acs.sv fm_formal_traffic.sv fm_formal_owner.sv fm_acs_formal.sv --top fm_acs_formal
train_step_coded: read_slang -D FORMAL -G SingleStep=1 -G Contexts=1 -G Slots=4 -G NMax=2 -G MMax=2 -G TrainEqual=1 -G FreeStart=1 -G CheckOwner=0 fm_pkg.sv fm_ram_1r1w.sv fm_acs_route.sv fm_acs_best.sv fm_acs_compare.sv fm_sova_select.sv fm_acs_select.sv fm_acs.sv fm_formal_traffic.sv fm_formal_owner.sv fm_acs_formal.sv --top fm_acs_formal
owner: read_slang -D FORMAL -G CheckSpread=0 fm_pkg.sv fm_ram_1r1w.sv fm_acs_route.sv fm_acs_best.sv fm_acs_compare.sv fm_sova_select.sv fm_acs_select.sv fm_acs.sv fm_formal_traffic.sv fm_formal_owner.sv fm_acs_formal.sv --top fm_acs_formal
owner_two_columns: read_slang -D FORMAL -G GMax=2 -G FreeStart=1 -G FreeBank=1 -G CheckSpread=0 fm_pkg.sv fm_ram_1r1w.sv fm_acs_route.sv fm_acs_best.sv fm_acs_compare.sv fm_sova_select.sv fm_acs_select.sv fm_acs.sv fm_formal_traffic.sv fm_formal_owner.sv fm_acs_formal.sv --top fm_acs_formal
prep -top fm_acs_formal
# Bit-level cone of the ownership assertions: sby keeps whole words of a flop or memory, so
# the metrics and SOVA rivals would stay in the model
owner: memory_map
owner_two_columns: memory_map
owner: opt -full
owner_two_columns: opt -full
owner: techmap
owner_two_columns: techmap
owner: opt -fast
owner_two_columns: opt -fast

[files]
rtl/fm_pkg.sv
rtl/fm_ram_1r1w.sv
rtl/fm_acs_route.sv
rtl/fm_acs_best.sv
rtl/fm_acs_compare.sv
rtl/fm_sova_select.sv
rtl/fm_acs_select.sv
rtl/fm_acs.sv
dv/formal/fm_formal_traffic.sv
dv/formal/fm_formal_owner.sv
dv/formal/fm_acs_formal.sv
