# fm_est_rls entry memories: every write lies in the RLS range and bank of the context that
# owns its select cycle, 26 cycles earlier. Two contexts, a 16-row slot pool and a 64-slot RLS
# pool (16 rows per lane), in a small build with RLS enabled for the proof only.
[tasks]
owner
owner_four_lanes

[options]
owner: mode prove
owner_four_lanes: mode bmc
owner_four_lanes: depth 64

[engines]
# dc2 rewrites the AIG first. pdr then proves the one-column task, which it did not finish
# without the rewrite, and it halves the run time of the bounded one.
owner: abc dc2; pdr
owner_four_lanes: abc dc2; bmc3

[script]
owner: read_slang -D FORMAL fm_pkg.sv fm_ram_1r1w.sv fm_survivor_buf.sv fm_est_rls_recip.sv fm_est_rls_lane.sv fm_est_rls.sv fm_formal_traffic.sv fm_formal_owner.sv fm_est_rls_formal.sv --top fm_est_rls_formal
owner_four_lanes: read_slang -D FORMAL -G GMax=4 fm_pkg.sv fm_ram_1r1w.sv fm_survivor_buf.sv fm_est_rls_recip.sv fm_est_rls_lane.sv fm_est_rls.sv fm_formal_traffic.sv fm_formal_owner.sv fm_est_rls_formal.sv --top fm_est_rls_formal
prep -top fm_est_rls_formal
# No entry or saved-P data reaches a write enable or address, so those memories are cut out
# and their read data left free. Only they are cut, because the address pipelines of the
# lanes are arrays that Yosys also keeps as memories.
delete t:$mem_v2 n:*u_entries* n:*u_saved* %u %i
opt_clean
# Bit-level cone of the assertion, because sby keeps whole words of a flop
memory_map
opt -full
techmap
opt -fast

[files]
rtl/fm_pkg.sv
rtl/fm_ram_1r1w.sv
rtl/fm_survivor_buf.sv
rtl/fm_est_rls_recip.sv
rtl/fm_est_rls_lane.sv
rtl/fm_est_rls.sv
dv/formal/fm_formal_traffic.sv
dv/formal/fm_formal_owner.sv
dv/formal/fm_est_rls_formal.sv
