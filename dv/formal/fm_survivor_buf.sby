# Copy-on-select of fm_survivor_buf against one tracked source. Unbounded runs (abc pdr,
# k-induction) did not finish within the target's time, so every task is bounded.
[tasks]
small
ram_small
two_columns
timing_small_full
ffe_stage_small

[options]
mode bmc
small: depth 30
ram_small: depth 30
two_columns: depth 26
timing_small_full: depth 34
ffe_stage_small: depth 34

[engines]
# bitwuzla was the fastest engine on the flop buffers, but took over eight minutes on the RAM
# task, where ABC's bmc3 after dc2 is used. With the 224-bit record only bitwuzla, helped by the
# wrapper's intermediate assertions, finished in time.
small: smtbmc bitwuzla
ram_small: abc dc2; bmc3
two_columns: smtbmc bitwuzla
timing_small_full: smtbmc bitwuzla
ffe_stage_small: smtbmc bitwuzla

[script]
small: read_slang -D FORMAL -G GMax=1 -G InStage=2 -G StateBits=2 fm_pkg.sv fm_ram_1r1w.sv fm_survivor_buf.sv fm_survivor_buf_formal.sv --top fm_survivor_buf_formal
ram_small: read_slang -D FORMAL -G GMax=1 -G InStage=2 -G StateBits=2 -G RamBuffers=1 fm_pkg.sv fm_ram_1r1w.sv fm_survivor_buf.sv fm_survivor_buf_formal.sv --top fm_survivor_buf_formal
two_columns: read_slang -D FORMAL -G GMax=2 -G InStage=6 -G StateBits=2 fm_pkg.sv fm_ram_1r1w.sv fm_survivor_buf.sv fm_survivor_buf_formal.sv --top fm_survivor_buf_formal
# fm_timing's input stage, where the source line is only two entries deep, with its 224-bit
# source record
timing_small_full: read_slang -D FORMAL -G GMax=1 -G InStage=11 -G StateBits=224 -G RamBuffers=1 fm_pkg.sv fm_ram_1r1w.sv fm_survivor_buf.sv fm_survivor_buf_formal.sv --top fm_survivor_buf_formal
# fm_ffe's input stage with its RAM buffers, at the abstract state, because its 496-bit
# source record did not finish within the target's time
ffe_stage_small: read_slang -D FORMAL -G GMax=1 -G InStage=6 -G StateBits=2 -G RamBuffers=1 fm_pkg.sv fm_ram_1r1w.sv fm_survivor_buf.sv fm_survivor_buf_formal.sv --top fm_survivor_buf_formal
prep -top fm_survivor_buf_formal

[files]
rtl/fm_pkg.sv
rtl/fm_ram_1r1w.sv
rtl/fm_survivor_buf.sv
dv/formal/fm_survivor_buf_formal.sv
