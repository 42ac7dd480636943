`verilator_config

// Package constants serve every unit, so a single build leaves some of them unused.
lint_off -rule UNUSEDPARAM -file "*rtl/tic_pkg.sv"

// The synchronizer chain shifts on the clock and its last stage is the block's asynchronous reset.
// Assertions that disable on that reset are also counted here as synchronous uses.
lint_off -rule SYNCASYNCNET -file "*rtl/tic_rst_sync.sv"

// The synchronizer's assertions sample the reset input on the clock.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'"

// The fakeram models share one file and keep the platform's module names.
lint_off -rule DECLFILENAME -file "*dv/tb/tic_fakeram_models.sv"

// The recursive estimators clear on the restart flag alone, and only the window sums beside them
// use the first-slot flag of the terms.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tic_og_est.sv" -match "*'terms_i'*"
