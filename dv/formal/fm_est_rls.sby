# fm_est_rls entry memories: every write lies in the RLS range and bank of the context that
# owns its select cycle, 24 cycles earlier. Two contexts, a 16-row slot pool and a 16-row RLS
# pool per lane, in a small build with RLS enabled for the proof only.
[tasks]
owner
owner_four_lanes

[options]
mode prove

[engines]
abc pdr

[script]
owner: read_slang -D FORMAL fm_pkg.sv fm_ram_1r1w.sv fm_survivor_buf.sv fm_est_rls_recip.sv fm_est_rls_lane.sv fm_est_rls.sv fm_formal_traffic.sv fm_formal_owner.sv fm_est_rls_formal.sv --top fm_est_rls_formal
owner_four_lanes: read_slang -D FORMAL -G GMax=4 fm_pkg.sv fm_ram_1r1w.sv fm_survivor_buf.sv fm_est_rls_recip.sv fm_est_rls_lane.sv fm_est_rls.sv fm_formal_traffic.sv fm_formal_owner.sv fm_est_rls_formal.sv --top fm_est_rls_formal
prep -top fm_est_rls_formal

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
