[options]
# Unbounded on the small build (8 lanes) for S = 1 to 5, any watched channel and any held pair. The
# pair is fixed for the run, loads carry zeros and only software moves and calibration resets are
# driven, so the held-pair arithmetic and automatic events are left to simulation. Bounded model
# checking reaches only the first event at a depth that finishes, because a move is checked 15 + S
# steps after its request.
mode prove

[engines]
abc pdr

[script]
# The sequencer and the trim unit are read without their own assertions, which keeps their copies
# of the banks out of the model. The ring is read without its own as well, because tic_ring_core
# and tic_ring prove them.
read_slang --no-synthesis-define -DFORMAL -DTIC_SMALL --blackboxed-module tic_ctx --blackboxed-module tic_trim tic_pkg.sv tic_esq.sv tic_copy_reg.sv tic_ctx_ring.sv tic_ctx.sv tic_trim_auto.sv tic_trim_prep.sv tic_trim_learn.sv tic_trim.sv tic_formal_env.sv tic_land_check.sv tic_formal_reset.sv tic_land_proof.sv --top tic_land_proof
setparam -unset FREE_ALL -unset FREE_EVENT -unset MODE_COPIES -unset COPY_STATUS -unset COPY_WORK -unset COPY_LINK -unset COPY_SKEW -unset c -unset m -unset l tic_land_proof/t:tic_ctx
setparam -unset PREP_W -unset PREP_LOAD -unset m -unset l tic_land_proof/t:tic_trim
delete =tic_ctx =tic_trim
read_slang -DTIC_SMALL tic_pkg.sv tic_esq.sv tic_copy_reg.sv tic_ctx_ring.sv tic_ctx.sv tic_trim_auto.sv tic_trim_prep.sv tic_trim_learn.sv tic_trim.sv --top tic_ctx --top tic_trim
hierarchy -check -top tic_land_proof
prep -top tic_land_proof
flatten

# The x arms that proc leaves in the working-set muxes would become free inputs on every step. They are
# resolved to the other arm, as synthesis resolves them.
opt_expr -mux_undef
opt_clean

# PAIRS ONLY
chformal -remove c:u_check.a_strobe_when_ready c:u_check.a_strobe_not_early c:u_check.a_move_refused_busy c:u_check.a_land_on_slot c:u_check.a_land_only_on_slot c:u_check.a_land_commit
opt_clean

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
dv/formal/tic_land_check.sv
dv/formal/tic_formal_reset.sv
dv/formal/tic_land_proof.sv
