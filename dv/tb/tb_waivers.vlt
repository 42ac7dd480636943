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

// Class members are not followed through handles by the linter, so fields written in one class and read
// in another (the slot records, and the scoreboard and model state the tests poll) are reported as
// undriven or unused.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tic_model_pkg.sv" -match "Signal is not driven, nor used: *"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tic_model_pkg.sv" -match "Signal is not used: *"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tic_tests_pkg.sv" -match "Signal is not used: *"

// Pin samples of which a function reads a few fields, register words of which a check reads a few
// bits, and integer indices are reported as partly unused.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tic_model_pkg.sv" -match "Bits of *"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tic_tests_pkg.sv" -match "Bits of *"

// Reads whose value the scoreboard checks, and switch slots returned by a helper that a test does
// not need, still need a variable to receive the output argument, as does the frequency field that
// $sscanf parses from a spur report line before its level.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tic_tests_pkg.sv" -match "Function variable is not used: 'data'"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tic_tests_pkg.sv" -match "Function variable is not used: 'switch_slot'"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tic_tests_pkg.sv" -match "Function variable is not used: 'freq'"

// The reset pulse waits delays set at run time, which Verilator must schedule as possibly zero.
lint_off -rule ZERODLY -file "*dv/tb/tic_env_stream.svh"
