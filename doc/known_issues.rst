============
Known issues
============

One line per open issue, with its reason. Runs of ``dv/tests.list`` that start with ``known`` are the
failing cases listed here. ``make test`` runs and reports them without failing.

Targets missed
==============

- Interleaving spurs at or below -70 dBc after 2^17 frames of blind calibration, reset settings: every
  small-build run meets it (worst -71.5 dBc single, -70.9 dBc dual), and the large build misses in 7 of
  40 runs: single seeds 5, 10, 13 and 18 (-69.6, -59.0, -67.1, -63.5 dBc) and dual seeds 8, 10 and 20
  (-69.4, -59.9, -59.9 dBc) (``cal_spurs_single``, ``cal_spurs_dual``). Every test tone sits on a bin of
  the 8192-point FFT, so at K = 32 it has a whole number of cycles per window in every channel. The
  recursive mean and power estimators are then read at the same tone phase at every decision, and their
  ripple stays in the offsets and gains as a fixed spatial error that no loop gain removes. Running the
  offset and gain loops on the window sums S1 and S2 removes that error (large single seed 5 reached
  -82.1 dBc in a trial) but lets the ripple of other tones through at a fixed loop gain (small build 36
  of 40), so it needs a gain schedule like the tracker's and was not adopted. Feeding the loops with the
  window average of A and P instead removed the fixed error in a second trial (the seven large misses
  reached -65.8 to -83.0 dBc, every small run -75.8 dBc or better), but its half-window delay made the
  loops at the higher gains of ``og_loops`` and ``og_drift`` miss their accuracy checks and turned four
  passing large runs into misses, so it was not adopted either. The half window of delay pushes loops
  that are already near their stability edge past it. A third trial read an extrapolation from the last
  three window averages, which settles as fast as today's read wherever BETA_K exceeds the window's log2
  size. It passed ``og_loops`` and ``og_drift`` and brought large single seeds 5, 10, 13 and 18 and dual
  seed 8 inside the target (every small run -76.3 dBc or better), but single seeds 2 and 6 and dual seeds
  2 and 12 fell to -58.1 to -66.7 dBc. In each of those the tracker leaves a skew mode of 0.002 to
  0.004 Ts, which today's gain error of the same mode happens to cancel, so the read waits for a
  tracker that removes those modes. Tones within about fs/(KW) of an odd
  multiple of fs/(2K) fail the variance-spread check in every window and are never calibrated (large
  dual seeds 10 and 20 at K = 16).
- Skew RMSE of at most 0.002 Ts on Gaussian input at 2^17 frames: missed. Sampling error left 0.0020 and
  0.0124 Ts (K = 4, two groups), 0.0051 Ts (K = 8), 0.0056 and 0.0064 Ts (K = 16), 0.0126 Ts (K = 32);
  the block's own estimates 0.0039 to 0.0135 Ts (``cal_rmse_single``, ``cal_rmse_dual``). On this input
  every tracker update moves d past TRIM_THRESHOLD, the event's landing clears C, and the next update
  waits 2^(BETA_K + 2) eligible slots, so only a few updates run in 2^17 frames. The theory model misses
  the target as well at K = 8 (best 0.00203 Ts), K = 16 (0.0023) and K = 32 (0.0028) (``make theory``).
- Corner cases move a converged skew by at most 0.0019 Ts (a tone at an odd multiple of fs/(2K) in the
  large build) and by at most 0.00045 Ts in the small build. In the small build the spurs measured
  after a tone near fs/2, silence and clipping bursts miss -70 dBc (-58.6 to -69.3 dBc), in the large
  build they miss after every corner (-36.7 to -58.4 dBc), mostly as offset and gain spurs
  (``cal_corners_single``, ``cal_corners_dual``).
- In the large build's drift run the lag, freeze and release checks pass, but the spurs after the ramp
  and after the freeze miss -70 dBc (-63.8 and -63.9 dBc), offset spurs of the window-periodic tone of
  the first bullet (``track_drift_single`` large 1).
- A slow skew ramp at the reset TRACK_FLOOR of 12 is not followed (0.0019 Ts of a 0.002 Ts ramp left,
  ``track_drift_single`` 5); the floor of 6 used by the other drift runs follows it.
- Corrector accuracy with skews spread over the whole digital range of plus or minus 0.03 Ts misses
  -70 dBc near 0.24 fs (worst -63.6 dBc, ``static_accuracy``). With the analog trims taking the coarse
  skew (``static_trimmed``) the worst spur is -77.7 dBc, and TRIM_THRESHOLD (0.003 Ts) keeps d inside
  that range in tracking.
- Timing at 2.35 ns (``make synth``, slow corner, before placement). The small build has 579,531
  cells and a worst slack of -137.1 ps (total -9,141 ps, 229 endpoints), measured before the last
  change of tic_track's error unit and of tic_trim. The failing paths are the accumulator loops of
  tic_og_est (-137.1 ps, 97 endpoints) and tic_msd_acc (-99.9 ps, 78 endpoints): a shift select, the
  compression of the update and a 48-bit carry chain of about 1.9 ns back into the register. tic_msd
  alone meets with 246.5 ps to spare, so the flat top maps those adders worse than the unit run, and the
  loop needs a split carry or hierarchical synthesis, neither tried yet. Also failing in the top were
  tic_trim's step registers from tic_ctx's mode copies (-40.9 ps, since given local copies; tic_trim
  alone now meets by 264.5 ps small and 182.1 ps large), tic_qual's variance sum from its mode flag
  (-37.4 ps), tic_track's power pair add (-28.9 ps, since removed: tic_track alone meets by 324.6 ps
  small and 372.7 ps large) and tic_og_loop (-1.6 ps). tic_trim's tracking check now starts at
  tic_ctx's working set after the slot, a path between units that only the top's synthesis times. The
  whole large build did not finish synthesis in 75 minutes. Of its units tic_qual, tic_csr, tic_out,
  tic_ingest, tic_ctx, tic_fdcorr, tic_solve, tic_track, tic_trim, tic_calseq (88.3 ps, port to port),
  tic_div and tic_sqrt meet 2.35 ns, and tic_msd (synthesis stopped after 47 minutes) and tic_offgain
  were not timed at the large size.

Failing tests
=============

- ``qual_cases`` large: the offsets carry the spatial ripple of the first bullet above when the
  silence case starts, so silence keeps power above QUAL_POWER and fails only the variance ratio.

Checks not yet in CI
====================

- The proof of the landed pair values (``make formal FORMAL_PROOFS=tic_land_pair``, bounded, depth 24)
  passed steps 0 to 22 in 30 minutes and was stopped at 40, so it covers one event only up to S = 4.
  In CI these values rest on random simulation of the proof tops with real loads and held pairs (about
  3,200 per seed). The landing proofs land one fixed pair and load zeros, so the held-pair arithmetic is
  checked in simulation only, and they read tic_ctx and tic_trim without their own assertions, which
  read_slang refuses.
- ``make pnr`` is not set up.

Weaknesses found by reasoning
=============================

- An automatic event's acceptance (no event busy, no apply pending) is judged on the state before
  slot k - 1, where the specification says after it, so a landing or an apply taken on slot k - 1
  would refuse a request the specification accepts. This was found by reading the RTL, and no test
  places the two on those slots yet.
- The held pairs of an automatic event use the steps from before edge k. The reference model uses the
  steps after that edge's register writes, so a step write completing exactly at edge k would differ.
  No test writes a step there.

- On a trim landing slot, the derivative taps of the landing frame reach the previous frame, taken
  with the old codes but corrected with the new set. The error is second order in the step and limited
  to the lanes next to the frame edge of one frame.
- Both group discontinuity bits are always equal, because the block has one frame valid input.
- The derivative coefficient generator alternates between two solutions and uses the one at its
  200th iteration. The table meets the derivative error limit but is not a minimax optimum.
