=============
Design review
=============

The plan was reviewed before design by reviewers who had only the requirements and the plan. Each row
below is a fault they showed with a concrete case, the fix now in the specification, and the test or
run that covers it. The test names are those of ``dv/tests.list``, run by ``make test``. A test listed there as ``known``
still fails, and doc/known_issues.rst gives the reason.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 30 25

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - R1
     - high
     - With banks busy for about 11 slots after they are replaced, a loop commit, an immediate apply and a
       sync apply within a few slots leave no free bank for the sync. A trim strobe followed by a sync and
       an immediate apply leaves the landing without a bank.
     - Four banks. Deferrable commits need three free banks and no busy trim event, a trim event starts
       only with two free, and applied syncs are at least 12 slots apart (a closer one is held to the
       next sync and reported in ``ERR.SYNC_HELD``).
     - ``ring_review`` (both sequences, checked frame by frame against the model). ``make formal`` proves
       the ring rules on tic_ctx_ring alone (``tic_ring_core``, k-induction) and with tic_ctx and tic_trim
       driving it (``tic_ring``, bounded at depth 24), and runs the same properties as concurrent
       assertions in Verilator under random traffic.
   * - R2
     - high
     - The tracker reads d for all channels and writes each back about 20 cycles later, so a load, mode
       switch or calibration reset in the gap is overwritten. A sync one cycle after a d write copied the
       new d with the old e.
     - One working-set write port computes e and writes d and e in one cycle. Loop read-modify-writes
       carry an epoch that loads, switches, calibration resets and trim events advance, and stale
       write-backs are dropped.
     - d and e together: ``coef_random`` (e read back and used by every frame). Epoch drops:
       ``inflight`` (a load, a switch and a calibration reset while a window's write-backs are in
       flight, frame by frame against the model).
   * - R3
     - high
     - A software apply between strobe and landing commits the precompensation early, a mode switch in
       the same gap loses it, and a reset clears the codes without telling the clock generator.
     - The event holds its post-landing pairs and only the landing commit applies them. A mode switch
       folds them into the outgoing context and cancels the landing. Skew loads and software moves are
       accepted only while frozen with no event busy. Reset codes are strobed after hardware and
       calibration reset, with flagged frames up to their landing.
     - ``trim_moves`` (a sync and a switch between strobe and landing), ``audit_landing`` (a switch at
       frame sync between the strobe and the landing of an acquisition pass), ``reset_apb``,
       ``cal_reset``, and the spur check after switch-back in ``cal_switch_back``.
   * - R4
     - high
     - Freeze during a busy event stopped the landing, leaving the analog step uncompensated, and loops
       that integrate through a long freeze overshoot at release.
     - Freeze stops loop write-backs and new events only. A strobed event lands, and freeze is
       acknowledged after it. Estimators keep running.
     - Freeze during a busy event: ``freeze_landing_single``, ``freeze_landing_dual`` (freeze completes
       between the strobe and the landing of acquisition events, tracking events and a software move,
       the event lands with its held pairs, ``STATUS.FREEZE_ACK`` waits for the landing, and nothing
       moves over the eight frozen windows after it). A long freeze: ``track_drift_single``,
       ``track_drift_dual`` (2^15 frozen slots, then release at the floor gain without overshoot and the
       spur target met). Freeze and release under traffic: ``param_changes``.
   * - R5
     - high
     - A tone at an odd multiple of fs/(2K) passes every check and drives the skews to the clamp.
     - A per-window check on the spread of per-channel variances fails these tones and tones within the
       window's resolution of them.
     - ``qual_cases`` (tones at fs/K, at odd multiples of fs/(2K) and inside the variance-spread band
       fail with no offset or gain move, a tone 1.6 times the band away passes every check, both modes),
       ``cal_corners_single``, ``cal_corners_dual`` (no coefficient moves on such tones after
       convergence), and ``cal_spurs_dual`` small seed 10 (0.12439 fs, five FFT bins below fs/8 at
       K = 4, converges). A tone one FFT bin from such a frequency lies inside the band and fails like
       the exact tone, so it has no convergence run.
   * - R6
     - high
     - The bandwidth statistic was defined as sum C / sum P, which rejects every tone above 0.162 fs, and
       noise-only windows passed about 2% of the time.
     - The statistic is sum C / (2 sum P), and a lag-2 to lag-1 MSD ratio check rejects noise.
     - ``qual_cases`` (noise only and silence fail), ``noise_only_single``, ``noise_only_dual`` (white
       noise from reset for 2^17 frames, 512 windows per group, at two levels in dual-input mode: no
       window qualifies and nothing moves), ``cal_spurs_single`` and ``cal_spurs_dual`` (tones from
       0.02 to 0.24 fs qualify).
   * - R7
     - medium
     - The tracker's leakage shifts every d after a landing, so the step learner converged to 0.75 of
       the true step at K = 4.
     - The learner observes the change of d_m - d_ref.
     - ``track_learn_dual`` (K = 4) and ``track_learn_single`` (K = 8, and K = 32 on the large build):
       steps 10% to 20% off, three tracking events per channel, and every learned step moves toward the
       front end's true step and stays in range.
   * - R8
     - medium
     - Gain and offset mismatch read as phantom skew and can drive codes to the rail.
     - The first acquisition pass waits until the offset and gain loops have been settled for a
       programmed number of windows.
     - ``low_level_single``, ``low_level_dual`` with ``+RANDOM_OFFSETS`` (tones at -19 dBFS at 0.02 and
       0.1 fs, gains of +2, +2, -2 and -2%, offsets within 16 LSB: no code moves while a group settles,
       no code at a rail after acquisition, and every channel within TRIM_THRESHOLD of the reference
       after 2^17 frames). With offsets of +16 and -16 LSB in turn the 0.02 fs group never qualifies
       (known issue). ``cal_spurs_single``, ``cal_spurs_dual`` (full-scale tones).
   * - R9
     - high
     - With Gaussian input the skew RMSE floor at 2^17 frames was estimated at 0.0046 Ts for K = 32, above
       the 0.002 Ts target, and a few-tone source hides it.
     - The front end generates filtered Gaussian noise through a fractional-delay filter, and the NumPy
       model measures the floor before the estimator RTL.
     - ``make theory`` (figures in the estimator notes) and ``cal_rmse_single``, ``cal_rmse_dual``.
   * - R10
     - medium
     - Eq. (11) written as C + ((u - C) >>> k) does not close in one cycle at 425 MHz.
     - C - (C >> k) + (u << (16 - k)), one compressor and one carry-propagate add.
     - ``msd_overflow`` (recursive mode at k = 20, full-scale tone), unit ``tic_msd_tb`` cases
       ``block_full`` and ``window_full`` (N = 2^16 with the largest difference on every pair), and
       ``make synth`` of tic_msd alone (small build, the
       accumulator loop closes at 1.86 ns before placement).
   * - R11
     - high
     - A channel can sit 0.12 Ts from the pinned reference, and a 0.0012 Ts step 20% short cannot reach
       it with plus or minus 0.03 Ts of digital range.
     - The reference stays pinned. The smallest nominal step is 0.0018 Ts (specification, Trim step
       assumption), and the step registers refuse smaller values.
     - ``worst_skew_single``, ``worst_skew_dual`` (the reference at +0.06 Ts and two channels at
       -0.06 Ts, one with an exact step and one 20% short, both builds: every channel within 0.03 Ts of
       the reference after acquisition, and the spur target after 2^17 frames), ``reset_apb`` (the step
       range), and ``cal_spurs_single``, ``cal_spurs_dual`` (skews within 0.06 Ts and steps up to 20%
       short).

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 30 25

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - S1
     - high
     - After a mode switch only the live estimator state was cleared. A first window that fails restores
       the old mode's committed statistics, and the next passing window commits them into the new
       context.
     - A mode switch and a calibration reset clear the committed state as well and mark it invalid. The
       loops wait for the first qualifying window in the new mode.
     - ``switch_converged``.
   * - S2
     - high
     - A loop write-back held through a trim event was released after the landing with a current epoch
       and undid the compensation by a whole step.
     - The epoch advances at the start and at the landing of every trim event, and stale write-backs
       are dropped, not held.
     - ``inflight``, and every ``cal_`` run, where tracker write-backs meet automatic trim events under the
       scoreboard.
   * - S3
     - high
     - Adjacent-pair errors of band-limited Gaussian input are correlated, so the floor is higher than
       first estimated, and a positive lag-2 mix cannot go below the lag-1 figure.
     - See the estimator notes for the measured floors and the chosen lag weights.
     - ``make theory``.
   * - S4
     - high
     - In recursive mode at k = 20 a full-scale tone drove a 48-bit accumulator with 20 fraction bits past
       its range after about 325,000 frames.
     - 16 fraction bits, with u shifted right by k - 16 with rounding for k above 16, so C settles at
       2^16 E[u] and holds the largest u.
     - ``msd_overflow`` (k = 20, full-scale tone, small build).
   * - S5
     - medium
     - Nothing held the common offset and gain of a group, and a biased update rounding made every gain
       drift in long operation.
     - The offset and gain loops carry common-mode leakage and round without bias.
     - ``og_drift`` (the group sums of o and g stay within one LSB per channel of zero in both modes at
       the fastest loop gains).
   * - S6
     - high
     - A calibration reset during a busy event let the old landing write its held pair after the reset,
       and the cleared set, as a deferrable commit, could land after the reset codes.
     - A calibration reset cancels a busy event and commits the cleared set as a landing commit on the
       slot where the reset codes land.
     - ``cal_reset`` and ``switch_irq_timing``.

Review of the calibration plane
===============================

Before the estimators, solver, tracker and automatic trim split were built, one more reviewer read the
requirements, the plan, the specification and the estimator notes, and looked for faults between those
parts. The reviewer worked by reading and small calculations, and ran no simulation.

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 30 25

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - C1
     - high
     - K = 32, tone at 0.24 fs. With the multi-lag weights of the estimator notes the alternating spatial
       mode keeps about 0.075 of its loop gain after ring solve and filter, so it barely converges, and the
       worst spur over 20 seeds is -58 to -66 dBc.
     - The reset weights and filter make the tracker the lag-1 imbalance with a ring solve, whose gain is
       1.6 to 2 per mode for every tone from 0.02 to 0.24 fs. The multi-lag sets stay loadable for
       Gaussian input.
     - ``make theory`` (smallest and largest modal loop gain per K over tones from 0.02 to 0.24 fs), and
       ``cal_spurs_single`` and ``cal_spurs_dual`` (tones from 0.02 to 0.24 fs, steps up to 20% off).
   * - C2
     - high
     - A channel 0.12 Ts from the reference: the held pair of a software move, clamp(d - delta x step),
       loses the part of the estimate beyond the digital range, and two passes leave 0.016 Ts with d at the
       rail.
     - An acquisition event holds d' = clamp(d + s - delta x step) with delta = round((d + s) / step), so
       the code takes the whole estimate and d' keeps the remainder.
     - ``worst_skew_single`` and ``worst_skew_dual`` (a channel 0.12 Ts from the reference, exact step
       and a step 20% short, the error left after each pass printed), ``cal_spurs_single`` and
       ``cal_spurs_dual`` (skews within 0.06 Ts), ``cal_experiment1``.
   * - C3
     - high
     - A step learner that starts while the tracker still closes the remaining error reads that motion as
       step error and learns half the true step, or a negative one.
     - A channel learns only when the trend of d_m - d_ref over the previous period is below step / 8,
       and that trend is subtracted from the observation. Learned steps are clamped to the step range.
     - ``track_learn_single`` and ``track_learn_dual`` (steps 10% to 20% off, three events per channel,
       every learned step moves toward the true one and stays in range).
   * - C4
     - high
     - A loop gain that halves for ever stops the tracker after about 1,200 windows, a calibration reset
       does not restart the count, and a long freeze keeps counting.
     - The gain stops at TRACK_FLOOR, the tracker keeps 8 fraction bits of d per mode, a calibration reset
       returns the mode to SETTLE with zero counts, and freeze holds every count.
     - ``cal_midway`` (calibration reset in mid-convergence), ``worst_skew_single`` and
       ``worst_skew_dual`` (calibration reset after convergence, the spur target met again 2^17 frames
       later), ``track_drift_single`` and ``track_drift_dual``
       (a 0.002 Ts ramp followed within the bound of the floor gain, then a freeze of 2^15 slots that
       holds every count and coefficient, and a release at the same gain).
   * - C5
     - high
     - A mode switch while a pass is in the solver let the pass land as an event on the new mode.
     - Every slot carries a generation that switches, calibration resets, skew loads and reference
       changes advance. No write-back or event request of a window goes out once the generation has moved
       on, and tic_trim refuses an event of an old generation. A pass cut by a restart makes no
       repeat clear on the estimators that the restart handed to another context.
     - ``inflight``, ``pass_cut`` (a switch, a calibration reset, a skew load and a reference change
       between a pass's read point and its event).
   * - C6
     - low
     - v = C - 2 sigma^2 compared a per-sample noise term with an accumulated C.
     - The noise term is scaled by 2^b in block mode and by 2^16 in recursive mode.
     - ``acq_sigma2`` (EST_SIGMA2 at the converter noise, block and recursive mode, ACQ_EST bit for bit
       against the model, and closer to the true skews than without the term).

Faults found after the first release
====================================

The faults below were not found by a reviewer. They came out of the block's own measurements and from
reading the RTL against the specification, and each changed the specification or the RTL as the table
says. They are kept here so that every fix has its test.

.. list-table::
   :header-rows: 1
   :widths: 5 8 32 30 25

   * - ID
     - Severity
     - Failing case
     - Fix
     - Test or run
   * - F1
     - high
     - K = 32 with a test tone on a bin of the 8192-point FFT, so every channel sees whole tone cycles in
       every window. The offset and gain loops read the recursive A and P at the same tone phase at every
       decision, and the ripple stays in the coefficients as a fixed error (large build down to
       -59 dBc).
     - The loops read gated window sums of z and z^2 over the eligible slots of the window, with a gain
       that halves each time the loop count doubles, up to OG_RAMP halvings, and 16 fraction bits of
       offset and gain per mode. A whole-cycle tone now sums to zero in a window, and other tones
       average out over windows.
     - ``og_loops``, ``og_drift``, ``cal_spurs_single``, ``cal_spurs_dual``, unit ``tic_offgain_tb``.
   * - F2
     - medium
     - With one window of delay between the measurement and the write-back, a loop gain of one or more
       oscillates. OFFSET_SHIFT or GAIN_SHIFT of 0 gave such a gain.
     - OFFSET_SHIFT and GAIN_SHIFT start at 1, so the offset gain is at most 1/2 and the power gain
       below 1, and N is rounded up to a power of two in the scaling.
     - ``param_changes`` (random OG_GAIN within the ranges), unit ``tic_csr_tb`` (range refusal).
   * - F3
     - high
     - Gaussian input: every tracker update moves d past TRIM_THRESHOLD, the tracking landing cleared C,
       and the next update waited 2^(BETA_K + 2) eligible slots, so few updates ran in 2^17 frames.
     - Only acquisition landings clear C. A tracking landing is compensated on its landing frame, so the
       measured MSDs stay valid up to the step error, which the tracker removes.
     - ``cal_rmse_single``, ``cal_rmse_dual``, ``track_learn_single``, ``make rmse-long``.
   * - F4
     - medium
     - A software move landing or an apply taken on slot k - 1 of an automatic request at edge k made the
       RTL refuse a request that the specification accepts, because acceptance was judged on the state
       before slot k - 1. A TRIM_STEP write completing at edge k was not in the held pairs.
     - Acceptance uses the event, apply and calibration-reset state after slot k - 1. The pairs are
       formed one cycle after the request, with the step write of edge k merged.
     - ``audit_accept``, unit ``tic_trim_tb`` (directed cases, shown failing on the old RTL).
   * - F5
     - medium
     - The estimator accumulator loop (shift select, 3:2 compression and a 48-bit carry-propagate add
       into the register) missed 2.35 ns by up to 137 ps in the flat small top.
     - The state is kept as a low half, a high half with its increment and a registered carry, so the
       loop closes on a multiplexer and two 24-bit adders. The committed copy is resolved a cycle after
       the decision, and a 48-bit shadow in simulation checks the split state every cycle.
     - Unit ``tic_msd_tb``, ``tic_offgain_tb``, ``snapshot_coherence``, unit synthesis (``make synth-small
       TOP=tic_msd``).
   * - F6
     - high
     - Tone 0.12439 fs, five FFT bins below fs/8, small build (K = 8). Each channel's window mean carries
       0.18 of the tone and turns a quarter turn per window, and a loop gain that halves in steps leaves
       part of that pattern in the offsets at every step: 2.8 LSB RMS after 2^17 frames, an offset spur
       at -59.7 dBc. At K = 4 the same tone sits just outside the variance-spread band, the first
       windows wrote 6% gain errors, and the check then passed mainly windows that hid them.
     - The loop gain falls linearly between powers of two and stays between 1 and 1.13 times
       1/(n + 1), with max(SHIFT, l) in place of SHIFT + l, and the gain loop of a group is lowered
       until no gain moves more than 2^-7 in a window.
     - ``cal_spurs_single`` and ``cal_spurs_dual`` (all 40 small runs), ``og_loops``, ``og_drift``, unit
       ``tic_offgain_tb``, ``make budget``.
   * - F7
     - high
     - Large build, tones near a multiple of fs/(2K) on an FFT bin (single seeds 2 and 6, dual seeds 2
       and 12). Each pair's MSD and each channel's power carry a ripple at 2fK cycles per slot, which the
       recursion leaves at about 2^-BETA_K / (2 pi delta), and which advances a whole number of cycles
       per window. The tracker read the same ripple at every window end and held a sampling error of
       3e-3 to 6e-3 Ts in spatial mode round(2fK) (-58 to -67 dBc).
     - In TRACK the MSD bank sums each window (window mode), and the tracker's power term is the
       window's W2 from the offset and gain window sums. A window sum over whole ripple cycles is free
       of it, and the tracker's gain schedule averages the windows.
     - ``cal_spurs_single`` and ``cal_spurs_dual`` (large seeds 2, 6, 10, 12 in CI), ``audit_track_start``,
       ``cal_rmse_single``, ``cal_rmse_dual``, ``make budget BUDGET_ARGS=+TRUTH_SKEW``.
   * - F8
     - high
     - Gaussian input, K = 8, seed 6: acquisition leaves 0.0072 Ts, but the first tracker update reads
       channel powers spread by 3.8% (the noise of one recursion length), applies half of it at
       TRACK_INIT 1, and the sampling error reaches 0.075 Ts within 8 windows. Learning armed during that
       excursion and learned steps up to 1.5 steps off.
     - The tracker's gain count starts as though it had averaged the 2^(BLOCK_LOG2 - EST_W) windows of
       the last acquisition block, and a learner arms only after an update at the gain floor.
     - ``cal_rmse_single``, ``cal_rmse_dual``, ``track_learn_single``, ``track_learn_dual``, unit
       ``tic_trim_tb``, ``make theory``.
   * - F9
     - medium
     - Large build, ``tic_msd`` alone: the add and clear of every accumulator were decoded behind the
       group's count compare and reached 288 to 297 loads per net, -377.9 ps at 2.35 ns.
     - The add and clear of a slot are decoded one cycle earlier from the next-state values and held in
       a register per lane and lag. The decode of the accumulator stage stays in simulation as an
       assertion on every copy.
     - Unit ``tic_msd_tb`` (both sizes), ``msd_overflow``, ``cal_experiment1``, ``make synth-large
       TOP=tic_msd``.
   * - F10
     - medium
     - Window mode of the MSD bank with TRACK changing at edge S + 16: the clear followed the track level
       one cycle before the window's latched bank mode, so a window could sum onto the previous one.
     - The window-mode clear follows the bank mode latched for the window.
     - Unit ``tic_msd_tb`` (the random case toggling TRACK, and cases ``window`` and ``window_full``, all
       run by ``make unit``).
   * - F11
     - medium
     - Corner inputs after convergence, large build: the window that holds the start of a corner (the
       fs/K tone) still qualifies and the loops take it, the next window fails, and nothing corrects
       what it wrote. 0.40 LSB RMS of offset in spatial mode 1 stayed at a loop gain of about 2^-9, and
       the spurs after three corners reached -69.1 to -69.8 dBc.
     - Once both loop shifts of a group are 4 or more, its loops run one window late and take a window
       only when the next window has qualified with no restart in between. Two windows of delay are
       stable at gains of 2^-4 and below.
     - ``cal_corners_single``, ``cal_corners_dual`` (both builds), ``og_loops``, ``og_drift``, unit
       ``tic_offgain_tb`` (late runs taken and dropped).
   * - F12
     - medium
     - An automatic trim request at edge k after a skew apply or an EST_REF change taken on slot k - 1
       was accepted, because tic_trim compared the window's generation with the one before the slot.
     - tic_ctx hands tic_trim the generation after the slot, a 9-bit increment behind flops.
     - ``audit_generation`` (both builds), unit ``tic_trim_tb``, ``make formal``.
   * - F13
     - low
     - The specification took an acquisition event's held pairs with the steps at the read point E + 48,
       the design with the steps at the request, so a TRIM_STEP write between the two gave other pairs.
     - The specification follows the rule of every trim event: codes and steps at the request, which
       is the newest estimate of the analog move, and needs no second copy of every lane's step. The
       model follows it.
     - ``audit_generation`` (step writes between the read point and the request).
   * - F14
     - medium
     - Corner inputs after convergence: the skew tracker took the window that holds the start of a
       corner when it qualified and the next failed. 0.0015 Ts of sampling error stayed after the fs/K
       corner in large single seed 1, and large dual seed 1 reached -72.9 dBc after a corner.
     - Once a group's tracker gain shift is 8 or more, the tracker runs one window late and takes a
       window only when the next one qualifies with no generation change in between. Late runs from
       shift 4 on cost ``cal_spurs_dual`` small seed 20 its spur target (-68.9 dBc), so they start at 8.
     - ``cal_corners_single``, ``cal_corners_dual`` (both builds), ``cal_spurs_dual`` small 20, unit
       ``tic_track_tb`` (late runs taken, dropped after a failed window and after a generation
       change).
   * - F15
     - low
     - The solver saturated t = d + s to 20 bits before the held pair of an acquisition event was formed.
       With t above 0.5 Ts and a step of 8192, lane 1 moved to code 127 and held d' = 8191 instead of
       +31457, leaving 0.022 Ts uncompensated on unflagged frames.
     - The event base is 24 bits. Every clamp(t - (code' - code) x step) with 127 codes of at most
       65,535 is then the same as on the unsaturated t.
     - Unit ``tic_solve_tb`` (the wide-base case from this stimulus, and dominated pairs with steps of
       32,768 to 65,535, each held pair checked against the test's own full-width t).
   * - F16
     - high
     - A calibration reset requested one edge before an event's landing slot, with a sync apply on that
       slot, cancelled the landing commit but was itself held to the next slot. The landing slot went
       out unflagged with the new code and no compensation.
     - The slots from a cancelled landing up to the slot where the calibration reset is taken are
       unsettled and flagged.
     - ``hazard_cal_landing`` (the case above and S = 1 to 5, reset held by a sync, on the landing and
       before it), unit ``tic_trim_tb``.
   * - F17
     - medium
     - The generation was 3 bits. Eight reference changes between a window's last slot and its read
       point or event request brought it back, so a pass measured before them was accepted.
     - The generation is 9 bits, more than the 160 + 3M slots of the longest compare, and the
       sequencer checks this at elaboration. The late tracker drops its kept window on any advance.
     - ``hazard_generation``, ``hazard_track_late`` (512 advances between two read points), unit
       ``tic_track_tb`` (a full turn of the count).
   * - F18
     - medium
     - The write port's epoch was 4 bits. Forty calibration resets in one write-back schedule brought it
       back to the value read at the read point, so a stale write-back reached the cleared working
       set.
     - The epoch is 9 bits, more than the advances that fit between the read point and the last
       write-back.
     - ``hazard_epoch`` (calibration resets back to back inside one schedule).
   * - F19
     - high
     - A sync mode switch taken while a calibration reset waited, after the reset had cancelled a
       strobed event, folded nothing. The outgoing context kept the moved codes without their held
       pairs, and switching back put them out off by the code step on unflagged frames.
     - Such a switch writes the event's held pairs into the outgoing context, as it does for a busy
       event after its strobe.
     - ``fold_switch`` (switch before, on and after the landing slot, then switch back), unit
       ``tic_trim_tb``.
   * - F20
     - medium
     - A reference change or skew load between the last slot of the window that completes an
       acquisition pass and its read point left the pass collecting, and it was solved on the next
       window with the block measured before the change.
     - Such a pass is not solved and is repeated with a clear.
     - ``hazard_generation`` with ``+KEEP_PASS``.
   * - F21
     - high
     - A tone at fs/M for six windows that ends 70 slots into the seventh, with calibration running: the
       six windows fail, the seventh passes because the tone is a minority of it, the eighth passes,
       and the late loops and the late tracker take the seventh. The tone lands in every channel's
       window mean, and the spurs eight windows later were -64.7 dBc (large) and -63.8 dBc (small,
       tone ending 90 slots in). The rule of F11 and F14 guards the window where a failing input
       starts, not the one where it ends.
     - A late run takes a window only when the loops (or the tracker) of its group also ran on the
       window before it, with no restart (loops) or generation advance (tracker) from that window's
       read point to the run's own.
     - ``cal_corner_end`` (both builds, the case above and random corner sequences that start and end
       at random slots), units ``tic_offgain_tb`` and ``tic_track_tb`` (a window after failing ones
       not taken, windows between runs taken, restarts and generation changes between k - 2 and
       k - 1).
   * - F22
     - medium
     - Large build: ``ACQ_PASSES`` written after edge S + 16 of the window that completes a pass was
       still used at that pass's landing, because the landing comes after the next window's registers
       have replaced the window's own. With 1 changed to 3 the group stayed in ACQUIRE, while the
       small build entered TRACK.
     - ``ACQ_PASSES`` is kept when the pass's event is accepted and compared at the landing. Every other
       window register is read by the event cycle at the latest.
     - ``acq_passes_window`` (both builds, write edge swept over the pass window and the next, both
       directions).
   * - F23
     - low
     - A late offset and gain run with no window waiting wrote nothing but still requested a loop
       commit, which held a bank for 12 slots and delayed immediate applies, switches and calibration
       resets.
     - The loop commit is requested only when a write-back was presented for the window, whether the
       port stores it or drops it.
     - ``loop_commit_late`` (the first late run, the first after a restart and the first of the ramp,
       both builds).
   * - F24
     - low
     - A low pulse on ``rst_ni`` that holds no rising clock edge: on the first edge after release the
       frame at tic_offgain's input still carried samples from before the reset with valid low, and
       the assertion that invalid frames are zero stopped the simulation. No output was wrong.
     - The assertion is checked once every unreset ingest stage has been loaded after release. Every
       other assertion on unreset pipeline data was run against such a pulse.
     - ``reset_pulse`` (pulses at offsets across the clock period, in calibration, with an APB access
       in the first cycles after release, both builds).
   * - F25
     - medium
     - Steady band-limited Gaussian input at K = 32 and W = 256: each channel's variance scatters by
       about 9% of its mean, and the spread check, which bounded every channel alone, refused about one
       window in ten (46 of 512 in one run, no other check failing). Each refused window cost the late
       loops and the late tracker three windows, and the K = 32 residual after 2^17 frames rose from
       0.0083 to 0.0088 Ts over seeds 7 to 30.
     - The spread check bounds the sum of the squared deviations of all channel variances, scaled to
       16 bits, by the group variance. A tone pattern of amplitude rho gives the same sum at any phase,
       so the refused band is unchanged, while the scatter of steady input averages over the channels.
     - ``qual_steady`` (both builds, each mode, 512 windows), unit ``tic_qual_tb`` (patterns either side
       of the bound, the scaling boundary, both groups), and the release 1.0 residual figures that
       ``make regress`` checks.
