# fm_ffe front filter: every write of the per-survivor filter slots lies in the block, state
# range and bank of the context that owns its select cycle, and every write of the sample
# histories and of the shared filter's records and best errors lies in the row of the
# context that owns its issue or select cycle. Two contexts, a 16-row slot pool and two
# filter blocks, with one column or with two, where a shared-filter step can take a single
# issue cycle.
[tasks]
owner
owner_two_columns

[options]
mode prove

[engines]
# dc2 rewrites the AIG before pdr starts, which shortened the tap proof from minutes to seconds
abc dc2; pdr

[script]
owner: read_slang -D FORMAL fm_pkg.sv fm_ram_1r1w.sv fm_survivor_buf.sv fm_ffe_dot.sv fm_ffe_update.sv fm_ffe_shared.sv fm_ffe.sv fm_formal_traffic.sv fm_formal_owner.sv fm_ffe_formal.sv --top fm_ffe_formal
owner_two_columns: read_slang -D FORMAL -G GMax=2 fm_pkg.sv fm_ram_1r1w.sv fm_survivor_buf.sv fm_ffe_dot.sv fm_ffe_update.sv fm_ffe_shared.sv fm_ffe.sv fm_formal_traffic.sv fm_formal_owner.sv fm_ffe_formal.sv --top fm_ffe_formal
prep -top fm_ffe_formal
# Bit-level cone of the assertions: sby keeps whole words of a flop or memory, so filter data
# outside the cone would stay in the model
memory_map
opt -full
techmap
opt -fast

[files]
rtl/fm_pkg.sv
rtl/fm_ram_1r1w.sv
rtl/fm_survivor_buf.sv
rtl/fm_ffe_dot.sv
rtl/fm_ffe_update.sv
rtl/fm_ffe_shared.sv
rtl/fm_ffe.sv
dv/formal/fm_formal_traffic.sv
dv/formal/fm_formal_owner.sv
dv/formal/fm_ffe_formal.sv
