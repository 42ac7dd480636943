Estimator notes
===============

The skew estimator works on mean squared differences (MSD) of the corrected output z, following
An Efficient Blind Timing Skews Estimation for Time-Interleaved Analog-to-Digital Converters (Zou, Li,
Chen), eq. (4), (10), (11), (9) and (13).
Acquisition solves eq. (13) on a block of lag-1 MSDs and hands the result to the trims. Tracking
integrates a per-channel imbalance of MSDs measured after correction. These notes give the figures that
fix the structure of the MSD bank and the tracker, and the reasons for it.

The figures come from a double-precision NumPy model, ``dv/python/tic_theory.py``. ``make theory`` runs
it in full (about 4 minutes on 8 cores, plus about 100 s on one core for the register search).
``make theory-quick``, which is part of ``make test``, runs it with ``--quick`` (a few seconds). Both
modes reproduce Experiment 1 and check a short Monte Carlo run of eq. (13) against theory. The full mode
adds the theory tables, the weight search and the Monte Carlo runs below. Every seed is fixed.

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
     - Residual, block, count from n + 1
     - Own estimate, block, count from n + 1
     - Tracker holds 0.002 Ts, theory
   * - 4
     - 0.0030
     - 0.0038
     - 0.0045
     - 0.0095
     - 0.0050
     - 0.0102
     - 366,336
   * - 8
     - 0.0032
     - 0.0040
     - 0.0050
     - 0.0076
     - 0.0055
     - 0.051
     - 413,696
   * - 16
     - 0.0041
     - 0.0051
     - (0.0050, 0.0046)
     - (0.0064, 0.0097)
     - (0.0056, 0.0067)
     - (0.0068, 0.0129)
     - 657,152
   * - 32
     - 0.0058
     - 0.0073
     - (0.0213)
     - (0.0213)
     - (0.0206)
     - (0.0206)
     - 1,694,720

RMSE figures are in Ts at 2^17 frames, and frame counts are where the figure reaches 0.002 Ts and
stays there. The block figures are RMS values over the groups of seeds 1 to 6 of the small build
(``make rmse-long RMSE_RUNS="small:cal_rmse_dual small:cal_rmse_single" RMSE_SEEDS="1 2 3 4 5 6"
RMSE_FRAMES=131072``), and in brackets seed 1 of the large build, one figure per group. The columns
"count from n + 1" are the same runs with the tracker gain counted from the first update and learning
armed whatever the gain (the design before Start of tracking and Step learning below). The large
figures of that design are from ``make rmse-long`` at 2^20 frames, whose first 2^17 frames do not
depend on the run length. The frame counts at which the block holds 0.002 Ts have not been measured
again.

The floor and the tracker differ by a factor of 1.25 at every K, for two reasons:

- C is cleared when tracking starts, after 16 settling windows and three passes, so the tracker only
  averages 391 of the 512 windows (a factor of 1.14).
- The tracker does not weight its windows evenly. Its gain halves each time the update count doubles,
  starting at 2^-6 (Start of tracking, below), and the recursion at BETA_K = 12 delays every error by
  about 16 windows (a factor of 1.09).

The residual of the block lies 25% (K = 4) and 31% (K = 8) above the tracker theory, at it for K = 16
(seed 1), and 2.7 times above it at K = 32 (seed 1). The excess comes from the start of tracking. In
the K = 8 runs the residual rises during the first tracker updates (48k frames) to 1.5 to 3.2 times
the error that acquisition left, up to 0.038 Ts, and at K = 32 it reaches 0.034 Ts. Some seeds keep
part of that error at 2^17 frames (K = 8, seed 6, 0.0104 Ts), and without seed 6 the K = 8 figure is
0.0040 Ts, at the theory. The overshoot is larger than the scalar loop of the model predicts (1.4
times the starting error), and it stays with TRACK_INIT = 2, with BETA_K = 8 or 10, and with tracking
events turned off (TRIM_THRESHOLD = 31457), all set through ``RMSE_ARGS``. Its cause is still open.
Tracking starts while the offset and gain loops are still converging, but the overshoot stays with the
offsets and gains taken from the truth (see Spur misses against the error budget).

Start of tracking
-----------------

The excess of the block over the tracker theory came from the first tracker updates, and it is not an
overshoot of the loop. We printed the committed state and y(m) of the first update in ``cal_rmse_single``
(K = 8, seed 6). After three passes the sampling error left was 0.0072 Ts at most. The first update
found y(m) of up to 0.053 Ts, with the channel powers P(c) spread by up to 3.8% while the gains
agreed within plus or minus 0.3%, so its ring solution was an error pattern of up to 0.023 Ts that the
channels did not have. That is the noise of one recursion length of the normalized estimator, which is
four times the noise of the 2^17-frame floor (the recursion at BETA_K = 12 averages about 2^13 slots).
With TRACK_INIT = 1 the first update applied half of it, and the following updates, which read nearly
the same committed state, kept adding to it, so the sampling error rose to 0.075 Ts within eight
windows. The same happened with the offset and gain loops settled first (``ACQ_SETTLED`` = 255 and
2^18 frames, peak 0.060 Ts), so the gain loop is not involved. The
tracker's D_L removes first-order gain error, because with balanced powers (1 - kL) P equals the
lag-L correlation, which leaves only the square of the gain difference.

The estimate that acquisition leaves is the better one at that point. Its last pass averaged a block of
2^13 slots with eq. (13), which at K = 4 and 8 has about a third of the variance of the normalized
estimator, and it left 0.004 to 0.007 Ts. The tracker therefore counts that block as updates it has already made: its
gain shift is s = min(TRACK_INIT + floor(log2(n + 2^j)), TRACK_FLOOR), with j = BLOCK_LOG2 - EST_W (5
at the reset settings). The first update runs at 2^-6, and the gain then falls as one over the windows
averaged, block included. In the tracker floor section of ``make theory`` the largest sampling error
after entering TRACK is 0.0077 Ts at K = 8 and 0.014 Ts at K = 32, against 0.029 and 0.052 Ts for the
same model with j = 0, the RMSE at 2^17 frames is 5 to 6% lower at every K, and 0.8% of the error that
acquisition left is still there at 2^17 frames.

Tracking events and learning follow from the same excursion. With the old start, d crossed
TRIM_THRESHOLD in nearly every window of the first updates (39 of the 44 tracking events of K = 8 seed 1
came in the first 71 updates), each landing added the step error of its channel, and the learners were
armed while the channels still moved.

With the count starting at 2^j the residual of the block lies 20% (K = 4) and 24% (K = 8) above the
tracker theory over seeds 1 to 6, and 7% below it at K = 16 (seed 1). At K = 32 (seed 1) it stayed
at 0.0213 Ts with tracking events turned off (``+TRIM_THRESHOLD=31457``), a bow across the ring in the
slowest spatial modes. The next section shows that the bow is the noise of the slowest mode pair.

Slowest modes at K = 32
-----------------------

The ring solve divides spatial mode j of the lag-1 imbalance by 2 - 2 cos(2 pi j / K), so the noise of
mode pair j (modes j and K - j) grows as 1 / sin(pi j / K). In the tracker theory at K = 32, pair 1
holds 61% of the eq. (15) MSE (51% at K = 16). Its pattern is a sinusoid around the ring, a bow, with
a random phase in every run. Eq. (15) is taken relative to the reference channel, whose own error
counts K times, so the figure of one run rests mostly on two random numbers, the size of pair 1 and
the place of the reference on it.

We split the sampling error of each run of the large build (``scripts/run_tests.sh --one large
cal_rmse_single SEED +BUDGET``) into mode pairs with ``dv/python/tic_budget.py --modes`` and compared
each pair with the tracker theory (``dv/python/tic_theory.py --modes``). The figures below are RMS
amplitudes over the channels in Ts, relative to the group mean, at 2^17 frames, taken as RMS over the
runs. The last row is the test's residual figure, which is eq. (15) relative to the reference.

.. list-table::
   :header-rows: 1

   * - Mode pair
     - Theory
     - Seeds 1 to 6
     - Seeds 7 to 30
     - Seeds 1 to 30
   * - 1
     - 0.00394
     - 0.00561
     - 0.00436
     - 0.00464
   * - 2
     - 0.00178
     - 0.00166
     - 0.00154
     - 0.00156
   * - 3
     - 0.00119
     - 0.00156
     - 0.00114
     - 0.00123
   * - 4
     - 0.00099
     - 0.00103
     - 0.00108
     - 0.00107
   * - 5 to 16
     - 0.00212
     - 0.00229
     - 0.00216
     - 0.00218
   * - All
     - 0.00506
     - 0.00656
     - 0.00533
     - 0.00560
   * - Eq. (15), residual
     - 0.00727
     - 0.0107
     - 0.0079
     - 0.0085

Seeds 1 to 6 are the runs that showed the excess, so seeds 7 to 30 are the fair sample. On them the
block lies 8% above the tracker theory in eq. (15) and 5% above it relative to the group mean, less
than the 10% to 18% of K = 4, 8 and 16. Pairs 2 to 16 agree with the theory within 14% on seeds 7 to
30. Pair 1 is 11% above the theory there, which 24 runs of two degrees of freedom exceed by chance
about one time in seven. K = 16 looks the same (``cal_rmse_dual`` seeds 1 to 6 of the large build,
12 groups, ``+BUDGET``): the residual is 0.0056 Ts, 1.08 times the theory, and pair 1 is 0.00282 Ts
against 0.00252 Ts, 12% above it.

The theory also gives the spread of the figure (``--modes``). Over six seeds the RMS of eq. (15) lies
between 0.0053 and 0.0094 Ts in 90% of sets, and over 24 seeds between 0.0062 and 0.0084 Ts. Seeds 1
to 6 give 0.0107 Ts, above the 95% point even for a block 10% above the theory (0.0104 Ts). Seed 1
(0.0182 Ts) has the largest pair 1 of the 30 runs, 0.0087 Ts, with the reference near its trough.
Six seeds therefore cannot settle a 25% margin at K = 32.

The bow follows the input noise of the seed, not the loops. Seeds 1, 2 and 5 leave 0.0182, 0.0117 and
0.0109 Ts blind, 0.0186, 0.0146 and 0.0103 Ts without tracking events (``+TRIM_THRESHOLD=31457``) and
0.0168, 0.0112 and 0.0109 Ts with offsets and gains from the truth (``+TRUTH_OG``). Pair 1 of seed 1 is
0.0087, 0.0115 and 0.0078 Ts in the three runs and that of seed 2 0.0075, 0.0094 and 0.0076 Ts, each
with its phase within 1.5 channels. Seed 5 has a small pair 1 (0.0022 Ts blind), and its figure comes
from the reference, which lies two standard deviations from the group mean.

The tracker itself gives no cause either:

- The three means of the ring solve are floored, which leaves a bow with its ends at channels 0 and
  K - 1. On random y (``--modes``) the integer solve deviates from the exact one by at most 98 LSB of y
  at K = 32 (27 at K = 16), with a mean pattern of 70 LSB peak to peak and 18 LSB in pair 1. One LSB
  of y is 2^-20 of the normalized error, so at the modal gain of 1.85 the loop settles 1e-5 Ts away,
  0.2% of the noise of pair 1. S1, S2 and r stay within their widths for every y below 2^25.
- The leakage subtracts the same value from every channel and moves no skew relative to the others.
  At reset the filter passes r unchanged (f0 = 4096, f1 = f2 = 0).
- The gain schedule, s = min(1 + floor(log2(n + 32)), 12), is the same at K = 16 and 32, and the lag-1
  loop gain after the ring solve is 1.85 in every mode at both.
- The theory models the recursive state of the earlier design. The block sums each window and updates
  from the first window in TRACK on about 90% of the windows (448 to 481 of 512 qualify), which makes
  about 340 updates within 2^17 frames. For that loop the theory gives 0.00707 Ts in eq. (15) and
  0.00383 Ts in pair 1, and an ideal closed loop with window sums sampled at the error it leaves
  gives 0.00712 and 0.00412 Ts over 96 seeds (``--modes``). The quoted theory of 0.0073 Ts therefore
  stands for the block as built.

Step learning
-------------

A learner sees the part of one step error that the tracker closes in ``LEARN_PERIOD`` updates, and the
tracker's own movement over the same updates. On Gaussian input the committed state carries about
0.013 Ts of noise at K = 8, against a step error of at most 0.0004 Ts, and both reach d through the same
loop gain, so one observation has a signal-to-noise ratio near 0.03 whatever the gain. Each
observation moves the step by 2^-LEARN_SHIFT of it, which at a loop gain of 2^-7 is a random step of
about a third of the step per event. Over the six K = 8 seeds the learned steps ended 0.07 to 1.39 (RMS over
channels) of the true step away from it, against 0.08 to 0.15 for the reset step.

A learner is therefore armed only when the group's last tracker update ran at TRACK_FLOOR. The random
step per event scales with the loop gain, to about 1% of the step at the reset floor of 12, and by
then the tracker has averaged its start. At the reset settings the floor is reached after 2016 updates
(about 5 x 10^5 frames), so learning does not run within the 2^17 frames of the RMSE tests, and their
steps stay at the reset value. With a tone input and a low floor, as in ``track_learn_single`` and
``track_learn_dual`` (TRACK_FLOOR 6), learning runs as before.

The own estimate then carries the reset step error of every channel times its distance from code 64.
To stay within 25% of the residual it needs every step to about 5% at the code distances of these runs,
and single tracking steps cannot give that on Gaussian input within 2^17 frames. The next section
shows that no other rule on the block's estimates can give it either.

With the 0.2 fs Gaussian weights and the ring filter that the model prints for them (passed with
``RMSE_ARGS``), the residual falls to 0.0031 Ts at K = 4 and 0.0044 Ts at K = 8 (RMS over seeds 1 to 6,
2^17 frames), against a tracker theory of 0.0026 and 0.0032 Ts. The own estimate does not improve
(0.022 and 0.018 Ts), for the reason above. The RMSE tests keep the reset weights.

Step information within 2^17 frames
-----------------------------------

The own estimate of a channel differs from its true skew by the sampling error left plus (code - 64)
times its step error. Only estimates of the same channel at different codes tell the step apart from
the skew, and within 2^17 frames the block has four kinds:

- the first acquisition pass, on code 64 with d = 0, which sees the skew itself,
- the second and third passes, which see what the pass before left after its code move, including
  n x (step - true step) for a move of n codes,
- the tracking events, one code each,
- the tracker's d at the final code.

We logged all of them in ``cal_rmse_dual`` (K = 4 and 16) and ``cal_rmse_single`` (K = 8 and 32),
seeds 1 to 6 of the small build and seed 1 of the large build. ``+LEARN_LOG`` makes the reference model
print the codes, d, held pair and pass estimate of every automatic event, and d at every tracker update,
beside the truth that ``+BUDGET`` prints. ``dv/python/tic_learn_bound.py`` computes from these logs, for
each rule below, the steps it would hold at 2^17 frames, the own estimate they give and their error
against the true steps. The runs are ``make rmse-long RMSE_RUNS="small:cal_rmse_dual small:cal_rmse_single"
RMSE_SEEDS="1 2 3 4 5 6" RMSE_FRAMES=131072 RMSE_ARGS="+BUDGET +LEARN_LOG"``, and the same with
``RMSE_RUNS="large:cal_rmse_dual large:cal_rmse_single" RMSE_SEEDS=1``.

.. list-table:: Error of the block's estimates against the sampling error each saw, RMS in Ts
   :header-rows: 1

   * - K
     - First pass
     - Second pass
     - Third pass
     - d at 2^17 frames
     - First pass gain
   * - 4
     - 0.0080
     - 0.0082
     - 0.0067
     - 0.0045
     - 0.93
   * - 8
     - 0.0101
     - 0.0122
     - 0.0080
     - 0.0045
     - 0.91
   * - 16
     - 0.0112
     - 0.0174
     - 0.0091
     - 0.0043
     - 1.01
   * - 32
     - 0.0181
     - 0.048
     - 0.032
     - 0.0182
     - 1.00

The rules, each on every channel other than the reference:

- Reset step, as the block runs today.
- First pass: step = (s1 - d) / (code - 64), with s1 the first pass estimate and d and the code at
  2^17 frames, so the own estimate is s1.
- First pass, weighted: the same step weighted c^2 / (c^2 + 1024) against the reset step, with c =
  code - 64. That is the least-squares weight for a first pass error of about 0.009 Ts against the
  spread of a step uniform within 20%, a ratio of about 1500 codes squared.
- Next pass: each pass that moves a channel n codes, against the estimate of the pass after it, which
  holds n x (step - true step) plus what the pass left. The pass pairs are weighted by n.
- Least squares on skew and step per channel over the three passes and d at 2^17 frames.
- Tracking events: the change of d over the 32 tracker updates after each landing against the 32
  before it.
- Bound: weighted least squares per channel on skew and step over the three passes, d at 2^17 frames
  and the spread of the step, with the error of each estimate taken from the truth of the same runs.
  Its skew estimate is the best own estimate that the block's estimates allow.

.. list-table:: Own estimate at 2^17 frames in Ts, and in brackets over the residual
   :header-rows: 1

   * - Rule
     - K = 4
     - K = 8
     - K = 16
     - K = 32
   * - Residual
     - 0.0045
     - 0.0045
     - 0.0043
     - 0.0182
   * - Reset step
     - 0.0093 (2.05)
     - 0.0073 (1.63)
     - 0.0073 (1.71)
     - 0.0187 (1.03)
   * - First pass
     - 0.0080 (1.77)
     - 0.0101 (2.24)
     - 0.0112 (2.61)
     - 0.0181 (1.00)
   * - First pass, weighted
     - 0.0058 (1.28)
     - 0.0053 (1.17)
     - 0.0055 (1.29)
     - 0.0154 (0.85)
   * - Next pass
     - 0.0097 (2.13)
     - 0.0180 (3.98)
     - 0.0208 (4.86)
     - 0.068 (3.76)
   * - Least squares
     - 0.0068 (1.50)
     - 0.0096 (2.13)
     - 0.0113 (2.64)
     - 0.034 (1.89)
   * - Tracking events
     - 0.071 (15.6)
     - 0.061 (13.4)
     - 0.088 (20.5)
     - 0.085 (4.66)
   * - Bound
     - 0.0052 (1.15)
     - 0.0052 (1.16)
     - 0.0054 (1.25)
     - 0.0118 (0.65)

.. list-table:: Step error (RMS, relative to the true step) and steps nearer their true step than the reset step
   :header-rows: 1

   * - Rule
     - K = 4
     - K = 8
     - K = 16
     - K = 32
   * - Reset step
     - 12%, none
     - 12%, none
     - 12%, none
     - 12%, none
   * - First pass
     - 54%, 12 of 36
     - 73%, 12 of 42
     - 69%, 6 of 30
     - 127%, 3 of 31
   * - First pass, weighted
     - 8.7%, 26 of 36
     - 9.9%, 21 of 42
     - 11%, 16 of 30
     - 16%, 18 of 31
   * - Next pass
     - 40%, 10 of 36
     - 116%, 10 of 42
     - 80%, 5 of 30
     - 114%, 1 of 31
   * - Least squares
     - 35%, 13 of 36
     - 53%, 9 of 42
     - 37%, 7 of 30
     - 46%, 2 of 31
   * - Tracking events
     - 136%, 1 of 36
     - 144%, 3 of 42
     - 143%, 2 of 30
     - 172%, 2 of 31
   * - Bound
     - 36%, 14 of 36
     - 43%, 21 of 42
     - 17%, 11 of 30
     - 70%, 6 of 31

The K = 4 and 8 figures are RMS over seeds 1 to 6, the K = 16 and 32 figures are seed 1. No rule that
hardware could hold with fixed constants brings the own estimate within 25% of the residual at K = 4,
and none moves every step toward its true step. The weighted first pass comes nearest, at 1.28, 1.17
and 1.29 times the residual for K = 4, 8 and 16, with 81 of the 139 steps nearer their true step. The
bound reaches 1.15, 1.16 and 1.25 only with error weights fitted on the same runs, and it sets the steps
of channels near code 64 far from the truth, because there the own estimate hardly depends on them. At
K = 32 the residual itself is large (seed 1), and the own estimate is already within 25% of it. The
learner is therefore left as it is.

The cause is the first pass. It is the only estimate taken away from the final codes, and it is off by
0.008 to 0.011 Ts at K = 4 to 16, about as much as the whole step error adds to the own estimate at the
reset step (0.0081, 0.0058 and 0.0059 Ts). Over a code distance of about 25 that gives a step to about
18%, which is wider than the spread of the true steps (12% RMS). For every step to move toward its true
step, each would have to be known better than its own error, and 5 of the 36 (K = 4) and 4 of the 42
(K = 8) steps lie within 2% of the reset step. A tracking event sees its step error (0.00022 Ts RMS) under
0.0037 to 0.0047 Ts of noise in the change of d, so the 18 to 85 events of a group at K = 4 and 8 do not
change this. Part of the first pass error comes from the offset and gain loops, which are still settling
when it runs. With the offsets and gains taken from the front end (``+TRUTH_OG`` added to the small runs)
the first pass error falls to 0.0071 Ts (K = 4) and 0.0081 Ts (K = 8), and the weighted first pass
reaches 1.23 and 1.07 times the residual, still with only 23 of 36 and 25 of 42 steps nearer their true
step. A later first pass does not give the same gain. With ``+ACQ_SETTLED=64`` (16,384 frames of
settling) the first pass error is 0.0076 Ts (K = 4) and 0.0126 Ts (K = 8), the weighted first pass
reaches 1.27 and 1.13 times the residual, and the residual at K = 8 rises to 0.0051 Ts.

Spur misses against the error budget
------------------------------------

Eight of the 80 blind spur runs miss -70 dBc after 2^17 frames (``cal_spurs_single``,
``cal_spurs_dual``, doc/known_issues.rst). We split each miss into the three families of mismatch that
make interleaving spurs. With ``+BUDGET`` the calibration tests print, every 2^14 frames from 2^15 and
once more after the spur capture, every channel's true offset, gain, skew and trim step from the front
end beside the OFFSET, GAIN, SKEW and TRIM_CODE registers as read over APB. ``dv/python/tic_budget.py``
forms what each channel leaves, each relative to its group mean because a common offset, gain or delay
makes no interleaving spur:

- offset (16 o_true - o)(1 + g) / 16, in converter LSB,
- gain G_true (1 + g), in ppm,
- sampling error skew_true - (code - 64) step_true - d, in Ts, with the code that has landed at the
  converter.

Each family alone is then applied to ideal samples of the test's tone and analysed by the same windowed
FFT as ``dv/python/tic_spectrum.py``, and read at the bin of the worst measured spur. ``make budget``
reruns the misses and prints the tables. ``BUDGET_ARGS`` adds plusargs to every run and
``BUDGET_TAG`` keeps the logs of a variant apart.

Two plusargs take one family from the front end and leave the other calibrated blind:

- ``+TRUTH_OG`` loads every offset and gain relative to its group mean through the staging set before
  calibration starts, and sets OFFSET_SHIFT and GAIN_SHIFT to 15 with OG_RAMP 0. That leaves a loop
  gain of 2^-15 per window, the smallest the registers allow, because FREEZE stops every loop at once.
- ``+TRUTH_SKEW`` sets TRACK_INIT and TRACK_FLOOR to 31 (a tracker gain of 2^-31) and TRIM_THRESHOLD to
  31457, which no d can exceed, so no tracking event starts. Acquisition runs blind as usual. At the
  first 2^14-frame mark where every group tracks, the test freezes, moves the codes to the nearest true
  step from the reference channel, loads d with the sampling error left less its group mean, and
  releases. That was at 33,179 to 65,984 frames.

The reference model follows the registers, so the scoreboard checks every output frame of these runs
bit for bit as in any other run, and found no mismatch in any run below.

.. list-table:: Blind misses at 2^17 frames, spur levels in dBc
   :header-rows: 1

   * - Run
     - K, tone (fs)
     - Worst measured
     - Offset alone
     - Gain alone
     - Sampling alone
     - All three
     - Residual that makes it
   * - small single 10
     - 8, 0.12439
     - -59.85, image 6
     - -59.16
     - -74.54
     - -116.8
     - -59.04
     - offset 2.81 LSB rms, falling
   * - small dual 20, group 1
     - 4, 0.12439
     - -69.92, image 1
     - none
     - -69.45
     - -96.9
     - -69.12
     - gain 476 ppm rms, falling
   * - large single 2
     - 32, 0.03162
     - -67.65, image 2
     - -107.6
     - -114.6
     - -67.58
     - -67.59
     - sampling 0.0030 Ts rms, fixed
   * - large single 6
     - 32, 0.07800
     - -57.96, image 5
     - none
     - -106.3
     - -58.11
     - -58.08
     - sampling 0.0036 Ts rms, fixed
   * - large dual 2, group 0
     - 16, 0.03162
     - -61.27, image 1
     - none
     - -112.2
     - -61.54
     - -61.51
     - sampling 0.0060 Ts rms, fixed
   * - large dual 10, group 0
     - 16, 0.12439
     - -59.80, image 12
     - -60.98
     - -94.15
     - -66.10
     - -59.78
     - offset 2.27 LSB rms, falling, and sampling 0.0009 Ts rms, fixed
   * - large dual 12, group 1
     - 16, 0.03162
     - -61.22, image 1
     - none
     - -118.6
     - -61.42
     - -61.43
     - sampling 0.0061 Ts rms, fixed
   * - large dual 20, group 1
     - 16, 0.12439
     - -59.65, image 12
     - -61.06
     - -94.52
     - -66.07
     - -59.86
     - offset 2.26 LSB rms, falling, and sampling 0.0009 Ts rms, fixed

"None" means that the family puts nothing into that bin (below -150 dBc). The other group of each
dual run meets the target. Small dual 20 missed by 0.08 dB in this run with ``+BUDGET`` and by 0.24 dB
in its run of ``dv/tests.list``. The sum of the three families is within 0.9 dB of the measured spur in
every miss. ``make budget`` prints the per-channel tables, of which one follows.

.. list-table:: Large dual 2, group 0, at 2^17 frames, relative to the group means
   :header-rows: 1

   * - Channel
     - Code
     - d (Ts)
     - Offset (LSB)
     - Gain (ppm)
     - Sampling (Ts)
   * - 0
     - 64
     - +0.000541
     - +0.069
     - +1.5
     - -0.000508
   * - 1
     - 43
     - +0.002675
     - +0.054
     - +12.8
     - +0.002748
   * - 2
     - 74
     - +0.002095
     - +0.028
     - -12.1
     - +0.005509
   * - 3
     - 48
     - +0.002788
     - +0.103
     - +6.2
     - +0.007764
   * - 4
     - 73
     - +0.000724
     - +0.078
     - +3.8
     - +0.008351
   * - 5
     - 89
     - +0.001764
     - +0.007
     - +2.9
     - +0.007956
   * - 6
     - 73
     - +0.002553
     - +0.032
     - -12.5
     - +0.006331
   * - 7
     - 101
     - +0.001258
     - +0.004
     - -6.5
     - +0.003690
   * - 8
     - 61
     - -0.001137
     - -0.034
     - -5.6
     - +0.000465
   * - 9
     - 92
     - -0.002007
     - -0.042
     - -7.1
     - -0.002808
   * - 10
     - 93
     - -0.001678
     - -0.047
     - +15.6
     - -0.005626
   * - 11
     - 77
     - -0.001379
     - -0.032
     - -12.7
     - -0.007560
   * - 12
     - 93
     - -0.001836
     - -0.102
     - -4.3
     - -0.008432
   * - 13
     - 62
     - -0.002075
     - -0.065
     - +4.0
     - -0.007942
   * - 14
     - 85
     - -0.001847
     - -0.013
     - +12.0
     - -0.006274
   * - 15
     - 90
     - -0.002444
     - -0.040
     - +1.9
     - -0.003664

The sampling error is the spatial mode 1 of the 16 channels with an amplitude of 0.0084 Ts, while the
offsets and gains left are below 0.11 LSB and 16 ppm.

Over the last 32,768 frames the sampling patterns change by 0.4% to 6% of their size, so we call them
fixed, while the offsets and gains that make a miss change by 23% to 34% and are still falling. They
drop by a factor of 2.5 (offsets) and 3.3 (gain of small dual 20) from 2^15 to 2^17 frames (small
single 10: 6.99, 5.56, 4.45, 3.97, 3.54, 3.15 and 2.81 LSB rms in steps of 2^14 frames).

.. list-table:: Substitution runs, worst spur in dBc
   :header-rows: 1

   * - Run
     - Blind
     - Offsets and gains from the truth
     - Codes and d from the truth
     - Both from the truth
   * - small single 10
     - -59.85
     - -85.59
     - -60.43
     -
   * - small dual 20
     - -69.92
     - -84.35
     - -70.29
     -
   * - large single 2
     - -67.65
     - -67.66
     - -83.40
     -
   * - large single 6
     - -57.96
     - -58.06
     - -82.76
     -
   * - large dual 2
     - -61.27
     - -61.46
     - -81.37
     -
   * - large dual 10
     - -59.80
     - -66.03
     - -60.93
     - -82.50
   * - large dual 20
     - -59.65
     - -65.90
     - -60.86
     - -81.84
   * - large dual 12
     - -61.22
     - -61.23
     - -82.41
     -

Small dual 20 passes with the skew from the truth by 0.29 dB only, and its gain error (543 ppm rms)
still predicts -68.3 dBc, so the skew family is not what makes that miss. No run passes with each
family alone and misses with both.

Every miss has its tone within 0.025 fs/(2K) of a multiple of fs/(2K) (2fK is 1.990 and 0.995 in the
small misses, and 2.023, 4.992, 1.012 and 3.980 in the large ones). Of the groups that pass, only small
dual 10 (group 0, the tone of small dual 20 group 1) comes as close, and large single 10 (2fK = 7.961)
comes within 0.04. Three mechanisms follow from it:

- Tracker, large single 2 and 6, large dual 2 and 12, part of large dual 10 and 20. At 32,768
  frames, about when tracking starts, the sampling error is 1.6e-4 to 3.6e-4 Ts rms. The tracker then
  drives the group to a fixed pattern at the spatial mode round(2fK), where its imbalance is zero while
  the sampling error is not. For K = 16 and 32 a tone on bin b of the 8192-point grid advances the 2f
  ripple of every MSD by b or 2b whole cycles in a 256-frame window, so the committed recursive C read
  at each window end carries the same ripple every time. Its size relative to C is about
  2^-BETA_K / (2 pi abs(2fK - round(2fK))), and the tracker takes it as skew. On large single 2 with
  only BETA_K changed, the sampling error left is 0.0120 Ts rms at BETA_K 10 (-55.5 dBc), 0.0030 at
  12 and 0.0012 at 14 (-75.2 dBc). That is four times more from 12 to 10, as the ripple predicts, and
  2.4 times less from 12 to 14.
- Offset loop, small single 10, large dual 10 and 20. The tone lies 5 bins below fs/8, which is a
  multiple of fs/K for K = 8 and 16, so every channel sees a beat near DC that the 256-frame window
  means do not cancel. The loop averages it out only as its gain falls.
- Gain loop, small dual 20. The same tone is an odd multiple of fs/(2K) for K = 4, 6.1e-4 fs from
  fs/8 and so outside the band that the variance-spread check refuses (3.8e-4 fs). The channel powers
  depend on the tone's phase and average out only slowly.

The offset and gain loops can be told apart from the tracker on Gaussian input too. With offsets and
gains from the truth (``+TRUTH_OG``, and ``+CAL_TRACE=8`` for a trace every 2048 frames), the
overshoot at the start of tracking (Block against theory) stays. The sampling error relative to the
reference peaks within 2^16 frames of entering TRACK at 0.0104 to 0.0379 Ts for K = 8 (0.0101 to
0.0393 blind) and 0.0154 to 0.0435 Ts for K = 4 (0.0158 to 0.0467 blind), seeds 1 to 6 of the small
build. The residual at 2^17 frames is 0.00537 Ts (K = 8) and 0.00500 Ts (K = 4) RMS over the seeds,
against 0.00553 and 0.00497 blind, while the offsets and gains left are 0.03 LSB and 10 to 60 ppm rms.
Seed 1 of the large build gives the same picture: a peak of 0.0373 Ts (K = 32) and 0.0351 and
0.0434 Ts (K = 16) with the truth, against 0.0310, 0.0314 and 0.0425 Ts blind, and a residual of
0.0211, 0.0061 and 0.0067 Ts against 0.0195, 0.0056 and 0.0068 Ts. Blind, the gains left on this
input are about 2,000 ppm rms at 2^17 frames in the large build, and the skew still does not improve
when they are removed. The overshoot therefore does not come from the offset and gain loops.

Lowest floor of the registers
-----------------------------

``make theory`` also searches the tracker registers for the lowest RMSE at 2^17 frames
(``tic_theory.py --best`` runs that section alone, in about 100 s). It keeps the six stencil weights
under the tone constraint of the search above and rounds weights and filter to their 12 fraction bits.
The ring filter is the one that flattens the Gaussian modal gains, scaled down until no spatial mode of
any tone from 0.02 to 0.24 fs, or of the Gaussian input, has a modal gain above 2. That is the largest
gain of lag 1, which TRACK_INIT 1 halves to 1 on the first update. BETA_K is scanned from 4 to 20 and
EST_WINDOW from 8 to 16, with TRACK_INIT 1 and TRACK_FLOOR 12. The tracker figure adds the error of the
last acquisition pass that the loop has not yet removed to the loop's noise.

.. list-table::
   :header-rows: 1

   * - K
     - TRACK_WEIGHT
     - TRACK_FILTER
     - BETA_K
     - Floor
     - Tracker, theory
     - Residual, block
   * - 4
     - 4096, -9703, 4890, 0, -2318, 2318
     - 1036, -651, -770
     - 7
     - 0.0018
     - 0.0022
     - 0.0033
   * - 8
     - 4096, 3490, -2288, -652, 549, 13
     - 2279, 203, 509
     - 13
     - 0.0023
     - 0.0036
     - 0.0039
   * - 16
     - 4096, 3477, -2198, -439, 425, -26
     - 1803, -288, 312
     - 13
     - 0.0026
     - 0.0041
     - (0.0038, 0.0049)
   * - 32
     - 4096, 3558, -2222, -533, 453, -1
     - 1919, -199, 394
     - 13
     - 0.0030
     - 0.0049
     - (0.0065)

EST_WINDOW is 8 at every K, because longer windows leave fewer windows after settling and the passes. At
K = 4 BETA_K changes the tracker figure by less than 1% from 4 to 9. At the reset setting the same
figures are 0.0030, 0.0032, 0.0041 and 0.0058 Ts (floor) and 0.0040, 0.0043, 0.0054 and 0.0077 Ts
(tracker), and the block's residual on the same RTL is 0.0050, 0.0055, (0.0056, 0.0068) and (0.0195) Ts.
The residuals come from ``cal_rmse_dual`` (K = 4 and 16) and ``cal_rmse_single`` (K = 8 and 32) with
``+WEIGHTS``, ``+FILTER``, ``+BETA_K`` and ``+EST_W`` set as in the table, run through
``scripts/run_tests.sh --one``, as RMS values over the groups of seeds 1 to 6 (small build) and seed 1
in brackets (large build). The best setting lowers the residual by a third at K = 4 and 8 and by a
factor of three at K = 32, and still misses 0.002 Ts at every K.

It does not hold the spur target. In ``cal_spurs_single`` and ``cal_spurs_dual`` with the same plusargs
(seeds 1 to 20, both builds), 71 of 80 runs meet -70 dBc, against 72 at the reset setting. The large
build gains: single seeds 2 and 6 and dual seeds 2 and 12, which miss at the reset setting, meet (worst
single run -70.2 dBc). The small build loses single seeds 19 and 20 (-67.7 and -64.4 dBc, tones at 0.228
and 0.240 fs) and dual seeds 3 and 10 (-69.8 and -59.3 dBc), and the large build loses dual seed 19
(-67.4 dBc). Small single seed 10, small dual seed 20 (-56.6 dBc) and large dual seeds 10 and 20 miss
with both settings. The model shows why the high tones suffer. The Gaussian modes are flat, but the
slowest spatial mode of a tone keeps a modal gain of only 0.012 to 0.023 at K = 8 to 32 (0.022 at K = 8
near 0.24 fs, 0.024 at 0.09 fs), against 1.6 to 2.0 for lag 1 in every mode. That mode converges up to
150 times slower than with the reset weights. The same weights also leave 0.0019 Ts of the 0.002 Ts ramp
of ``track_drift_single`` 5 (K = 8) unfollowed at TRACK_FLOOR 7, and 0.0017 Ts in ``track_drift_single``
1 of the large build. The reset weights therefore stay at lag 1, until the weight search constrains the
modal gain of every tone mode after the filter, not only before it.

Gain floor and drift
--------------------

TRACK_FLOOR sets the smallest loop gain, 2^-TRACK_FLOOR. It decides how fast the tracker follows a skew
drift and how long it keeps averaging. Each relative error is a first-order loop with a time constant
of about T = 2^TRACK_FLOOR / g + 2^BETA_K / W + 2 windows, with g the modal gain (1.95 for lag 1 at the
0.09 fs tone of ``track_drift_single``). A drift of r per window leaves a lag of r T once the loop has
settled, and a ramp of N windows leaves r T (1 - exp(-N / T)) at its end. We ran the drift tests, which
keep their own BETA_K of 11 and TRACK_INIT of 4, at floors of 7, 9 and 12, and the spur and RMSE tests
at the reset settings with only TRACK_FLOOR changed (``scripts/run_tests.sh`` with ``+TRACK_FLOOR``, on
the RTL before the late offset and gain loop runs).

.. list-table::
   :header-rows: 1

   * - TRACK_FLOOR
     - T (windows)
     - Drift left after 0.002 Ts over 2^16 frames (Ts)
     - Drift followed with a lag of 0.001 Ts (Ts per 2^16 frames)
     - Spur runs met
     - Residual, K = 4, 8, 16, 32, seed 1 (Ts)
   * - 7
     - 75
     - 0.00052 to 0.00059
     - 0.0034
     - 78 of 80
     - 0.0031, 0.0067, 0.0112, 0.0253
   * - 9
     - 273
     - 0.00128 to 0.00160
     - 0.00094
     - 80 of 80
     - 0.0020, 0.0028, 0.0043, 0.0182
   * - 12 (reset)
     - 2114
     - 0.00188
     - 0.00012
     - 80 of 80
     - 0.0020, 0.0028, 0.0043, 0.0182

The drift figures come from ``track_drift_single`` 1, 2 and 5 and ``track_drift_dual`` 1 of the small
build and ``track_drift_single`` 1 of the large build, at 12 from ``track_drift_single`` 5 alone. The
model gives 0.00058, 0.0013 and 0.0019 Ts for the same ramp. The residuals are those of
``cal_rmse_dual`` (K = 4 and 16) and ``cal_rmse_single`` (K = 8 and 32) seed 1 at 2^17 frames, RMS
over the groups of a run. The spur runs are the 80 lines of ``cal_spurs_single`` and
``cal_spurs_dual``.

Only a floor of 7 or below follows the ramp of ``track_drift_single``, whose lag bound must stay below
half the ramp. At 7 the small dual runs of seeds 10 and 20 miss -70 dBc (-65.3 and -65.8 dBc). In both,
the group with the tone at 0.12439 fs (K = 4, near fs/8) keeps 0.0010 and 0.0017 Ts of sampling error
against 0.0001 and 0.0006 Ts at 12, with the same offsets and gains. The error stays constant from 2^15
frames on, so the faster loop follows a bias rather than noise. The residual of the RMSE runs rises by
39% to 162%, and the block's own estimate by 40% to 127%, because the loop stops averaging after 32
updates and the step learners are armed from then on.

At the reset TRACK_INIT of 1 the gain shift reaches 9 after 224 updates and 10 after 480. Tracking
starts after 2^14 frames at the earliest, so within 2^17 frames every floor from 9 up gives the same
tracker gains, and the spur and RMSE runs at 9 and 12 differ only where a step learner, armed once the
shift has reached the floor, runs at 9 (own estimate 0.0078 against 0.0071 Ts at K = 8). Over 2^20
frames the floor of 9 stops the averaging. The residual then stays at 0.0025 Ts at K = 4 and 8, 0.0051
at K = 16 and 0.0066 Ts at K = 32, where at 12 it falls to 0.00085, 0.00073, 0.0015 and 0.0014 Ts.

The reset value therefore stays at 12. It follows about 0.00012 Ts per 2^16 frames with a lag of
0.001 Ts, and a system that needs faster drift tracking can lower TRACK_FLOOR at the cost above.

Offset and gain loops
---------------------

A tone near a multiple j fs/K is a slow rotation in every sub-ADC. Its window mean in channel c is a
phasor of the same size in every channel, with the channel's phase 2 pi f c, so it looks like an offset
pattern in spatial mode j that turns by theta per window. In the same way a tone near an odd multiple of
fs/(2K) gives a turning pattern of channel powers. The loops remove such a pattern only by averaging
it over windows. A plain mean over n windows leaves at most 1/(n abs(2 sin(theta/2))) of it, and its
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

Tracker on window sums
----------------------

The budget runs above left four large misses (single seeds 2 and 6, dual seeds 2 and 12) to a fixed
sampling error in spatial mode round(2fK), which loading the true skews removed. We checked the
mechanism on single seed 2 by changing BETA_K alone: the sampling error is 0.0120 Ts at BETA_K 10,
0.0030 Ts at 12 and 0.0012 Ts at 14, which scales as the ripple that the recursion leaves at 2fK.
Every tone on a bin of the 8192-point FFT advances that ripple by a whole number of cycles per
256-slot window at K = 16 and 32, so the committed C and P read at every window end carry the same
error, and the tracker takes it for skew.

In TRACK the MSD bank now sums each window (window mode of the specification, Estimator state), and
the tracker's power term is the window's W2. We compared three designs on the same runs before the
model followed, with the worst spur at 2^17 frames in dBc:

.. list-table::
   :header-rows: 1

   * - Large run
     - Recursive C and P
     - Window C, recursive P
     - Window C and W2
   * - single 2
     - -66.90
     - -72.46
     - -82.36
   * - single 6
     - -58.12
     - -64.53
     - -83.43
   * - dual 2
     - -61.60
     - -67.70
     - -82.87
   * - dual 12
     - -61.38
     - -67.77
     - -81.71

The power term must change with C, because the recursive P carries the same coherent ripple. A
window sum cancels the ripple exactly only when the window holds whole ripple cycles. At K = 4 and 8
a tone like 0.12439 fs leaves 0.18 of the ripple in each window sum with a phase that turns from
window to window, against 0.008 for the recursion at BETA_K 12. On the recursive loops of that
comparison small dual seed 10 fell from -72.45 to -66.76 dBc. With the offset and gain loop change and
the tracker start change beside it, the same run gives -71.9 dBc and every small spur run meets the
target (``make test``). A recursion over the window sums (one step per window) would keep the
cancellation and damp the turning residual as today's recursion does; it was not built.

Windows at a change of input
----------------------------

After the schedule change three corner runs missed the spur target after some corners, while nothing
moved during the corners themselves. We reran them with ``+BUDGET`` (lines taken from the model,
which the scoreboard holds to the registers, so the runs keep their timing) and split each log at
the corners. The residuals point at one window in every case:

- The window that holds the start of a corner input can still pass qualification, and the loops ran
  on it. The next window fails, so no later window corrects it. In large single seed 1 the corner-0
  window (tone at fs/K, which looks like an offset pattern) left 0.40 LSB RMS of offset error in
  spatial mode 1 against 0.02 LSB at the baseline. The offset family alone predicts -70.1 dBc at
  fs/K, and -69.35 dBc was measured. At a loop gain of 2^-9 the error was still 0.38 LSB after
  corner 4, so the misses after corners 1 and 2 are the same window.
- Large dual seed 1 shows the same 0.40 LSB in both groups after corner 0 (-69.7 dBc measured,
  -70.0 dBc predicted by the offsets alone).
- Small dual seed 1 missed with -69.49 dBc after the silence corner, where the loops of both groups
  ran on two windows between the corner's start and its first window of silence alone. In runs whose
  budget reads shifted the corners by a few hundred slots, the corner-0 window left 1.08 LSB RMS of
  offset error (-61.4 dBc). With ``+TRUTH_OG`` (offsets and gains loaded, loops at 2^-15) every corner
  passed (worst -74.9 dBc), and with ``+TRUTH_SKEW`` the miss stayed (-61.6 dBc).

The loop count holds while a corner fails (OG_COUNT is unchanged across every corner), so the count
does not restart and is not the cause. The gain floor matters only through the weight of the one
window: at the count reached by the corners (about 520) the linear schedule gives 1/(n + 1), close to
2^-9, so a lower floor would not have helped, and the halving schedule passed only because it took
half as much of the window.

We therefore let the loops run one window late once both loop shifts have reached 4 (Offset and gain
loops in the interface specification). A window is taken only when the windows before and after it
have also qualified for the group, so neither the window before a failing one nor the window after
one enters the coefficients. The loop then sees two windows of delay, which is stable at gains of
2^-4 and below. Early in the ramp, where the gains are large, the loops still run on the window just
decided, and a window taken there is diluted by the mean of the later ones. The worst spur after any
corner, from ``scripts/run_tests.sh --one <build> <test> 1`` (with ``+BUDGET`` for the offset figures,
which leaves the runs unchanged):

.. list-table::
   :header-rows: 1

   * - Run
     - Before
     - Late runs
     - Offset error after corner 0
   * - small ``cal_corners_dual``
     - -69.49 dBc (corner 3)
     - -70.35 dBc (corner 5)
     - 0.02 LSB RMS
   * - large ``cal_corners_single``
     - -69.35 dBc (corner 0)
     - -75.97 dBc (corner 1)
     - 0.020 LSB RMS (0.40 before)
   * - large ``cal_corners_dual``
     - -69.32 dBc (corner 2)
     - -72.94 dBc (corner 2)
     - 0.024 and 0.021 LSB RMS (0.41 and 0.40 before)

The large figures before the change come from budget runs that still read the registers, which moved
them by a clock edge, so they differ from the plain runs by a few tenths of a dB.

What was left after the corners was sampling error. The skew tracker also ran on the window that holds
the start of a corner, and in large single seed 1 it left 0.0015 Ts RMS after corner 0 against
0.00005 Ts at the baseline, which alone predicts -77.2 dBc. In large dual seed 1 it predicted
-74.9 dBc for group 1 after corner 2.

We therefore let the tracker run one window late as well (Tracking in the interface specification).
Each run keeps y(m) of its own window, and the next run of the group updates from it, so a window is
taken only when the windows on both sides of it qualify. We first started the late runs at gain
shift 4. At the reset settings the shift is 6 from the first run, so the tracker always ran late,
and so it did in the drift tests (TRACK_INIT 4). The table compares the RTL before and after that change alone, on the
same runs (``scripts/run_tests.sh --one <build> <test> 1``). The sampling error is the residual that
the run prints at the end of each corner, the largest over the corners and groups.

.. list-table::
   :header-rows: 1

   * - Run
     - Worst spur after a corner, before
     - After
     - Sampling error after a corner, before
     - After
   * - small ``cal_corners_single``
     - -74.22 dBc (corner 3)
     - -82.65 dBc (corner 2)
     - 0.00439 Ts
     - 0.00007 Ts
   * - small ``cal_corners_dual``
     - -70.35 dBc (corner 5)
     - -70.22 dBc (corner 5)
     - 0.00288 Ts
     - 0.00037 Ts
   * - large ``cal_corners_single``
     - -75.97 dBc (corner 1)
     - -81.28 dBc (corner 3)
     - 0.00224 Ts
     - 0.00020 Ts
   * - large ``cal_corners_dual``
     - -72.94 dBc (corner 2)
     - -80.32 dBc (corner 2)
     - 0.00195 Ts
     - 0.00008 Ts

The worst small dual figure is the clipping corner, whose windows pass by design, and its sampling
error was not the cause before the change either.

The RMSE and drift runs do not lose by the late runs. The RMS over groups and seeds at 2^17 frames of
``cal_rmse_dual`` and ``cal_rmse_single`` (seeds 1 to 6 of the small build, 1 to 3 dual and 1 and 2
single of the large build) is:

.. list-table::
   :header-rows: 1

   * - K
     - Groups
     - Eq. (15) RMSE, before
     - After
     - Residual, before
     - After
   * - 4
     - 12
     - 0.00924 Ts
     - 0.00918 Ts
     - 0.00450 Ts
     - 0.00451 Ts
   * - 8
     - 6
     - 0.00733 Ts
     - 0.00729 Ts
     - 0.00452 Ts
     - 0.00437 Ts
   * - 16
     - 6
     - 0.00638 Ts
     - 0.00641 Ts
     - 0.00422 Ts
     - 0.00383 Ts
   * - 32
     - 2
     - 0.01591 Ts
     - 0.01439 Ts
     - 0.01564 Ts
     - 0.01422 Ts

Single groups move both ways, the eq. (15) RMSE by 0.87 to 1.06 times and the residual by 0.46 to
1.12 times its figure before. The drift runs (``track_drift_single`` 1 and 2 and ``track_drift_dual``
1 and 2 of the small build, ``track_drift_single`` 1 of the large build) leave 0.00025 to 0.00035 Ts
of lag against 0.00025 to 0.00034 Ts before, with bounds of 0.00045 to 0.00060 Ts. The extra window of
delay adds one window to the loop's time constant, which is several tens of windows at the floor of
these tests.

With the late runs from shift 4 on, ``cal_spurs_dual`` small seed 20 (tones at 0.240 and 0.124 fs)
missed the spur target with -68.9 dBc, against -71.4 dBc without late runs. We did not isolate the
cause beyond the schedule: the late runs delay every update and skip the windows before a failing
one, which matters most while the gain is still large. We therefore start the late runs at shift 8,
where a window taken wrongly would stay in d for hundreds of windows. The runs below were made with
the shift as the only change (``scripts/run_tests.sh``, seed 1 unless named).

.. list-table::
   :header-rows: 1

   * - Run
     - No late runs
     - From shift 4
     - From shift 8
   * - small ``cal_spurs_dual`` 20, worst spur
     - -71.42 dBc
     - -68.93 dBc
     - -72.03 dBc
   * - small ``cal_spurs_dual`` 10, worst spur
     - -75.07 dBc
     - -72.61 dBc
     - -74.81 dBc
   * - small ``cal_corners_single``, worst spur after a corner
     - -74.22 dBc
     - -82.65 dBc
     - -82.64 dBc
   * - small ``cal_corners_dual``, worst spur after a corner
     - -70.35 dBc
     - -70.22 dBc
     - -70.27 dBc
   * - large ``cal_corners_single``, worst spur after a corner
     - -75.97 dBc
     - -81.28 dBc
     - -81.28 dBc
   * - large ``cal_corners_dual``, worst spur after a corner
     - -72.94 dBc
     - -80.32 dBc
     - -80.30 dBc
   * - small ``cal_rmse_dual``, residual per group
     - 0.00054, 0.00283 Ts
     - 0.00025, 0.00248 Ts
     - 0.00051, 0.00254 Ts
   * - small ``cal_rmse_single``, residual
     - 0.00294 Ts
     - 0.00271 Ts
     - 0.00290 Ts

At shift 8 the drift tests, whose floor is 6, never run late, and their lag is that of the tracker
without late runs.

Windows after a failing input
-----------------------------

The late rule above guards the window in which a failing input starts, but a failing input can also
end inside a window. A tone at fs/M that fills six windows and the first 70 slots of the seventh fails
the six, while the seventh passes because the tone is a minority of its slots, and so does the eighth.
The late loops and the late tracker then took the seventh, whose channel means hold 70/256 of the
tone, and the late gains kept it for hundreds of windows. A late run now takes a window only when its
group also ran on the window before it (Offset and gain loops and Tracking in the interface
specification), so a window next to a failing one on either side is never taken.

The runs below compare the two rules (``scripts/run_tests.sh``, seed 1 unless named). The random
sequences run the six corners of ``cal_corners_single`` in random order, each from a random slot to a
random slot, with calibration running.

.. list-table::
   :header-rows: 1

   * - Run
     - Window after only
     - Both sides
   * - large ``cal_corner_end``, fs/M ending 70 slots into a window
     - -65.63 dBc
     - -83.21 dBc
   * - small ``cal_corner_end``, fs/M ending 90 slots into a window
     - -63.87 dBc
     - -82.37 dBc
   * - ``cal_corner_end +RANDOM_CORNERS``, seeds 1 to 12 of each build
     - 11 of 24 runs miss -70 dBc (-54.4 to -69.9 dBc)
     - no miss (four rounds per seed)
   * - small ``cal_corners_single``, worst spur after a corner
     - -82.64 dBc
     - -82.60 dBc
   * - small ``cal_corners_dual``, worst spur after a corner
     - -70.27 dBc
     - -73.74 dBc
   * - large ``cal_corners_single``, worst spur after a corner
     - -81.28 dBc
     - -81.28 dBc
   * - large ``cal_corners_dual``, worst spur after a corner
     - -80.30 dBc
     - -78.93 dBc

Over every ``cal_corner_end`` run of ``make regress`` (612 spectra after a corner in 40 runs) the
worst spur was -74.5 dBc with this rule alone, and is -73.8 dBc with check 6 in its present form. The corner tests freeze the block at the end of each corner, so the first
window after the release is no longer taken, which costs each corner one more window of loop delay.
The 80 spur runs keep their worst figures, and the RMSE residual over seeds 1 to 6 moved by -3% to
+5% per interleave factor (README, Measured results).

Variance spread on steady input
-------------------------------

The variance-spread check (check 6, Qualification in the interface specification) sums the squared
deviations of all channel variances of a group and bounds the sum by the group variance. A tone at an
odd multiple of fs/(2K) gives a sum that depends only on its pattern amplitude rho, so it is refused at
any phase. On steady input each channel variance still scatters by about sqrt(2/W) of its mean (0.088
at W = 256). A bound on each channel alone refused many such windows at K = 32, and the sum averages
that scatter over the channels.

We applied both forms, in the integer arithmetic of the specification, to the same windows of
band-limited Gaussian input made as in Gaussian test input above. The front end has the mismatch of
the targets (skews within 0.06 Ts at the skewed instants, gains within 2%, offsets within 16 LSB), and
QUAL_SPREAD is at its reset value of 16384. Every seed from 1 to 400 draws one front end and runs
1,000 consecutive windows, so every figure comes from 400,000 windows. The count of failing windows is
in brackets.

.. code-block:: text

   python3 dv/python/tic_spread_band.py --steady --raw --w 8 9 --windows 1000 --seeds 400

.. list-table::
   :header-rows: 1

   * - K
     - Each channel, W = 256
     - Check 6, W = 256
     - Each channel, W = 512
     - Check 6, W = 512
     - Bound over mean SD, W = 256
   * - 4
     - 2.3e-4 (93)
     - 2.8e-4 (113)
     - 0
     - 0
     - 7.75
   * - 8
     - 9.5e-3 (3,805)
     - 3.5e-4 (139)
     - 1.2e-4 (46)
     - 0
     - 5.31
   * - 16
     - 0.049 (19,493)
     - 1.5e-5 (6)
     - 1.2e-3 (477)
     - 0
     - 4.40
   * - 32
     - 0.133 (53,039)
     - 0
     - 4.4e-3 (1,755)
     - 0
     - 4.06

- At K = 16 and 32 the bound is about four times the mean of SD. At K = 32 no window came within 0.92
  of the bound.
- At K = 4 and 8 the bound lies further above the mean, but SD has only K - 1 degrees of freedom and a
  long tail, and about 3 windows in 10^4 fail. At K = 4 that is slightly more than the per-channel
  form refused.
- With the small residual gains and offsets of a converged calibration (no ``--raw``, seeds 1 to 100,
  100,000 windows) check 6 fails in 1.7e-4, 2.4e-4, 3e-5 and 0 of the windows at W = 256 and K = 4 to
  32. The spread comes from the input, not from the mismatch.
- At 500 LSB RMS with 0.5 LSB of white noise (``--rms 500 --noise 0.5``, seeds 1001 to 1100, 100,000
  windows) the same four figures are 3.0e-4, 3.6e-4, 2e-5 and 0.

Without ``--steady`` the script sweeps a tone away from an odd multiple of fs/(2K) (0.125, 0.1875,
0.15625 and 0.140625 fs at K = 4, 8, 16 and 32) with a random phase in every window. With converged
gains every window fails within 0.393 fs/(KW) at W = 256, and none fails beyond 0.394 fs/(KW), where
rho falls to 0.25 (K = 4 and 32, ``--k 4 32 --w 8 --points 451 --reach 0.45 --windows 16 --seeds 16``).
Out to 4 fs/(KW) no tone beyond that band failed at any K (``--w 8 --points 401 --reach 4 --windows 16
--seeds 32``).

With gains within 2% (the same sweep with ``--raw --seeds 64``) every window fails within 0.38 fs/(KW),
and some fail out to about 0.41 fs/(KW). At K = 4 two thirds of a random gain pattern lies on
average in the spatial mode of the tone, where it adds to rho in amplitude. Tones on the first side
lobe of rho (0.217, near 0.71 fs/(KW)) then fail in up to 2% of the windows, from 7 of the 64 front
ends. At K = 8, 16 and 32 no tone beyond 0.40 fs/(KW) failed. With converged gains, as above, the
side lobe passes.

Each steady window that the bound on each channel alone refused cost the late loops and the late
tracker three windows (Windows after a failing input). The RMSE runs of ``make regress`` on the RTL
with each form of check 6 give the residual below, RMS over the groups of seeds 1 to 6 at 2^17 frames.

.. list-table::
   :header-rows: 1

   * - K
     - Each channel
     - Check 6
   * - 4
     - 0.0045 Ts
     - 0.0045 Ts
   * - 8
     - 0.0043 Ts
     - 0.0042 Ts
   * - 16
     - 0.0058 Ts
     - 0.0053 Ts
   * - 32
     - 0.0099 Ts (0.0088 over seeds 7 to 30)
     - 0.0086 Ts (0.0076 over seeds 7 to 30)

Over 2^20 frames the runs of one seed cannot settle the comparison. The residual then lies near
0.002 Ts for hundreds of windows, mostly in mode pair 1 (Slowest modes at K = 32), so the frame from
which it holds 0.002 Ts is the last crossing of a noisy curve. We ran the 2^20-frame runs of the large
build on release 1.0, which refused with the bound on each channel and took a window unless it or the
window after it failed, and on the present RTL. The runs are ``make rmse-long`` with
``RMSE_RUNS=large:cal_rmse_single`` and seeds 1 to 24 (K = 32), and with
``RMSE_RUNS=large:cal_rmse_dual`` and seeds 1 to 8 (K = 16, two groups each).

.. list-table::
   :header-rows: 1

   * - K
     - Groups
     - Residual at 2^20 frames, release 1.0
     - Present RTL
     - Groups lower on the present RTL
     - Groups that hold 0.002 Ts within 2^20 frames, release 1.0 and present
   * - 16
     - 16
     - 0.00141 Ts
     - 0.00147 Ts
     - 8
     - 14 and 11
   * - 32
     - 24
     - 0.00259 Ts
     - 0.00251 Ts
     - 12
     - 14 and 13

The residuals are RMS over the groups. Seed 1 at K = 32 holds 0.002 Ts from 704,512 frames on release
1.0 and from 1,032,192 frames now, although the present run is the lower of the two at 39 of the 49
reports from 2^18 frames on and is above 0.002 Ts at only one report after 655,360 frames. Group 1
of K = 16 seed 1 ends at 0.00215 Ts, its only report above 0.002 Ts after 2^19 frames. Seed 19
sets much of both K = 32 figures. Its residual grows on both RTLs, from 0.0013 Ts (present) and
0.0016 Ts (release 1.0) near 2.5 x 10^5 frames to 0.0068 and 0.0079 Ts at 2^20 frames, as a bow in
pair 1, and we have not isolated why.

We also tested whether the windows that the bound on each channel refused carried larger tracker
errors, so that refusing them helped the long average. ``dv/python/tic_spread_noise.py`` draws the
steady windows of the sweep above, forms the tracker's per-window ring solution in floating point at
the reset weights and splits its noise into mode pairs. Over 400 front ends of 1,000 windows each
(``--k 32 16 --seeds 400 --windows 1000``):

.. list-table::
   :header-rows: 1

   * - K
     - Refused by the bound on each channel
     - Noise of a refused window over a passed one, pair 1 and all pairs
     - Average of the passed windows over that of every window, pair 1
     - The same with the three-window rule
   * - 16
     - 4.9%
     - 1.28 and 1.48
     - 1.04
     - 1.15
   * - 32
     - 13.3%
     - 1.02 and 1.11
     - 1.15
     - 1.54

The last two columns are variance ratios of a plain average over the same span of windows. A
straying channel variance adds mostly local noise, which the ring solve weights down, and refusing a
window lowers the variance of the average only if its noise exceeds about twice that of the others,
so in this model taking every window is the better rule. The model leaves out integer rounding, the
offset and gain loops, trims and the gain schedule. We found no change that would move
the 2^20-frame figures of seed 1 other than by chance, and they are listed in the known issues.

Skew RMSE before the tracker's late runs
----------------------------------------

These are the figures of the RTL with the late offset and gain loop runs, window-mode MSD sums and the
window-sum tracker, before the tracker ran late, from ``make regress`` (reset settings, Gaussian input to 0.2 fs). The residual and
the own estimate are the RMS over the groups of seeds 1 to 6 at 2^17 frames, and the frame counts come
from the 2^20-frame runs of seed 1.

.. list-table::
   :header-rows: 1

   * - K
     - Floor (Ts)
     - Tracker theory (Ts)
     - Residual (Ts)
     - Own estimate (Ts)
     - Residual holds 0.002 Ts from (frames)
   * - 4
     - 0.0030
     - 0.0038
     - 0.0045 (1.18)
     - 0.0092
     - 327,680 and 573,440
   * - 8
     - 0.0032
     - 0.0040
     - 0.0045 (1.13)
     - 0.0073
     - 475,136
   * - 16
     - 0.0041
     - 0.0051
     - 0.0056 (1.10)
     - 0.0077
     - 933,888 and 507,904
   * - 32
     - 0.0058
     - 0.0073
     - 0.0109 (1.49), 0.0079 (1.08) over seeds 7 to 30
     - 0.0117
     - 884,736

The ratio to the tracker theory is in brackets. The own estimate does not hold 0.002 Ts within 2^20
frames at any K (0.0040 to 0.0092 Ts at 2^20 frames), for the reason given in Step information within
2^17 frames. At K = 4 to 16 the residual lies within 25% of the theory. At K = 32 it does over the 24
seeds that were not used to find the excess, and seeds 1 to 6 lie in the tail that Slowest modes at
K = 32 describes.
