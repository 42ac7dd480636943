Estimator notes
===============

The skew estimator works on mean squared differences (MSD) of the corrected output z, following
Blind timing skew estimation for TIADCs (Zou, Li, Chen), eq. (4), (10), (11), (9) and (13).
Acquisition solves eq. (13) on a block of lag-1 MSDs and hands the result to the trims. Tracking
integrates a per-channel imbalance of MSDs measured after correction. These notes give the figures that
fix the structure of the MSD bank and the tracker, and the reasons for it.

The figures come from a double-precision NumPy model, ``dv/python/tic_theory.py``. ``make theory``
runs it in full (about 4 minutes on 8 cores). ``make theory-quick``, which is part of ``make test``,
runs it with ``--quick`` (a few seconds). Both modes reproduce Experiment 1 and check a short Monte
Carlo run of eq. (13) against theory. The full mode adds the theory tables, the weight search and the
Monte Carlo runs below. Every seed is fixed.

Experiment 1
------------

We run the 4-way case of section 3.1 (0.1 fs tone, skews 0, -0.06, 0.06 and 0.03 Ts, N = 2048,
beta = 0.04, no noise).

.. list-table::
   :header-rows: 1

   * - Estimate (Ts)
     - ADC 1
     - ADC 2
     - ADC 3
   * - Table I
     - -0.0577
     - 0.0595
     - 0.0307
   * - eq. (10), any of 16 tone phases
     - -0.0583 to -0.0577
     - 0.0572 to 0.0580
     - 0.0284 to 0.0292
   * - eq. (11), mean over 16 tone phases
     - -0.0580
     - 0.0576
     - 0.0288
   * - eq. (11), range over 16 tone phases
     - -0.0715 to -0.0446
     - 0.0379 to 0.0770
     - 0.0106 to 0.0470

The paper does not give the tone phase. With beta = 0.04 the recursive MSD still carries a ripple at
twice the tone frequency, beta / abs(1 - (1 - beta) exp(-j 2 omega K)) = 3.5% of C, so a single eq. (11)
snapshot moves by up to 0.02 Ts with the phase. The model therefore compares the block estimate and the
phase-averaged recursive estimate with Table I, with a tolerance of 0.003 Ts. That is the size of the
error of the second-order approximation of eq. (9) itself at 0.1 fs for these skews (up to 0.0028 Ts
in the block estimate, and up to 0.0023 Ts in Table I). The model also checks that the recursive
ripple stays inside the bound above.

Gaussian test input
-------------------

The testbench front end should generate the band-limited Gaussian input exactly as the model does, so
that the figures below carry over.

.. list-table::
   :header-rows: 1

   * - Step
     - Choice
   * - white noise
     - unit-variance Gaussian at fs
   * - lowpass FIR
     - 193 taps, windowed sinc with cutoff 0.2 fs, Kaiser window beta = 8.6, DC gain 1. Flat within
       0.1% up to 0.187 fs, 6 dB down at 0.2 fs, more than 80 dB down from 0.214 fs
   * - level
     - scaled to 360 LSB RMS, so a +2% gain and a +16 LSB offset clip about 3 times in 10^8 samples
   * - skewed instant
     - channel m of frame n is taken at t = n K + m + skew_m through a fractional-delay filter
   * - fractional-delay FIR
     - 32 taps at offsets j = -15 to 16 from round(t), weight sinc(j - f) w(j - f) with
       f = t - round(t) and w(x) = I0(12 sqrt(1 - (x / 16)^2)) / I0(12). Error below -100 dB up to
       0.215 fs for any f
   * - converter
     - gain (1 + g_m), offset o_m, white noise of 0.215 LSB RMS (with the quantization noise, 60 dB
       below the signal), rounding to 12 bits, clipping

Method
------

Every estimator in these notes is a quadratic form in the samples around channel m, averaged over N
frames. For Gaussian input its mean and variance follow exactly from the input autocorrelation, so we
compute, per spatial mode nu = 2 pi j / K, the sensitivity lambda(nu) of the per-channel error to a
skew pattern and the noise spectrum S(nu). A tracker settles where its error is zero in every mode, so
the eq. (15) RMSE is sqrt(2 / (K - 1) x sum of S(nu) / lambda(nu)^2). Monte Carlo runs of the full
chain (front end, converter, correction, MSD bank, eq. (13) or tracker) are checked against this
theory as listed below.

"Gains known" means that the true gains and offsets are removed. "Blind" means that gains come from the
same data. A power-equalizing gain loop turns every raw MSD imbalance into the power-normalized one,
whose gain sensitivity is zero, so blind figures are the ones the chip can reach.

Theory figures
--------------

RMSE of eq. (15) in Ts at 2^17 frames on Gaussian input flat to 0.2 fs. Estimators marked unstable lose
the sign of their sensitivity for some tones between 0.02 and 0.24 fs, so a loop built on them diverges
on those tones. Tone-safe estimators keep at least 0.1 and at most 10 times the sensitivity of the
lag-1 tracker in every mode for every tone in that range.

.. list-table::
   :header-rows: 1

   * - Estimator
     - K = 4
     - K = 8
     - K = 16
     - K = 32
   * - design review formula sqrt((K + 1) / (12 N))
     - 0.0018
     - 0.0024
     - 0.0033
     - 0.0046
   * - lag 1, gains known (eq. (13) noise is 0.923 times this)
     - 0.0018
     - 0.0019
     - 0.0041
     - 0.0074
   * - lag 1, blind
     - 0.0030
     - 0.0032
     - 0.0041
     - 0.0058
   * - lags 1 and 2, w2 = +0.5, gains known
     - 0.0028
     - 0.0028
     - 0.0053
     - 0.0093
   * - lags 1 and 2, w2 = +0.5, blind
     - 0.0034
     - 0.0037
     - 0.0048
     - 0.0068
   * - signed lags 1 and 2, gains known (unstable)
     - 0.0001
     - 0.0008
     - 0.0011
     - 0.0022
   * - signed lags 1 to 3, gains known (unstable)
     - 0.0000
     - 0.0004
     - 0.0005
     - 0.0010
   * - signed lags 1 to 3, blind (unstable)
     - 0.0001
     - 0.0023
     - 0.0026
     - 0.0028
   * - signed lags 1 to 3, blind, tone-safe
     - 0.0019
     - 0.0025
     - 0.0027
     - 0.0033
   * - stencil, lags 1 to 3, 2 positions, blind, tone-safe (recommended)
     - 0.0018
     - 0.0023
     - 0.0026
     - 0.0030
   * - the same with the robust weights
     - 0.0024
     - 0.0024
     - 0.0026
     - 0.0033
   * - stencil, lags 1 to 6, 3 positions, blind, tone-safe
     - 0.0011
     - 0.0020
     - 0.0023
     - 0.0028
   * - MSD of the fourth difference of z, lags 1 and 2, blind (unstable)
     - 0.0004
     - 0.0014
     - 0.0024
     - 0.0024
   * - any per-mode weights on lags 0 to 4, blind (bound, stability not imposed)
     - 0.0000
     - 0.0006
     - 0.0014
     - 0.0016

What the figures say about the two reviews:

- The lag-1 floor is not sqrt((K + 1) / (12 N)). Neighboring differences of this input are strongly
  correlated, which raises the floor at K = 32 to 0.0074 Ts (gains known) and lowers it at K = 8 to
  0.0019 Ts, because the correlation adds noise to slow spatial modes and removes it from fast ones.
  The mechanism named by the second review is right, but its 0.010 Ts at K = 32 is too high.
- Adding the lag-2 imbalance with a positive weight never helps. For w2 from 0.01 to 2 the best RMSE
  is 0.5% to 2.3% above lag 1 alone, for every K, known or blind gains.
- Signed weights do cancel self-noise. With known gains, w2 = -0.16 brings K = 32 from 0.0074 to
  0.0022 Ts, and (1, -0.235, 0.034) on lags 1 to 3 to 0.0010 Ts. The negative lag-2 weight makes the
  combined difference blind to the low-frequency part of the input, where neighbor differences are
  nearly identical and carry noise but little skew information. With w2 below -1/8 the low spatial
  modes lose their sign for low tones (below about 0.1 fs at w2 = -0.16), which is why the best signed
  sets are unstable.
- Blind gain estimation takes most of that improvement back. Channel powers carry self-noise too, and
  the gain loop passes it into any gain-sensitive estimator. The normalized form is gain-free, and the
  figures marked blind use it.
- Per-mode weights (a full spatial solve) on lags 0 to 4 would reach 0.0016 Ts at K = 32, but that
  bound ignores the tone constraint.

Monte Carlo figures
-------------------

RMS over 24 seeds per K, all impairments, 2^17 frames in total. Trackers spend 2^12 frames letting the
gain loop settle, run two passes of eq. (13) on 2^13 frames each, apply the result as an exact analog
trim (the trim split is not modeled), and track for the rest with W = 256 frames, eq. (11) at
beta = 2^-8, and a loop gain halved each time the window count doubles. The model asserts that the
lag-1 tracker with a ring update and every tracker with a ring and FIR update agree with the theory of
the same run within 4 sigma plus 30% in mean square. The other trackers are shown for contrast and
are not expected to agree. A local update or a ring update alone leaves the spatial modes converging
at different rates, and a gain-sensitive estimator under a running gain loop sees gain noise that
depends on both loops.

.. list-table::
   :header-rows: 1

   * - Run
     - K = 4
     - K = 8
     - K = 16
     - K = 32
   * - eq. (13), one pass, gains known
     - 0.0044
     - 0.0045
     - 0.0064
     - 0.0080
   * - eq. (13), one pass, uncorrected gains and offsets
     - 0.0092
     - 0.0124
     - 0.0182
     - 0.0272
   * - eq. (13), one pass, blind
     - 0.0047
     - 0.0053
     - 0.0059
     - 0.0070
   * - tracker lag 1, local update, gains known
     - 0.0018
     - 0.0028
     - 0.0051
     - 0.0131
   * - tracker lag 1, ring update, gains known
     - 0.0018
     - 0.0021
     - 0.0041
     - 0.0090
   * - tracker lag 1, ring update, gain loop
     - 0.0028
     - 0.0037
     - 0.0061
     - 0.0115
   * - tracker signed lags 1 to 3, ring and FIR update, gains known
     - 0.0001
     - 0.0006
     - 0.0007
     - 0.0014
   * - the same weights, gain loop
     - 0.0021
     - 0.0026
     - 0.0031
     - 0.0035
   * - recommended tracker, gain loop
     - 0.0017
     - 0.0024
     - 0.0033
     - 0.0036
   * - recommended structure with the robust weights, gain loop
     - 0.0023
     - 0.0027
     - 0.0034
     - 0.0042

One pass of eq. (13) is limited by its own approximation on this input (it returns 0.923 times the
skew), so acquisition needs at least two passes. The local update of the architecture, which integrates
e_m directly, moves the slowest spatial mode about (pi / K)^2 times as fast as the fastest one, so
within 2^17 frames it cannot average the slow modes at K = 32 (0.0131 against a floor of 0.0078 Ts).
Solving the ring first removes that spread.

Recommendation
--------------

MSD bank, per group and per channel c, in the window or recursive mode already specified:

- C_l(c), the mean of (z[t] - z[t - l])^2 over samples t on channel c, for lags l = 1, 2 and 3, wrap
  pairs included. This adds the lag-3 accumulators to the lag-1 and lag-2 ones. The 32-bit squares
  and 48-bit accumulators keep their present widths.
- P(c), the mean of z^2, and the mean of z, over the same window with the same recursion.

Once per committed window, per group:

- kappa_l = sum of C_l / (2 sum of P) for l = 1 to 3, on the shared divider, to at least 18 fraction
  bits.
- The normalized deviation D_l(c) = C_l(c) - kappa_l (P(c) + P(c - l)). Its mean is zero for every
  stationary input once the skews are corrected, and it has no first-order gain term. At the floor it
  is about 10^-3 of C, so it is formed at full accumulator precision and rounded only afterwards.
- The error e_m = sum over l = 1 to 3 and k = 0 to 1 of w(l, k) (D_l(m - k) - D_l(m + l + k)),
  divided by the group mean of C_1. Channel indices wrap around the group. The six weights are
  registers per mode.
- The update u = F(R(e)). R solves the ring, 2 r_m - r_(m-1) - r_(m+1) = e_m with zero mean. With S1
  the cyclic prefix sum of e and S2 that of S1, each less its own mean, r_m = -S2_(m-1), so R costs
  2K adds and two shifts. F is a symmetric 5-tap FIR across the channel ring with 3 coefficients per
  mode. Then d_m += mu u_m, with mu halved each time the window count doubles, and the common-mode
  leakage and anti-windup of the architecture.
- Acquisition keeps eq. (13) on the lag-1 MSDs, with at least two passes before tracking starts.

Default weights (element (l, k) pairs the lag-l MSD ending k channels left of m with its mirror):

.. list-table::
   :header-rows: 1

   * - Set
     - K
     - (1,0)
     - (1,1)
     - (2,0)
     - (2,1)
     - (3,0)
     - (3,1)
   * - 0.2 fs Gaussian
     - 8
     - 1
     - 0.852
     - -0.559
     - -0.159
     - 0.134
     - 0.003
   * - 0.2 fs Gaussian
     - 16
     - 1
     - 0.849
     - -0.537
     - -0.107
     - 0.104
     - -0.006
   * - 0.2 fs Gaussian
     - 32
     - 1
     - 0.869
     - -0.543
     - -0.130
     - 0.111
     - 0.000
   * - robust
     - 8
     - 1
     - 0.916
     - -0.517
     - 0.000
     - 0.037
     - -0.019
   * - robust
     - 16
     - 1
     - 0.881
     - -0.534
     - -0.106
     - 0.093
     - -0.004
   * - robust
     - 32
     - 1
     - 0.884
     - -0.530
     - -0.104
     - 0.089
     - -0.003

At K = 4 the positions alias around the ring and the search returns (1, -2.369, 1.194, 0, -0.566,
0.566) for the 0.2 fs set and (1, -0.431, -0.195, 0, 0.038, -0.038) for the robust one. The two lag-1
terms form a smoothed slope of the MSD profile across channel m, and the negative lag-2 and positive
lag-3 terms make the combined difference high-pass, as explained above. The 0.2 fs set is tuned to the
test input of the target and is worse than lag 1 on Gaussian input flat to 0.1 fs at K = 8 and 32
(0.0089 and 0.0108 against 0.0054 and 0.0078 Ts). The robust set minimizes the summed ratio to lag 1
over inputs flat to 0.1, 0.2 and 0.24 fs and is no worse than lag 1 on any of them. The coefficients
of F follow from the weights and are printed by the model.

Against the target of 0.002 Ts at 2^17 frames (theory of the best tone-safe blind estimator, and the
measured recommended tracker):

.. list-table::
   :header-rows: 1

   * - K
     - Best tone-safe, theory
     - Recommended, theory
     - Recommended, measured
     - Target
   * - 4
     - 0.0011
     - 0.0018
     - 0.0017
     - met
   * - 8
     - 0.0020 (0.00203)
     - 0.0023
     - 0.0024
     - missed
   * - 16
     - 0.0023
     - 0.0026
     - 0.0033
     - missed
   * - 32
     - 0.0028
     - 0.0030
     - 0.0036
     - missed

No estimator that we found to be stable on tones and blind to gains meets 0.002 Ts at K = 8, 16 or 32
within 2^17 frames. Because the floor falls as 1 / sqrt(N), the recommended tracker would need about
1.3 times (K = 8), 1.7 times (K = 16) and 2.3 times (K = 32) as many frames.

Tracking landings
-----------------

A tracking event moves one trim code of every channel whose d has passed TRIM_THRESHOLD, and on the
same frame lands the opposite change of d, one learned step. The corrected output of that channel
therefore moves only by the step error, the difference between the true and the learned step. It is at
most 20% of a step (0.0004 Ts) while the step registers hold their reset value, and step learning is
meant to shrink it. The MSDs measured before the landing still describe the corrected output to within
that error, so a tracking landing keeps C. The step error enters C through the recursion like any
other change of skew, and the tracker removes it.

An acquisition landing still clears C. A pass moves several codes at once by its own estimate, so the
block measured before it no longer describes the output.

The first design cleared C at every landing. On Gaussian input nearly every update in the first part of
tracking moved some channel past TRIM_THRESHOLD, each landing cleared C, and the next update waited
2^(BETA_K + 2) eligible slots (64 windows at the reset BETA_K of 12) for the recursion to settle. Only a
few updates ran in 2^17 frames, and the sampling error left was two to four times the floor. With C
kept, the tracker updates on every qualified window.

Block against theory
--------------------

The RMSE tests (``cal_rmse_single`` for K = 8 and 32, ``cal_rmse_dual`` for K = 4 and 16) run the block
at the reset settings, so the tracker uses lag 1 with no filter. They print two figures per group. The
checked eq. (15) figure compares the block's own skew estimate, (code - 64) x learned step + d, with the
true skews. The residual is the sampling error that the front end leaves after the trims and the
corrector, and it is the figure that the estimator's noise floor governs. The estimate also carries
every learned step error times the channel's distance from code 64.

``make theory`` gives three figures for the same estimator: its floor over all 2^17 frames, the
tracker's RMSE when it only averages the frames after settling and the three passes (391 of 512
windows) with the weighting that its gain schedule and the recursion give them, and the frame count at
which that tracker first holds 0.002 Ts. The last two come from the tracker floor section of
``dv/python/tic_theory.py`` (``--floor`` runs it alone).

.. list-table::
   :header-rows: 1

   * - K
     - Floor
     - Tracker, theory
     - Residual, block
     - Own estimate, block
     - Tracker holds 0.002 Ts, theory
     - Residual holds 0.002 Ts, block
   * - 4
     - 0.0030
     - 0.0040
     - 0.0050 (0.0016, 0.0045)
     - 0.0110 (0.0027, 0.0080)
     - 374,528
     - 311,296 and 376,832
   * - 8
     - 0.0032
     - 0.0043
     - 0.0056 (0.0048)
     - 0.061 (0.0117)
     - 421,888
     - 196,608
   * - 16
     - 0.0041
     - 0.0054
     - (0.0056, 0.0067)
     - (0.0068, 0.0129)
     - 665,344
     - 933,888 and 557,056
   * - 32
     - 0.0058
     - 0.0077
     - (0.0206)
     - (0.0206)
     - beyond 2^20 (0.0022 at 2^20)
     - beyond 2^20 (0.0028 at 2^20)

RMSE figures are in Ts at 2^17 frames, and frame counts are where the figure reaches 0.002 Ts and
stays there. Block figures in brackets are seed 1, one per group, from ``make rmse-long`` (2^20
frames). The others are RMS values over the groups of seeds 1 to 6 at 2^17 frames, from the same target
with ``RMSE_SEEDS="2 3 4 5 6" RMSE_FRAMES=131072`` added to seed 1 (the first 2^17 frames of a run do not
depend on its length). The own estimate never holds 0.002 Ts within 2^20 frames at any K.

The floor and the tracker differ by a factor of 1.33 at every K, for two reasons:

- C is cleared when tracking starts, after 16 settling windows and three passes, so the tracker only
  averages 391 of the 512 windows (a factor of 1.14).
- The tracker does not weight its windows evenly. Its gain halves each time the update count doubles,
  starting at 2^-1, and the recursion at BETA_K = 12 delays every error by about 16 windows (a factor
  of 1.16).

The residual of the block lies 25% (K = 4) and 31% (K = 8) above the tracker theory, at it for K = 16
(seed 1), and 2.7 times above it at K = 32 (seed 1). The excess comes from the start of tracking. In
the K = 8 runs the residual rises during the first tracker updates (48k frames) to 1.5 to 3.2 times
the error that acquisition left, up to 0.038 Ts, and at K = 32 it reaches 0.034 Ts. Some seeds keep
part of that error at 2^17 frames (K = 8, seed 6, 0.0104 Ts), and without seed 6 the K = 8 figure is
0.0040 Ts, at the theory. The overshoot is larger than the scalar loop of the model predicts (1.4
times the starting error), and it stays with TRACK_INIT = 2, with BETA_K = 8 or 10, and with tracking
events turned off (TRIM_THRESHOLD = 31457), all set through ``RMSE_ARGS``. Its cause is still open.
Tracking starts while the offset and gain loops are still converging, and we have not yet separated
the two.

The own estimate is dominated by the learned steps. On Gaussian input the tracker overshoots in its
first updates, so d crosses TRIM_THRESHOLD in nearly every window (39 of the 44 tracking events of K = 8
seed 1 come in the first 71 updates) and the learners are armed while the channels still move. Over
the six K = 8 seeds the learned steps end 0.07 to 1.39 (RMS over channels) of the true step away from
it, against 0.08 to 0.15 for the reset step, so learning made them worse in four seeds. A code offset of
30 and a step error of 10% alone give 0.006 Ts.

With the 0.2 fs Gaussian weights and the ring filter that the model prints for them (passed with
``RMSE_ARGS``), the residual falls to 0.0031 Ts at K = 4 and 0.0044 Ts at K = 8 (RMS over seeds 1 to 6,
2^17 frames), against a tracker theory of 0.0026 and 0.0032 Ts. The own estimate does not improve
(0.022 and 0.018 Ts), for the reason above. The RMSE tests keep the reset weights.

Offset and gain loops
---------------------

A tone near a multiple j fs/K is a slow rotation in every sub-ADC. Its window mean in channel c is a
phasor of the same size in every channel, with the channel's phase 2 pi f c, so it looks like an offset
pattern in spatial mode j that turns by theta per window. In the same way a tone near an odd multiple of
fs/(2K) gives a turning pattern of channel powers. The loops remove such a pattern only by averaging
it over windows. A plain mean over n windows leaves at most 1/(n |2 sin(theta/2)|) of it, and its
spur lies at or beside j fs/K, so it is read in the image bin next to the tone.

With the loop gain 2^-(SHIFT + min(l, OG_RAMP)) of the first window-sum loops, each gain step halves
the weight of every window taken after it, and the weights fall by up to a factor of 2 at every
doubling of the count. Each of these steps leaves part of the pattern, so the loops kept several times
what a plain mean keeps. The same schedule also gave a gain of only 1/(2(n + 1)) after every doubling,
so the starting error fell more slowly than 1/n.

Small single seed 10 (K = 8, tone 0.12439 fs, five bins below fs/8) shows it. The window mean of the
tone is 0.18 of its amplitude and turns by a quarter turn per window. After 2^17 frames the offsets
were 2.79 LSB RMS from the truth relative to the group mean, nearly all of it in spatial mode 1
(3.9 LSB), and the worst spur was -59.7 dBc in the image bin at 0.12561 fs. With the
schedule of the interface specification, a gain that falls linearly between the powers of two and stays
within 1 and 1.13 times 1/(n + 1), the offsets end 0.47 LSB RMS from the truth and the worst spur is
-80.7 dBc.

The linear schedule alone exposed a second effect in small dual seed 20. Group 1 (K = 4) carries a
tone at 0.12439 fs, 6.1e-4 fs from fs/8, just outside the band that the variance-spread check refuses.
Its channel powers differ by up to 18% in every window. At a loop gain near 1/2 in the first two
windows the gains took up to 6% of that pattern, and from then on the check passed mainly the windows in
which the tone's pattern cancelled the gain error. Half of the windows failed, the loops saw almost no
error on the others, and the gains stayed 6% off, so acquisition placed the trims 0.08 Ts off and the
worst spur was -23.9 dBc. The halving schedule had escaped this seed with 479 ppm of gain error
(-69.8 dBc). We therefore lower the gain loop of a group until no gain step exceeds 2^-7 per window.
The gains then settle on the average of
the pattern, with 139 ppm RMS left in group 1 and a worst spur of -79.1 dBc. A 2% mismatch takes at
least three windows to remove, well within the 16 settling windows before the first pass.

Measured with ``scripts/run_tests.sh --one small cal_spurs_single 10`` and ``cal_spurs_dual 20``,
residuals taken from the per-channel lines at the end of each log. Over all 40 small spur runs
(``cal_spurs_single`` and ``cal_spurs_dual``, seeds 1 to 20) the worst spur moves from -59.7 dBc
(single seed 10), -69.8 dBc (dual seed 20) and -72.5 dBc (dual seed 10) with the halving schedule to
-79.1 dBc, and no run gets worse by more than 1.8 dB.
