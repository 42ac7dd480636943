`verilator_config

// The checkers and proof tops observe a few fields of the unit structs they are given.
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/tic_*_check.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/tic_*_proof.sv"

// A proof has no reset before its first cycle, so the reset of the proof tops counts its cycles from
// a declared initial value.
lint_off -rule PROCASSINIT -file "*dv/formal/tic_formal_reset.sv"

// The proof tops' reset is asynchronous in the units and sampled on the clock by the reset
// assumption.
lint_off -rule SYNCASYNCNET -file "*dv/formal/tic_formal_sim.sv"
