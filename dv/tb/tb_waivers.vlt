`verilator_config

// Testbench classes live in packages, and the environment's package is split over files included
// into it, so no class is named after its file.
lint_off -rule DECLFILENAME -file "*dv/tb/tic_*_pkg.sv"
lint_off -rule DECLFILENAME -file "*dv/tb/tic_env_*.svh"

// Clocking-block variables are tracked apart from the signals they sample and drive, so every
// clocking item is reported as undriven and unused.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tic_tb_if.sv"

// Public fields of the environment classes are read by the tests, not here. Integer arguments that
// only index arrays, and pin samples of which a class reads a few fields, are reported as partly
// unused.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tic_env_*"
