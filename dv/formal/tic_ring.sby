[options]
mode bmc
depth 24

[engines]
smtbmc yices

[script]
# The sequencer and the trim unit are read without their own assertions, which keeps the working
# sets out of the model (the proof ties their data to zero), and the ring is read with its own.
read_slang --no-synthesis-define -DFORMAL -DTIC_SMALL --blackboxed-module tic_ctx --blackboxed-module tic_trim tic_pkg.sv tic_esq.sv tic_copy_reg.sv tic_ctx_ring.sv tic_ctx.sv tic_trim_auto.sv tic_trim_prep.sv tic_trim_learn.sv tic_trim.sv tic_formal_env.sv tic_ring_rule_check.sv tic_formal_reset.sv tic_ring_proof.sv --top tic_ring_proof
setparam -unset FREE_ALL -unset FREE_EVENT -unset MODE_COPIES -unset COPY_STATUS -unset COPY_WORK -unset COPY_LINK -unset COPY_SKEW -unset c -unset m -unset l tic_ring_proof/t:tic_ctx
setparam -unset PREP_W -unset PREP_LOAD -unset m -unset l tic_ring_proof/t:tic_trim
delete =tic_ctx =tic_trim
read_slang -DTIC_SMALL --blackboxed-module tic_ctx_ring tic_pkg.sv tic_esq.sv tic_copy_reg.sv tic_ctx_ring.sv tic_ctx.sv tic_trim_auto.sv tic_trim_prep.sv tic_trim_learn.sv tic_trim.sv --top tic_ctx --top tic_trim
setparam -unset HOLD_W -unset AGE_W -unset HOLD_LOAD -unset AGE_MAX tic_ctx/t:tic_ctx_ring
delete =tic_ctx_ring
read_slang --no-synthesis-define -DFORMAL -DTIC_SMALL tic_pkg.sv tic_ctx_ring.sv --top tic_ctx_ring
hierarchy -check -top tic_ring_proof
prep -top tic_ring_proof

[files]
rtl/tic_pkg.sv
rtl/tic_esq.sv
rtl/tic_copy_reg.sv
rtl/tic_ctx_ring.sv
rtl/tic_ctx.sv
rtl/tic_trim_auto.sv
rtl/tic_trim_prep.sv
rtl/tic_trim_learn.sv
rtl/tic_trim.sv
dv/formal/tic_formal_env.sv
dv/formal/tic_ring_rule_check.sv
dv/formal/tic_formal_reset.sv
dv/formal/tic_ring_proof.sv
