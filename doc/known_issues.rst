============
Known issues
============

One line per open issue, with its reason. Runs of ``dv/tests.list`` and ``dv/regress.list`` that start
with ``known`` are the failing cases listed here. ``make test`` and ``make regress`` run and report them
without failing.

Targets missed
==============

- Skew RMSE of at most 0.002 Ts on Gaussian input at 2^17 frames (``cal_rmse_single``,
  ``cal_rmse_dual``). The sampling error left is 0.0045 Ts at K = 4, 0.0045 Ts at K = 8, 0.0056 Ts at
  K = 16 and 0.0109 Ts at K = 32 (RMS over the groups of seeds 1 to 6, ``make regress``), 1.18, 1.13,
  1.10 and 1.49 times the tracker theory. The floor of the reset estimator is already 0.0030 to
  0.0058 Ts and the tracker theory 0.0038 to 0.0073 Ts. At K = 32 one spatial mode pair holds 61% of
  the tracker's error, so the RMS over six seeds spreads from 0.73 to 1.30 times the theory (90% of
  sets), and seeds 1 to 6 lie above that range. Over seeds 7 to 30 the residual is 0.0079 Ts, 1.08
  times the theory (``make regress``), and every mode pair agrees with the theory within 14% except the
  slowest, which is 11% above it (doc/estimator.rst, Slowest modes at K = 32). With TRACK_FLOOR 12
  every K holds 0.002 Ts after 2^20 frames.
- The block's own skew estimate, (code - 64) x step + d, is 0.0092 Ts at K = 4, 0.0073 Ts at K = 8,
  0.0077 Ts at K = 16 and 0.0117 Ts at K = 32 (seeds 1 to 6, ``make regress``), 1.1 to 2.0 times the
  sampling error left, against 1.25 times wanted. The RMSE runs keep the reset steps, because learning
  waits for the tracker gain floor (about 5 x 10^5 frames). No rule on the block's estimates does better within 2^17 frames
  at every K and moves every step toward its true step. The only estimate away from the final codes is
  the first acquisition pass, and its error (0.008 to 0.011 Ts) fixes a step only to about 18%. The
  best fixed rule reaches 1.28 and 1.17 times the residual at K = 4 and 8 with 47 of 78 steps nearer
  their true step (doc/estimator.rst, Step information within 2^17 frames).
- A slow skew ramp at the reset TRACK_FLOOR of 12 is not followed (0.0019 Ts of a 0.002 Ts ramp over
  2^16 frames left, ``track_drift_single`` 5). The reset value follows about 0.00012 Ts per 2^16 frames
  with a lag of 0.001 Ts. TRACK_FLOOR 7 follows the ramp in all five drift runs of both builds (lag
  0.00052 to 0.00059 Ts), but it misses -70 dBc in ``cal_spurs_dual`` small seeds 10 and 20 (-65.3 and
  -65.8 dBc) and raises the RMSE residual by 39% to 162%. TRACK_FLOOR 9 leaves 0.0013 to 0.0016 Ts of
  the ramp and a residual of 0.0025 Ts after 2^20 frames, so the reset value stays at 12
  (doc/estimator.rst, Gain floor and drift).
- Corrector accuracy with skews spread over the whole digital range of plus or minus 0.03 Ts misses
  -70 dBc near 0.24 fs (worst -63.6 dBc, ``static_accuracy``). With the analog trims taking the coarse
  skew (``static_trimmed``) the worst spur is -77.7 dBc, and TRIM_THRESHOLD (0.003 Ts) keeps d inside
  that range in tracking.
- ABC's speed script stops on an internal assertion in tic_msd_sums of the large build, so a large
  build that holds tic_msd is mapped with the flow's area script (``syn/config.mk``), and its timing is
  that of an area mapping.
- Layout (``make pnr``, small build): tic_out meets at both corners. tic_ingest (4,732 cells) routed
  with 0 DRC violations and +1146.5 ps of setup slack (WC), but one endpoint misses hold at BC by
  0.2 ps with the reset hold margin of 20 ps. A second run with ``HOLD_SLACK_MARGIN=40`` stopped in
  clock tree synthesis, where the flow's hold repair reached its buffer limit after 1,157 hold
  buffers, so -0.2 ps at BC is the best figure. tic_ctx (about 23,800 cells, laid out from its RTL
  before the working sets were split per lane and before the generation hand-over, with a fixed die of
  125 um for its 4,740 pins) passed placement, clock tree synthesis and global routing and was in its
  second detailed routing pass (7,873 violations, 10.6 GB) when this list was written, so its slack,
  DRC and power figures are not in. The tops are not laid out: their units add up to 709,630 cells in
  the small build, and detailed routing of tic_ctx alone took 10 GB, so neither top fits this machine
  whole.

Checks not yet in CI
====================

- The proof of the landed pair values (``make formal FORMAL_PROOFS=tic_land_pair``, bounded, depth 24)
  passed steps 0 to 22 in 30 minutes and was stopped at 40, so it covers one event only up to S = 4.
  In CI these values rest on random simulation of the proof tops with real loads and held pairs (about
  3,200 per seed). The landing proofs land one fixed pair and load zeros, so the held-pair arithmetic is
  checked in simulation only, and they read tic_ctx and tic_trim without their own assertions, which
  read_slang refuses.
- CI runs every small spur seed, large spur seeds 1, 2, 6, 10, 12, 15 and 20 of each mode and RMSE seed 1.
  The other 26 large spur seeds, RMSE seeds 2 to 30 and the RMSE runs over 2^20 frames run only in
  ``make regress`` (``dv/regress.list``).
- ``make pnr`` and ``make gls`` run outside CI. CI only checks that the layout report script rejects a
  report with a missing section (``make pnr-report-check``).

Weaknesses found by reasoning or by a probe
===========================================

- The skew tracker also runs on the window that holds the start of an input change, when that window
  passes qualification and the next one fails. In ``cal_corners_single`` large 1 this leaves 0.0015 Ts
  RMS of sampling error after the fs/K corner (-77 dBc on its own), and in ``cal_corners_dual`` large 1
  group 1 reaches -72.9 dBc. The offset and gain loops no longer take such a window from loop shift 4
  on, and the same late rule would apply to the tracker.
- ``cal_experiment1`` traces 12 windows, so its independent loop check never reaches the late offset
  and gain loop runs (n of 15 and more). Those are checked by the scoreboard and by ``tic_offgain_tb``.
- ``qual_cases`` small: no decided window has an output power between QUAL_POWER and about six times it,
  so the test's own power-floor check is exercised near its bound only by the large dual-input silence
  case. The scoreboard still compares every ``QUAL_STATUS`` read with the model.
- The offset and gain loops keep a gain of about 1/(n + 1) from n + 1 = 2^SHIFT on for any
  OFFSET_SHIFT or GAIN_SHIFT, but no top-level test runs them at a shift above 1 (``og_loops`` sets 1).
- On a trim landing slot, the derivative taps of the landing frame reach the previous frame, taken
  with the old codes but corrected with the new set. The error is second order in the step and limited
  to the lanes next to the frame edge of one frame.
- Both group discontinuity bits are always equal, because the block has one frame valid input.
- The derivative coefficient generator alternates between two solutions and uses the one at its
  200th iteration. The table meets the derivative error limit but is not a minimax optimum.
- The register file model of the estimator delay assumes active-high enables and write mask, which the
  macro's Liberty file does not state.
