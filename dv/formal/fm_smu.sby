# fm_smu tail memories and decision ring: every write lies in the slot range, and the bank or
# ring row, of the context that owns its select cycle. Two contexts in a 16-row pool.
[tasks]
owner

[options]
mode prove

[engines]
# dc2 rewrites the AIG before pdr starts, which shortened the tap proof from minutes to seconds
abc dc2; pdr

[script]
read_slang -D FORMAL fm_pkg.sv fm_ram_1r1w.sv fm_survivor_buf.sv fm_smu_trace.sv fm_smu_ring.sv fm_smu.sv fm_formal_traffic.sv fm_formal_owner.sv fm_smu_formal.sv --top fm_smu_formal
prep -top fm_smu_formal
# Bit-level cone of the assertion: sby keeps whole words of a flop or memory, so data
# outside the cone would stay in the model
memory_map
opt -full
techmap
opt -fast

[files]
rtl/fm_pkg.sv
rtl/fm_ram_1r1w.sv
rtl/fm_survivor_buf.sv
rtl/fm_smu_trace.sv
rtl/fm_smu_ring.sv
rtl/fm_smu.sv
dv/formal/fm_formal_traffic.sv
dv/formal/fm_formal_owner.sv
dv/formal/fm_smu_formal.sv
