[options]
mode prove
depth 20

[engines]
smtbmc yices

[script]
read_slang --no-synthesis-define -DFORMAL -DTIC_SMALL tic_pkg.sv tic_ctx_ring.sv tic_ring_rule_check.sv tic_formal_reset.sv tic_ring_core_proof.sv --top tic_ring_core_proof
prep -top tic_ring_core_proof

[files]
rtl/tic_pkg.sv
rtl/tic_ctx_ring.sv
dv/formal/tic_ring_rule_check.sv
dv/formal/tic_formal_reset.sv
dv/formal/tic_ring_core_proof.sv
