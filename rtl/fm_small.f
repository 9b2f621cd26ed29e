rtl/fm_pkg.sv
rtl/fm_reset_sync.sv
rtl/fm_ram_1r1w.sv
rtl/fm_ram_1p.sv
rtl/fm_survivor_buf.sv
rtl/fm_est_isi.sv
rtl/fm_est_lms.sv
rtl/fm_est.sv
rtl/fm_branch.sv
rtl/fm_acs_route.sv
rtl/fm_acs_best.sv
rtl/fm_acs.sv
rtl/fm_trig_table.sv
rtl/fm_phase.sv
rtl/fm_smu_trace.sv
rtl/fm_smu.sv
rtl/fm_ingress.sv
rtl/fm_sched.sv
rtl/fm_burst.sv
rtl/fm_control.sv
