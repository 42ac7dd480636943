============
Known issues
============

One line per open issue, with its reason. Runs of ``dv/tests.list`` that start with ``known`` are the
failing cases listed here. ``make test`` runs and reports them without failing.

Targets missed
==============

- Interleaving spurs at or below -70 dBc after 2^17 frames of blind calibration: missed in 79 of 80
  runs. Seed 1 of the small build in single-input mode (0.02 fs) reaches -72.4 dBc. The others: small
  single -40.2 to -67.1, small dual -37.3 to -67.8, large single -28.5 to -52.4, large dual -28.9 to
  -57.2 dBc (``known`` runs of ``cal_spurs_single`` and ``cal_spurs_dual``). After the acquisition
  passes a smooth spatial skew error of up to about 0.02 Ts is left at K = 32 and the tracker closes it
  only slowly, and at BETA_K = 8 the offset loop follows the tone ripple of the mean estimator (offset
  spurs of -54 to -57 dBc; with BETA_K = 12 seed 11 of small dual passes at -77.7 dBc). A tone five
  bins from fs/K (seed 10) never converges. The causes are not fixed.
- Skew RMSE of at most 0.002 Ts on Gaussian input at 2^17 frames: missed. Sampling error left, and the
  block's own estimate (code - 64) x step + d: 0.0067 and 0.030 Ts at K = 4, 0.0040 and 0.0105 Ts at
  K = 8, 0.0117 and 0.034 Ts at K = 16, 0.0254 and 0.033 Ts at K = 32 (``cal_rmse_single``,
  ``cal_rmse_dual``). The best setting found by hand (robust weights, K = 4) reached 0.0010 Ts of sampling
  error within 2^19 frames. The theory model already misses the target at K = 8 (best 0.00203 Ts),
  K = 16 (0.0023) and K = 32 (0.0028) (``make theory``).
- A mode switched back to meets -70 dBc within 1,024 frames only where its context had converged: -75.5
  dBc 574 frames after switching back to single-input mode in the small build. Back to dual-input mode
  -52.4 dBc (small), and -50.0 and -56.7 dBc in the large build (``cal_switch_back``, ``cal_midway``).
- Corner cases: a tone at fs/M, a tone near fs/2, silence, noise only and clipping bursts move a
  converged skew by at most 0.00024 Ts, and the small build in single-input mode stays at -70.4 to
  -79.1 dBc through them. A tone at an odd multiple of fs/(2K) lets some windows qualify and the gain
  loop moves (-48.3 dBc after it). In the other modes the runs start from contexts that miss the spur
  target (``cal_corners_single``, ``cal_corners_dual``).
- Corrector accuracy with skews spread over the whole digital range of plus or minus 0.03 Ts misses
  -70 dBc near 0.24 fs (worst -63.6 dBc, ``static_accuracy``). With the analog trims taking the coarse
  skew (``static_trimmed``) the worst spur is -77.7 dBc, and TRIM_THRESHOLD (0.003 Ts) keeps d inside
  that range in tracking.

Failing tests
=============

- In the large build the scoreboard disagrees with the RTL from the first automatic trim event on, in
  every ``cal_`` target run (spurs, RMSE, switch back, corners, midway) and in ``large cal_irq 1``. The
  small build agrees in every such run. The bit-exact check of automatic events is therefore complete
  only for M = 8, and the large-build figures above come from the stream alone.
- ``param_changes``: after random parameter changes under traffic the model and the RTL part after
  about 26,000 to 30,000 slots (output words and trim codes), both builds.
- ``og_drift`` (small): the offset and gain leakage, 2^-4 of the group mean per window, is below the
  rounding step of one lane's update, so the group mean of g can rest up to 8 LSB from zero. The run
  measures 1.25 LSB against the one-LSB bound of design review row S5, with RTL and model agreeing.
- ``inflight``: in the small build the model sets ``ERR.AUTO_DROPPED`` for a pass whose generation was
  replaced where the RTL makes no request; in the large build the interrupt bits and then the output
  differ after a switch while a pass is in the solver.

Checks not yet in CI
====================

- Coverage and the formal proofs of the commit ring and trim landing are not run. The commit-ring and
  trim properties exist as concurrent assertions in tic_ctx_ring, tic_ctx and tic_trim and run in every
  simulation.
- No top-level test compares a learned trim step with the front end's true step (design review rows R7
  and C3), no run drives a slow skew drift or a long freeze (C4), and no run uses a non-zero
  ``EST_SIGMA2`` (C6).
- ``make synth`` of the whole large build was stopped after 11 minutes in generic optimization. The
  small build and every unit of the large build met 2.35 ns at the slow corner before placement, on
  the sample path and contexts before the calibration plane joined. ``make pnr`` is not set up.

Weaknesses found by reasoning
=============================

- On a trim landing slot, the derivative taps of the landing frame reach the previous frame, taken
  with the old codes but corrected with the new set. The error is second order in the step and limited
  to the lanes next to the frame edge of one frame.
- Both group discontinuity bits are always equal, because the block has one frame valid input.
- The derivative coefficient generator alternates between two solutions and uses the one at its
  200th iteration. The table meets the derivative error limit but is not a minimax optimum.
- The register read path runs from the running mode's select through the working-set mux to
  ``prdata_o`` without a register (worst path of the small build, +506 ps before placement). It will
  need a register or a local copy of the mode when wire delay is added.
