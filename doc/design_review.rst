=============
Design review
=============

The plan was reviewed before design by reviewers who had only the requirements and the plan. Each row
below is a fault they showed with a concrete case, the fix now in the specification, and the test or
run that covers it. A test marked *planned* does not exist yet, because the unit it needs is not built.
The test names are those of ``dv/tests.list``, run by ``make test``.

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
     - ``ring_review`` (both sequences, checked frame by frame against the model). The ring property in
       the formal run is planned.
   * - R2
     - high
     - The tracker reads d for all channels and writes each back about 20 cycles later, so a load, mode
       switch or calibration reset in the gap is overwritten. A sync one cycle after a d write copied the
       new d with the old e.
     - One working-set write port computes e and writes d and e in one cycle. Loop read-modify-writes
       carry an epoch that loads, switches, calibration resets and trim events advance, and stale
       write-backs are dropped.
     - d and e together: ``coef_random`` (e read back and used by every frame). Epoch drops: planned
       with the tracker, because the loop port is idle in this build.
   * - R3
     - high
     - A software apply between strobe and landing commits the precompensation early, a mode switch in
       the same gap loses it, and a reset clears the codes without telling the clock generator.
     - The event holds its post-landing pairs and only the landing commit applies them. A mode switch
       folds them into the outgoing context and cancels the landing. Skew loads and software moves are
       accepted only while frozen with no event busy. Reset codes are strobed after hardware and
       calibration reset, with flagged frames up to their landing.
     - ``trim_moves``, ``reset_apb``, ``cal_reset``. The spur check after switch-back is planned with the
       estimators.
   * - R4
     - high
     - Freeze during a busy event stopped the landing, leaving the analog step uncompensated, and loops
       that integrate through a long freeze overshoot at release.
     - Freeze stops loop write-backs and new events only. A strobed event lands, and freeze is
       acknowledged after it. Estimators keep running.
     - Freeze during a busy event: ``trim_moves`` (``STATUS.FREEZE_ACK``). Long freeze and release with a
       spur check: planned with the tracker.
   * - R5
     - high
     - A tone at an odd multiple of fs/(2K) passes every check and drives the skews to the clamp.
     - A per-window check on the spread of per-channel variances fails these tones and tones within the
       window's resolution of them.
     - Planned with tic_qual: tones at k fs/(2K) and one bin away in every mode.
   * - R6
     - high
     - The bandwidth statistic was defined as sum C / sum P, which rejects every tone above 0.162 fs, and
       noise-only windows passed about 2% of the time.
     - The statistic is sum C / (2 sum P), and a lag-2 to lag-1 MSD ratio check rejects noise.
     - Planned with tic_qual: tone sweep 0.02 to 0.24 fs and a long noise-only run.
   * - R7
     - medium
     - The tracker's leakage shifts every d after a landing, so the step learner converged to 0.75 of
       the true step at K = 4.
     - The learner observes the change of d_m - d_ref.
     - Planned with step learning, at K = 4 and K = 32.
   * - R8
     - medium
     - Gain and offset mismatch read as phantom skew and can drive codes to the rail.
     - The first acquisition pass waits until the offset and gain loops have been settled for a
       programmed number of windows.
     - Planned with acquisition: largest mismatch at a low input level.
   * - R9
     - high
     - With Gaussian input the skew RMSE floor at 2^17 frames was estimated at 0.0046 Ts for K = 32, above
       the 0.002 Ts target, and a few-tone source hides it.
     - The front end generates filtered Gaussian noise through a fractional-delay filter, and the NumPy
       model measures the floor before the estimator RTL.
     - ``make theory`` (figures in the estimator notes). RMSE test in every mode: planned.
   * - R10
     - medium
     - Eq. (11) written as C + ((u - C) >>> k) does not close in one cycle at 425 MHz.
     - C - (C >> k) + (u << (16 - k)), one compressor and one carry-propagate add.
     - Planned: ``make synth`` timing of the MSD bank and an overflow test at the largest N.
   * - R11
     - high
     - A channel can sit 0.12 Ts from the pinned reference, and a 0.0012 Ts step 20% short cannot reach
       it with plus or minus 0.03 Ts of digital range.
     - The reference stays pinned. The smallest nominal step is 0.0018 Ts (specification, Trim step
       assumption), and the step registers refuse smaller values.
     - ``reset_apb`` (the step range). Worst-case convergence with a short step: planned.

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
     - Planned with the estimators: switch with a failing first window.
   * - S2
     - high
     - A loop write-back held through a trim event was released after the landing with a current epoch
       and undid the compensation by a whole step.
     - The epoch advances at the start and at the landing of every trim event, and stale write-backs
       are dropped, not held.
     - Planned with the tracker (the loop port is idle in this build).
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
     - Planned with tic_msd: full-scale tone at k = 20 for 2^20 frames.
   * - S5
     - medium
     - Nothing held the common offset and gain of a group, and a biased update rounding made every gain
       drift in long operation.
     - The offset and gain loops carry common-mode leakage and round without bias.
     - Planned with the offset and gain loops: a long run with a drift check.
   * - S6
     - high
     - A calibration reset during a busy event let the old landing write its held pair after the reset,
       and the cleared set, as a deferrable commit, could land after the reset codes.
     - A calibration reset cancels a busy event and commits the cleared set as a landing commit on the
       slot where the reset codes land.
     - ``cal_reset`` and ``switch_irq_timing``.
