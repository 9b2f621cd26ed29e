`verilator_config

// Lint waivers, each with its reason

// Package constants and types serve every unit, and a build uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/fm_pkg.sv"

// Package functions take the whole record and read only the fields they need.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fm_pkg.sv" -match "*function variable*"


// Point magnitudes are 0, 8, 17 or 24, so the shift-and-add product reads only bits 4, 3 and 0.
lint_off -rule UNUSEDSIGNAL -file "*rtl/fm_est_rls_lane.sv" -match "*'magnitude'*"

// The release assertion samples rst_ni with $past. The logic uses it only as an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*rtl/fm_reset_sync.sv" -match "*'rst_ni'*"

// Assertions sample the synchronized reset on the clock. The logic uses it only as an asynchronous reset.
lint_off -rule SYNCASYNCNET
