============
Known issues
============

One line per open issue, with its reason. Runs of ``dv/tests.list`` that start with ``known`` are the
failing cases listed here. ``make test`` runs and reports them without failing.

Features not built
==================

- The estimators and loops (tic_msd, tic_qual, tic_solve, tic_track, the offset and gain loops, step
  learning and automatic trim events) are not built. The working-set loop port is idle.
- The 256-frame capture buffer is not built. The RAM wrapper and its macro mapping exist.
- The calibration-plane, snapshot and capture registers answer with PSLVERR, although the
  specification maps them.
- ``IRQ_STATUS`` bits QUAL_LOSS0, QUAL_LOSS1, EST_RANGE, TRIM_RAIL, CAPTURE_DONE and ACQ_DONE have no
  source yet and never set.
- The design-review rows marked *planned* in doc/design_review.rst have no test yet, because their
  units are not built.

Targets not measured or missed
==============================

- Interleaving spurs at or below -70 dBc after 2^17 frames of blind calibration: not measured, because
  the estimators are not built.
- Skew RMSE of at most 0.002 Ts on Gaussian input: the theory model misses it at K = 8 (best
  0.00203 Ts, recommended structure 0.0023), K = 16 (best 0.0023, recommended 0.0026) and K = 32
  (best 0.0028, recommended 0.0030) at 2^17 frames (``make theory``). Only K = 4 meets it.
- Mode switch back within 1,024 frames to the spur target: not measured (needs the estimators).
- Corrector accuracy with skews spread over the whole digital range of plus or minus 0.03 Ts misses
  -70 dBc near 0.24 fs (worst -63.6 dBc, ``known`` runs of static_accuracy in ``make test``). The
  derivative taps use neighbour samples taken at their own skewed instants, which leaves a
  second-order error. With the analog trims taking out the coarse skew (static_trimmed), the worst
  spur is -77.7 dBc.

Checks not yet in CI
====================

- Coverage and the formal proofs of the commit ring and trim landing are not run yet. The commit-ring
  and trim properties exist as concurrent assertions in tic_ctx_ring, tic_ctx and tic_trim and run in
  every simulation.
- 17 of the 30 mutants are drawn, the share of the units built so far. Mutant m013 is waived as
  equivalent in this build by reasoning, not by an eqy proof.
- ``make synth`` on the large build did not finish within 45 minutes and was stopped, so no cell count
  is reported.
- ``make pnr`` (OpenROAD) is not set up, and ``make synth`` reports cells without timing, so
  425 MHz is not shown. Unit timing was only estimated with an unbuffered mapping, in which tic_trim
  and the same-cycle bank write of tic_ctx (one enable to about 7,700 flops) did not close.

Weaknesses found by reasoning
=============================

- ``trim_update_o`` and ``trim_code_o`` are driven through a small mux from registers, not straight
  from a flop, because a switch on a sync slot must strobe in the cycle after that slot.
- On a trim landing slot, the derivative taps of the landing frame reach the previous frame, taken
  with the old codes but corrected with the new set. The error is second order in the step and limited
  to the lanes next to the frame edge of one frame.
- Both group discontinuity bits are always equal, because the block has one frame valid input.
- The derivative coefficient generator alternates between two solutions and uses the one at its
  200th iteration. The table meets the derivative error limit but is not a minimax optimum.
