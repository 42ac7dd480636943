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
  K = 16 and 0.0107 Ts at K = 32 (RMS over the groups of seeds 1 to 6, ``make regress``). The floor of
  the reset estimator is already 0.0030 to 0.0058 Ts and the tracker theory 0.0038 to 0.0073 Ts, so
  the residual is 1.18, 1.13, 1.10 and 1.47 times the theory. At K = 32 the excess is a bow in the
  slowest spatial modes (seeds 1, 2 and 5 at 0.011 to 0.018 Ts), and its cause is not established
  (doc/estimator.rst, Start of tracking).
- The block's own skew estimate, (code - 64) x step + d, is 0.0092 Ts at K = 4, 0.0073 Ts at K = 8,
  0.0077 Ts at K = 16 and 0.0116 Ts at K = 32 (seeds 1 to 6, ``make regress``), 1.1 to 2.0 times the
  sampling error left against 1.25 times wanted. Learning waits for the tracker gain floor, which the
  reset settings reach after about 5 x 10^5 frames, so the RMSE runs keep the reset steps and their
  error of up to 20% of a step per code from 64. Single tracking steps are too weak against the
  tracker's noise on Gaussian input to learn the steps sooner (doc/estimator.rst, Step learning).
- A slow skew ramp at the reset TRACK_FLOOR of 12 is not followed (0.0019 Ts of a 0.002 Ts ramp over
  2^16 frames left, ``track_drift_single`` 5). TRACK_FLOOR 7 follows it in all five drift runs of both
  builds (lag 0.00050 to 0.00059 Ts) and meets 73 of the 80 spur runs on the RTL before the loop and
  tracker changes, but it raises the RMSE residual by 15 to 41% (doc/estimator.rst, Gain floor and
  drift). The reset value stays at 12, which follows about 0.00012 Ts per 2^16 frames, until the
  spur and RMSE runs are repeated at 7 on the present RTL.
- Corrector accuracy with skews spread over the whole digital range of plus or minus 0.03 Ts misses
  -70 dBc near 0.24 fs (worst -63.6 dBc, ``static_accuracy``). With the analog trims taking the coarse
  skew (``static_trimmed``) the worst spur is -77.7 dBc, and TRIM_THRESHOLD (0.003 Ts) keeps d inside
  that range in tracking.
- Timing of the large build at 2.35 ns (``make synth-assembled-large``). Each unit of tic_top is
  synthesized alone and the top is assembled from the unit netlists, so that every path between units
  is timed. The small build assembled this way meets with +390.8 ps, no failing and no unconstrained
  endpoint (``make synth-assembled-small``), with tic_calseq on the present RTL and the other units on
  the RTL before the loop, tracker start and window-sum changes. The large build has not been
  assembled, because tic_ctx of the large build had not finished synthesis after 45 minutes on the
  shared machine, and tic_msd of the large build misses alone (below). Every other large unit timed
  alone meets: tic_ingest +1376.6 ps, tic_offgain +153.2 ps, tic_fdcorr +680.9 ps, tic_out +1395.1 ps,
  tic_qual +342.2 ps, tic_calseq +421.3 ps and tic_trim +82.9 ps (present RTL), tic_csr (area only)
  (``make synth-large TOP=<unit>``). The unit constraints give every port a fifth of the period
  outside the unit on both sides, so these figures do not bound the paths between units.
- tic_msd of the large build misses alone at -377.9 ps, -963,458 ps over 3,552 endpoints, in the
  flow's area mapping (``make synth-large TOP=tic_msd``, commit a784474, 76 minutes, 3.9 GB). Every
  failing path starts at ``acc_flags_q`` of tic_msd_est and ends in the accumulator registers of the
  lanes: one decode of the flags drives 288 to 297 loads through single buffers (1.1 ns on one net).
  The fix, not made, is to decode the flags one slot earlier and hold a registered copy of the decoded
  enables in every lane, which keeps the latency.
- Ports that break the budget rule of the specification (Builds and clock), from the unit runs of the
  small build on commit a784474: tic_trim drives ``auto_status_o`` 1112 ps after the clock edge, part of
  it through logic from ``ctx_link_i``, tic_ctx drives ``ctx_next_o`` 529 ps after the edge and also
  through logic from ``cmd_i``, tic_qual drives ``status_o`` 637 ps (880 ps in the large build),
  tic_offgain drives ``snapshot_o`` 497 ps and tic_msd drives ``snapshot_o`` 473 ps after the edge.
  Whether their receivers (tic_calseq, tic_csr and tic_trim) take these ports straight into registers
  was not checked, so these are the paths between units most likely to fail in the assembled tops.
- ABC's speed script stops on an internal assertion in tic_msd_sums of the large build (``make
  synth-large TOP=tic_msd``, after 37 minutes), so a large build that holds tic_msd is mapped with the
  flow's area script (``syn/config.mk``), and its timing is that of an area mapping.
- Layout: only tic_out of the small build is laid out (``make pnr``). tic_trim of the small build
  (30,302 cells, ``make pnr PNR_UNITS=tic_trim``) had finished clock tree synthesis (3,996 um^2 of cells,
  42.2% utilization, under 1 GB of memory per step) and global routing after two hours on the shared
  machine when this list was written, so its slack, DRC and power figures are not in, and tic_ingest, which reached detailed routing before, was
  not run again. The tops are not laid out: their units add up to more than 500,000 cells in the small
  build, and about 60,000 ASAP7 cells take 18 GB to route, so neither top fits this machine whole.

Failing tests
=============

- ``qual_cases`` large: the silence case of group 1 fails only the variance ratio, where the test expects
  the lag ratio and the power floor. The loops hold the group mean of the offsets at zero, so the
  converter's common offset stays in the output and keeps the power of a silent input above QUAL_POWER.
  The window still fails and nothing moves, so the test's expected reasons are stricter than the
  specification.
- ``cal_corners_dual`` small 1: after the offset and gain loop and window-sum tracker changes the
  spurs after the silence corner reach -69.5 dBc (image spur, corner 3), where the run passed before.
  Nothing moves while the corner fails qualification. The cause is not established.
- ``audit_track_start`` large 1: the test counts one qualified window before the first tracker update
  as skipped, where the model and the design both leave that window to the clear that starts tracking
  (0 scoreboard mismatches). The test's count must exclude that window.
- ``cal_corners_dual`` large 1: nothing moves while a corner fails qualification, but the spurs after
  corners 0, 2 and 3 reach -69.7, -69.1 and -69.8 dBc against -70 dBc (image spurs), so the loops have
  not yet removed what the corners' windows left. Before the loop and tracker changes only the
  noise-only corner missed (-69.6 dBc).
- ``cal_corners_single`` large 1: since the offset and gain loop change the spurs after corners 0, 1
  and 2 reach -69.1, -69.6 and -69.8 dBc against -70 dBc (design and model agree), where the run
  passed before. Nothing moves while a corner fails. The gain floor is 2^-9 at the reset settings,
  where the halving schedule had 2^-10, and that is the first suspect; it was not tried.
- ``audit_accept`` large 1: in 200 windows the test finds no tracker update with d of its lane above
  TRIM_THRESHOLD, because tracking events pull d back under the threshold first, so its acceptance cases
  do not run. The scoreboard shows no mismatch. The small runs pass.

Checks not yet in CI
====================

- The proof of the landed pair values (``make formal FORMAL_PROOFS=tic_land_pair``, bounded, depth 24)
  passed steps 0 to 22 in 30 minutes and was stopped at 40, so it covers one event only up to S = 4.
  In CI these values rest on random simulation of the proof tops with real loads and held pairs (about
  3,200 per seed). The landing proofs land one fixed pair and load zeros, so the held-pair arithmetic is
  checked in simulation only, and they read tic_ctx and tic_trim without their own assertions, which
  read_slang refuses.
- CI runs every small spur seed, large spur seeds 1, 2, 6, 10, 12, 15 and 20 of each mode and RMSE seed 1.
  The other 26 large spur seeds, RMSE seeds 2 to 6 and the RMSE runs over 2^20 frames run only in
  ``make regress`` (``dv/regress.list``).
- ``make pnr`` and ``make gls`` run outside CI. CI only checks that the layout report script rejects a
  report with a missing section (``make pnr-report-check``).

Weaknesses found by reasoning
=============================

- An automatic trim request at edge k is accepted after a skew apply or an EST_REF change taken on
  slot k - 1, where the specification drops it, because tic_trim sees the generation from before the
  slot. tic_ctx must hand over the generation after the slot. No test places either on that slot yet.
- The held pairs of an acquisition event take the trim steps at the request edge, where the
  specification says the read point E + 48, so a TRIM_STEP write between the two edges gives other
  pairs. No test writes a step there.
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
