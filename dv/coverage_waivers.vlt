`verilator_config

// Only the RTL is measured, so the testbench carries no line or branch points. Its cover properties and
// covergroups still count.
coverage_off -file "*dv/tb/*"

// Counters inserted into the combinational blocks of the commit and trim path keep Verilator from
// splitting the loop through switch_take_next, which the plain build does. This only costs simulation
// speed.
lint_off -rule UNOPTFLAT -file "*rtl/tic_ctx.sv"
