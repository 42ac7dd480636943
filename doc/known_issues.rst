============
Known issues
============

One line per open issue, with its reason. Runs of ``dv/tests.list`` and ``dv/regress.list`` that start
with ``known`` are the failing cases listed here. ``make test`` and ``make regress`` run and report them
without failing.

Targets missed
==============

- Skew RMSE of at most 0.002 Ts on Gaussian input at 2^17 frames (``cal_rmse_single``,
  ``cal_rmse_dual``). The sampling error left is 0.0045 Ts at K = 4, 0.0042 Ts at K = 8, 0.0053 Ts at
  K = 16 and 0.0086 Ts at K = 32 (RMS over the groups of seeds 1 to 6, ``make regress``), 1.18, 1.05,
  1.04 and 1.18 times the tracker theory. The floor of the reset estimator is already 0.0030 to
  0.0058 Ts and the tracker theory 0.0038 to 0.0073 Ts. At K = 32 one spatial mode pair holds 61% of
  the tracker's error, so the RMS over six seeds spreads from 0.73 to 1.30 times the theory (90% of
  sets). Over seeds 7 to 30 the residual is 0.0076 Ts, 1.04 times the theory (``make regress``).
  With TRACK_FLOOR 12 every K but K = 16 group 1 of seed 1 holds 0.002 Ts after 2^20 frames.
- The 2^20-frame RMSE runs of seed 1 at K = 16 and 32 are worse than in release 1.0, and ``make
  regress`` fails its comparison with the release figures on them. Seed 1 holds 0.002 Ts from
  1,032,192 frames at K = 32 (704,512 in release 1.0), and group 1 of K = 16 ends at 0.00215 Ts
  (507,904 frames). Over more seeds the two RTLs agree within the spread of the runs. The residual at
  2^20 frames is 0.00251 Ts RMS over 24 seeds at K = 32 against 0.00259 Ts on release 1.0, and 0.00147
  against 0.00141 Ts over 16 groups at K = 16, with the present RTL lower in half the groups (``make
  rmse-long``). The frame of one seed is the last crossing of a residual that stays near 0.002 Ts for
  hundreds of windows, and no change was found that would move it other than by chance (estimator
  notes, Variance spread on steady input).
- The block's own skew estimate, (code - 64) x step + d, is 0.0092 Ts at K = 4, 0.0073 Ts at K = 8,
  0.0078 Ts at K = 16 and 0.0110 Ts at K = 32 (seeds 1 to 6, ``make regress``), 1.1 to 2.0 times the
  sampling error left, against 1.25 times wanted. The RMSE runs keep the reset steps, because learning
  waits for the tracker gain floor (about 5 x 10^5 frames). No rule on the block's estimates does better within 2^17 frames
  at every K and moves every step toward its true step. The only estimate away from the final codes is
  the first acquisition pass, and its error (0.008 to 0.011 Ts) fixes a step only to about 18%. The
  best fixed rule reaches 1.28 and 1.17 times the residual at K = 4 and 8 with 47 of 78 steps nearer
  their true step (doc/estimator.rst, Step information within 2^17 frames).
- A slow skew ramp at the reset TRACK_FLOOR of 12 is not followed (0.0019 Ts of a 0.002 Ts ramp over
  2^16 frames left, ``track_drift_single`` 5). The reset value follows about 0.00012 Ts per 2^16 frames
  with a lag of 0.001 Ts. The drift runs at TRACK_FLOOR 6 follow the ramp in both builds (worst
  0.00025 to 0.00034 Ts) and TRACK_FLOOR 7 leaves 0.00059 Ts (``make test``). Measured before the
  tracker's late runs, TRACK_FLOOR 7 misses -70 dBc in ``cal_spurs_dual`` small seeds 10 and 20 (-65.3 and
  -65.8 dBc) and raises the RMSE residual by 39% to 162%. TRACK_FLOOR 9 leaves 0.0013 to 0.0016 Ts of
  the ramp and a residual of 0.0025 Ts after 2^20 frames, so the reset value stays at 12
  (doc/estimator.rst, Gain floor and drift).
- Corrector accuracy with skews spread over the whole digital range of plus or minus 0.03 Ts misses
  -70 dBc near 0.24 fs (worst -63.6 dBc, ``static_accuracy``). With the analog trims taking the coarse
  skew (``static_trimmed``) the worst spur is -77.7 dBc, and TRIM_THRESHOLD (0.003 Ts) keeps d inside
  that range in tracking.
- Layout (``make pnr``, small build): not every part of the small build is in a layout that meets,
  and only tic_out, tic_solve, tic_fd_lane and tic_offgain_lane were laid out on the release RTL.
  Every layout that finished meets (README, Layout). tic_trim, tic_ingest, tic_fd_fir, tic_fdcorr's
  own logic, tic_og_win, tic_og_loop and tic_msd_lane met on earlier RTL and need a layout of the
  release RTL.
- Layout: tic_csr (5,778 pins, pins on M4 to M7, 145 um die) did not route in two attempts. The
  second ended its first detailed-routing pass with 8,742 violations at 12.9 GB and was stopped past
  13 GB in the second. Its clock tree needed 5,367 hold buffers (worst -59.2 ps before repair) at
  snapshot registers fed straight from input ports, because the tree's skew (182 to 371 ps at WC)
  is larger than the port delays counted from one register's clock pin allow.
- Layout: tic_ctx (4,740 pins) did not route in two attempts on earlier RTL and SDC: 7,873 violations
  in the second pass on a 125 um die at 10.6 GB, and out of memory at 12.1 GB on a 180 um die.
  Detailed-routing memory grows with the die (2.4 GB at 44 um, 9.5 GB at 99 um, 12.9 GB at 145 um).
- Layout: tic_og_est (45,347 cells, 121 um die) had 15,829 router violations after its first
  detailed-routing pass at 12.4 GB and was stopped to free the machine. One attempt.
- Layout: not laid out: tic_qual (40,353 cells) and tic_track_ring (33,008 cells), about two hours
  each alone on this machine, tic_msd_est, the own logic of tic_offgain, tic_msd, tic_track and
  tic_calseq, and tic_msd_sums (62,800 cells) and tic_track_error (77,600 cells), which pass 40,000
  cells and have no lane parameter for a reduced size.
- Layout: a one-off OpenSTA analysis of the unit syntheses, which the repository does not hold, found
  451 port bits at the cuts inside units with more than 470 ps of logic on both sides, most of them
  window inputs of tic_fd_fir behind the frame select of tic_fdcorr (up to 770 ps before the cut and
  900 ps after it). Their paths are timed whole only before placement.

Failing cases
=============

- A tone at -19 dBFS and 0.02 fs with offsets of +16 and -16 LSB in turn around the group never
  qualifies (``low_level_single`` 1, ``low_level_dual`` 1, group 0). The offsets are still
  uncorrected, so they raise the lag-1 MSD of the output and the lag ratio is about 1.2 against
  QUAL_LAG of 1.5 in every window, and the offset loops, which take only qualified windows, never
  start. Offsets drawn within 16 LSB qualify and calibrate (``+RANDOM_OFFSETS``).

Checks not yet in CI
====================

- The proof of the landed pair values (``make formal FORMAL_PROOFS=tic_land_pair``, abc pdr,
  unbounded, small build, S = 1 to 5) passes on the release RTL, but it took 7 to 37 minutes on a shared
  machine (404 to 800 s of processor time), so it runs outside CI. In CI these values rest on random simulation of the
  proof tops with real loads and held pairs (about 3,200 per seed). The proof lands one held pair, free
  but fixed for the run, loads zeros and drives software moves and calibration resets only, so the
  held-pair arithmetic and the pairs of automatic events are checked in simulation only. The landing
  proofs read tic_ctx and tic_trim without their own assertions, which read_slang refuses.
- CI runs every spur seed of both builds and RMSE seed 1. RMSE seeds 2 to 30 and the RMSE runs over
  2^20 frames run only in ``make regress`` (``dv/regress.list``).
- ``make pnr`` and ``make gls`` run outside CI. CI only checks that the layout report script rejects a
  report with a missing section (``make pnr-report-check``).
- ``EST_WINDOW`` values 12, 13, 15 and 16 are not run at the top level (10 and 14 are, in
  ``qual_bounds``, and 11 in ``hazard_track_late``), because a window of 2^16 slots makes every decision
  cost 65,536 frames.

Weaknesses found by reasoning or by a probe
===========================================

- At K = 32 the residual of ``cal_rmse_single`` seed 19 grows from 0.0013 Ts near 2.5 x 10^5 frames
  to 0.0068 Ts at 2^20 frames, as a bow in spatial mode pair 1, and release 1.0 does the same (0.0016
  to 0.0079 Ts). The cause was not isolated (``make rmse-long``).
- On Gaussian input the gain loops are limited by the noise of the window power sums. After
  2^17 frames the channel gains of ``cal_rmse_single`` and ``cal_rmse_dual`` scatter by 0.0021, 0.0022,
  0.0021 and 0.0021 RMS about their group mean at K = 4, 8, 16 and 32 (``make regress``, per-channel
  lines of seeds 1 to 6, 1 to 30 at K = 32), and by 0.0008 to 0.0017 after 2^20 frames. Gains that
  scatter by g RMS give each image spur of a tone g^2 / K of its power on average, -59.6 dBc at K = 4
  and -68.7 dBc at K = 32. This is computed from the gains, not measured with a tone. A tone that
  follows such traffic keeps these images until the gain loops settle on it. The spur runs
  (``cal_spurs_single``, ``cal_spurs_dual``) start on the tone, so no test covers that case.
- A skew load inside an acquisition block is caught only when it falls between the last slot and the
  read point of the window that completes the pass, which then repeats. A load elsewhere in the block
  leaves a block measured partly before it, and that pass is solved. Skew loads are accepted only while
  frozen, and the tracker removes the error left by the pass. In the same way the first tracking window
  after a load holds up to about 48 slots from before it.
- ``cal_experiment1`` traces 12 windows, so its independent loop check never reaches the late offset
  and gain loop runs (n of 15 and more). Those are checked by the scoreboard and by ``tic_offgain_tb``.
- On a trim landing slot, the derivative taps of the landing frame reach the previous frame, taken
  with the old codes but corrected with the new set. The error is second order in the step and limited
  to the lanes next to the frame edge of one frame.
- Both group discontinuity bits are always equal, because the block has one frame valid input.
- The derivative coefficient generator alternates between two solutions and uses the one at its
  200th iteration. The table meets the derivative error limit but is not a minimax optimum.
- The register file model of the estimator delay assumes active-high enables and write mask, which the
  macro's Liberty file does not state.
- ``a_assert_at_once`` of tic_rst_sync cannot see a low pulse on ``rst_ni`` that holds no clock edge,
  because no edge samples it. ``reset_pulse`` checks the reset values after such a pulse through the
  scoreboard instead.
- Ports that carry unused fields of shared structs are still sunk to quiet lint: ``unused_window``
  (tic_qual), ``unused_bank`` and ``unused_source`` (tic_fdcorr), ``unused_control`` (tic_capture),
  ``unused_status`` (tic_csr_cal), ``unused_trim_next`` (tic_ctx), ``unused_tap`` (tic_msd),
  ``unused_prev`` (tic_msd_pairs), ``unused_request`` (tic_trim_auto), ``unused_msd`` (tic_solve),
  ``unused_reset`` (tic_est_delay) and ``unused_tag`` (tic_calseq, two tag bits of the small build).
  Narrower port types would remove them but change tic_pkg, tic_top and both sides of each port.
- ``msd_state_t.count`` of tic_msd reaches no logic (tic_csr sinks it), and ``slot_valid_i`` of tic_ctx
  is read only by an assertion.
- The shift widths ``LEFT_SHIFT_W``, ``RIGHT_SHIFT_W`` and ``ROUND_W`` are defined alike in tic_msd,
  tic_msd_est and tic_msd_lane instead of once in tic_pkg.
- tic_msd_pairs and tic_radix4_select are combinational and have no assertion macro. Their parents
  (tic_msd, tic_div and tic_sqrt) assert the results.
