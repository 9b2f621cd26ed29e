# fm_est_rls entry memories: every write lies in the RLS range and bank of the context that
# owns its select cycle, 24 cycles earlier. Two contexts, a 16-row slot pool and the large
# build's RLS pool, in a small build with RLS enabled for the proof only. abc pdr did not finish
# in 24 minutes, so both tasks are bounded.
[tasks]
owner
owner_four_lanes

[options]
mode bmc
owner: depth 64
owner_four_lanes: depth 64

[engines]
abc bmc3

[script]
owner: read_slang -D FORMAL fm_pkg.sv fm_ram_1r1w.sv fm_survivor_buf.sv fm_est_rls_recip.sv fm_est_rls_lane.sv fm_est_rls.sv fm_formal_traffic.sv fm_formal_owner.sv fm_est_rls_formal.sv --top fm_est_rls_formal
owner_four_lanes: read_slang -D FORMAL -G GMax=4 fm_pkg.sv fm_ram_1r1w.sv fm_survivor_buf.sv fm_est_rls_recip.sv fm_est_rls_lane.sv fm_est_rls.sv fm_formal_traffic.sv fm_formal_owner.sv fm_est_rls_formal.sv --top fm_est_rls_formal
prep -top fm_est_rls_formal
# No entry or P data reaches a write enable or address, so the memories are cut out and their
# read data left free. Kept, they would be mapped to half a million flops.
delete *fm_ram_1r1w*/t:$mem_v2
opt_clean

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
