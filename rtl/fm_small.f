rtl/fm_pkg.sv
rtl/fm_reset_sync.sv
rtl/fm_ram_1r1w.sv
rtl/fm_ram_1p.sv
