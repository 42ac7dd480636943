`verilator_config

// Only the RTL is measured, so the testbench carries no line or branch points. Its cover properties and
// covergroups still count.
coverage_off -file "*dv/tb/*"

// Counters inserted into the combinational blocks of the commit and trim path keep Verilator from
// splitting the false loops through switch_take_next and through the next working set that the trim
// unit's tracking check reads, which the plain build does. This only costs simulation speed.
lint_off -rule UNOPTFLAT -file "*rtl/tic_ctx.sv"
lint_off -rule UNOPTFLAT -file "*rtl/tic_trim.sv"
