# fm_acs: slot ownership of the metric and valid memories, two contexts in a 16-row pool, and
# the induction step of the stored spread levels, valid closure and metric update for 2-state
# trellises, uncoded or coded without TRAIN steps (one context, 4-row pool). abc pdr did not
# finish on the ownership tasks, and a spread task is one step of an induction, so all are
# bounded.
[tasks]
spread_step
spread_step_coded
owner
owner_two_columns

[options]
mode bmc
spread_step: depth 21
spread_step_coded: depth 21
owner: depth 40
owner_two_columns: depth 40

[engines]
abc bmc3

[script]
spread_step: read_slang -D FORMAL -G Contexts=1 -G Slots=4 -G NMax=1 -G Uncoded=1 -G FreeStart=1 -G CheckOwner=0 fm_pkg.sv fm_ram_1r1w.sv fm_acs_route.sv fm_acs_best.sv fm_sova_select.sv fm_acs.sv fm_formal_traffic.sv fm_formal_owner.sv fm_acs_formal.sv --top fm_acs_formal
spread_step_coded: read_slang -D FORMAL -G Contexts=1 -G Slots=4 -G NMax=1 -G CodedTrain=0 -G FreeStart=1 -G CheckOwner=0 fm_pkg.sv fm_ram_1r1w.sv fm_acs_route.sv fm_acs_best.sv fm_sova_select.sv fm_acs.sv fm_formal_traffic.sv fm_formal_owner.sv fm_acs_formal.sv --top fm_acs_formal
owner: read_slang -D FORMAL -G CheckSpread=0 fm_pkg.sv fm_ram_1r1w.sv fm_acs_route.sv fm_acs_best.sv fm_sova_select.sv fm_acs.sv fm_formal_traffic.sv fm_formal_owner.sv fm_acs_formal.sv --top fm_acs_formal
owner_two_columns: read_slang -D FORMAL -G GMax=2 -G CheckSpread=0 fm_pkg.sv fm_ram_1r1w.sv fm_acs_route.sv fm_acs_best.sv fm_sova_select.sv fm_acs.sv fm_formal_traffic.sv fm_formal_owner.sv fm_acs_formal.sv --top fm_acs_formal
prep -top fm_acs_formal

[files]
rtl/fm_pkg.sv
rtl/fm_ram_1r1w.sv
rtl/fm_acs_route.sv
rtl/fm_acs_best.sv
rtl/fm_sova_select.sv
rtl/fm_acs.sv
dv/formal/fm_formal_traffic.sv
dv/formal/fm_formal_owner.sv
dv/formal/fm_acs_formal.sv
