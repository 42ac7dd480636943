`verilator_config

// The unit testbenches drive the reset of the unit directly, and the unit's assertions disable on it
// in clocked properties.
lint_off -rule SYNCASYNCNET -file "*dv/tb/unit/tic_div_tb.sv" -match "*.rst_ni'"
lint_off -rule SYNCASYNCNET -file "*dv/tb/unit/tic_sqrt_tb.sv" -match "*.rst_ni'"
lint_off -rule SYNCASYNCNET -file "*dv/tb/unit/tic_solve_tb.sv" -match "*.rst_ni'"
lint_off -rule SYNCASYNCNET -file "*dv/tb/unit/tic_track_tb.sv" -match "*.rst_ni'"
lint_off -rule SYNCASYNCNET -file "*dv/tb/unit/tic_solve_track_tb.sv" -match "*.rst_ni'"

// The models take whole request and state structs and read only the fields that their formulas use
// (the start pulse, the count and valid flags, and the means).
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/unit/tic_cal_model_pkg.sv" -match "Bits of function variable are not used: *"

// The shared testbench checks results only. The ring values that the tracker model returns are
// checked by the tracker's own testbench.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/unit/tic_solve_track_tb.sv" -match "Function variable is not used: '*ring'"
