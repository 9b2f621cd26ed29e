rtl/fm_pkg.sv
rtl/fm_reset_sync.sv
rtl/fm_ram_1r1w.sv
rtl/fm_ram_1p.sv
rtl/fm_survivor_buf.sv
rtl/fm_est_isi.sv
rtl/fm_est_lms.sv
rtl/fm_est_rls_recip.sv
rtl/fm_est_rls_lane.sv
rtl/fm_est_rls.sv
rtl/fm_est.sv
rtl/fm_branch.sv
rtl/fm_acs_route.sv
rtl/fm_acs_best.sv
rtl/fm_acs_compare.sv
rtl/fm_acs_select.sv
rtl/fm_acs.sv
rtl/fm_trig_table.sv
rtl/fm_timing_interp.sv
rtl/fm_timing.sv
rtl/fm_ffe_dot.sv
rtl/fm_ffe_update.sv
rtl/fm_ffe_shared.sv
rtl/fm_ffe.sv
rtl/fm_phase.sv
rtl/fm_smu_trace.sv
rtl/fm_smu_ring.sv
rtl/fm_smu.sv
rtl/fm_sova_select.sv
rtl/fm_sova_update.sv
rtl/fm_sova_buf.sv
rtl/fm_sova.sv
rtl/fm_ingress.sv
rtl/fm_sched.sv
rtl/fm_burst_job.sv
rtl/fm_burst_status.sv
rtl/fm_burst.sv
rtl/fm_control.sv
rtl/fm_regs_axil.sv
rtl/fm_regs_pending.sv
rtl/fm_regs_active.sv
rtl/fm_regs_check.sv
rtl/fm_regs_stats.sv
rtl/fm_regs_core.sv
rtl/fm_regs_err.sv
rtl/fm_regs.sv
rtl/fm_egress.sv
rtl/fm_mlse.sv
rtl/fm_mlse_small.sv
