# fm_ffe front filter: every write of the per-survivor filter slots lies in the block, state
# range and bank of the context that owns its select cycle, and every write of the sample
# histories and of the shared filter's records and best errors lies in the row of the
# context that owns its issue or select cycle. Two contexts, a 16-row slot pool and two
# filter blocks.
[tasks]
owner

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL fm_pkg.sv fm_ram_1r1w.sv fm_survivor_buf.sv fm_ffe_dot.sv fm_ffe_update.sv fm_ffe_shared.sv fm_ffe.sv fm_formal_traffic.sv fm_formal_owner.sv fm_ffe_formal.sv --top fm_ffe_formal
prep -top fm_ffe_formal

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
