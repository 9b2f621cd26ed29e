# fm_timing epoch memories: every write lies in the slot range and bank of the context that owns
# its select cycle. Two contexts in a 16-row pool, the timing epoch on or off per context.
[tasks]
owner

[options]
mode prove

[engines]
abc dc2; pdr

[script]
read_slang -D FORMAL fm_pkg.sv fm_ram_1r1w.sv fm_survivor_buf.sv fm_timing_interp.sv fm_timing.sv fm_formal_traffic.sv fm_formal_owner.sv fm_timing_formal.sv --top fm_timing_formal
prep -top fm_timing_formal
# Bit-level cone of the assertion, as in the phase task
memory_map
opt -full
techmap
opt -fast

[files]
rtl/fm_pkg.sv
rtl/fm_ram_1r1w.sv
rtl/fm_survivor_buf.sv
rtl/fm_timing_interp.sv
rtl/fm_timing.sv
dv/formal/fm_formal_traffic.sv
dv/formal/fm_formal_owner.sv
dv/formal/fm_timing_formal.sv
