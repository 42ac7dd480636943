=====================================
Turbana-TIADC interface specification
=====================================

Turbana-TIADC calibrates a time-interleaved 12-bit converter of M sub-ADCs. Every clock it takes one
frame of M samples, corrects each sample for its sub-ADC's offset, gain and sampling skew, and sends
the frame on as one AXI4-Stream beat. A calibration plane beside the sample path estimates the
coefficients blindly from the corrected output and moves the analog skew trims of the clock generator.

This document specifies what is seen at the ports and registers. It is written so that a bit-exact
reference model can be built from it without the RTL. Where the RTL of a feature is not yet in the
repository, the README and the known-issues list say so. The estimator equations cite the paper
"An efficient blind timing skews estimation for time-interleaved analog-to-digital converters"
(Zou, Li and Chen), referred to below as the reference paper.

Builds and clock
================

We build two configurations from one source. The build is chosen by the define ``TIC_SMALL``.

.. list-table::
   :header-rows: 1

   * - Build
     - Define
     - Lanes M
     - Single-input mode
     - Dual-input mode
   * - Large
     - none
     - 32
     - K = 32
     - 2 x K = 16
   * - Small
     - ``TIC_SMALL``
     - 8
     - K = 8
     - 2 x K = 4

The block has one clock, the 425 MHz frame clock ``clk_i``, and one asynchronous active-low reset
``rst_ni``. The APB port runs on ``clk_i``, so there is no clock-domain crossing.

Ports
=====

All ports are sampled or driven on the rising edge of ``clk_i``. Arrays are packed with lane 0 in the
least significant position.

.. list-table::
   :header-rows: 1
   :widths: 22 6 14 58

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk_i``
     - in
     - 1
     - Frame clock.
   * - ``rst_ni``
     - in
     - 1
     - Asynchronous active-low reset. Release is synchronized inside the block.
   * - ``in_valid_i``
     - in
     - 1
     - The frame on ``in_sample_i`` is valid. Low marks a missing frame.
   * - ``in_sample_i``
     - in
     - M x 12
     - One sample per physical lane, two's complement. Physical lane p is bits 12p+11 to 12p.
   * - ``in_ovr_i``
     - in
     - M
     - Overrange bit per physical lane.
   * - ``frame_sync_i``
     - in
     - 1
     - Frame-sync pulse shared by several converter slices. Marks the frame presented in the same
       cycle, whether or not it is valid.
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control.
   * - ``paddr_i``
     - in
     - 16
     - APB4 byte address. Bits 1 and 0 are ignored.
   * - ``pwdata_i``
     - in
     - 32
     - APB4 write data.
   * - ``pstrb_i``
     - in
     - 4
     - APB4 write strobes. Only full-word writes are accepted.
   * - ``pprot_i``
     - in
     - 3
     - APB4 protection. Ignored.
   * - ``pready_o``
     - out
     - 1
     - APB4 ready.
   * - ``prdata_o``
     - out
     - 32
     - APB4 read data. Zero when ``pready_o`` is low and after a write.
   * - ``pslverr_o``
     - out
     - 1
     - APB4 error response, valid with ``pready_o``.
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - Output beat valid. There is no TREADY.
   * - ``m_axis_tdata_o``
     - out
     - M x 16
     - Corrected samples in time order, logical lane l in bits 16l+15 to 16l.
   * - ``m_axis_tuser_o``
     - out
     - M + 2
     - Bits M-1 to 0: overrange flag per logical lane. Bit M: discontinuity of group 0.
       Bit M+1: discontinuity of group 1.
   * - ``trim_code_o``
     - out
     - M x 7
     - Skew trim code per physical lane (sub-ADC), bits 7p+6 to 7p.
   * - ``trim_update_o``
     - out
     - 1
     - Update strobe, high for one cycle when ``trim_code_o`` takes new values.
   * - ``irq_o``
     - out
     - 1
     - Level interrupt.

Slots and timing convention
---------------------------

We number rising edges of ``clk_i``. *Slot n* is the set of values of ``in_valid_i``,
``in_sample_i``, ``in_ovr_i`` and ``frame_sync_i`` sampled at edge n. Every edge is a slot, whether the
frame is valid or not, and the sample path advances by one slot every clock. *Frame n* means the frame
of slot n. Slot 0 is the first slot the block takes after reset (see Reset).

Modes and lane groups
=====================

A mode splits the M lanes into G groups of K = M/G channels. In single-input mode G = 1 and K = M. In
dual-input mode G = 2 and K = M/2. Group g carries one input, and channel c of group g is the sample with
time index K n + c of that input in frame n. Channel c of group g sits on logical lane l = g K + c, and
we also call l the channel index.

The lane map of a mode gives, for every logical lane l, the physical lane ``LANE_MAP[l]`` it is taken
from. Each mode has its own map, and both reset to the identity. A map must be a permutation before a
switch into its mode is accepted. The running mode's map cannot be written, so a map only ever changes
the datapath through a mode switch.

On the output, TDATA carries the logical lanes in order. In dual-input mode the lower half (lanes 0 to
K-1) carries input 0 and the upper half input 1. The trim codes go out per physical lane, each lane
getting the code of the channel that the running mode maps onto it.

Sample path
===========

The sample path is one pipeline with a fixed latency of **15 slots** in every mode. The beat of slot n is
presented on the AXI4-Stream port so that it is sampled at edge n + 15. ``m_axis_tvalid_o`` at edge
n + 15 equals ``in_valid_i`` of slot n, except that slots the block did not take (before slot 0) give a
low TVALID. When TVALID is low, TDATA and TUSER are zero.

.. code-block:: text

   edge      n     n+1   n+2   n+3   n+4   n+5   n+6   n+7   n+8 ... n+13  n+14  n+15
   slot n    in    ingest---------->window  offset/gain---->  derivative/product-->out   sampled
                   (clip, commit tag, lane map)   (n+1 joins at n+4)

The stage split is 4 ingest (input register, commit decision, two lane-map stages), 4 offset and gain
(the window that waits for frame n+1, subtract, multiply, round), 6 skew correction (three derivative
adder stages, product, sum, round and saturate) and 1 output register.

Ingest
------

For every valid slot the 12-bit sample x of each physical lane is taken as it is. For an invalid slot
every sample is replaced by zero and every clip flag by zero. A sample is *clipped* when its overrange
bit is set or its code is -2048 or +2047. The lane map of the slot's mode then reorders samples and clip
flags into logical lanes.

Offset and gain
---------------

Each sample is scaled to the output format, x' = 16 x, and corrected with the coefficient set of the
slot that it enters (see Coefficient sets). With o and g of its channel,

.. code-block:: text

   u = x' - o                                   18-bit signed
   y = u + ((u * g + 2^17) >>> 18)              18-bit signed

where ``>>>`` is an arithmetic shift, so the product is rounded half up at 2^-18.

Skew correction
---------------

The correction of output slot n uses the samples of its group in time order, including the four
samples on each side that come from frames n-1 and n+1. Every one of these samples, whichever frame it
came from, is corrected with the set of slot n. With y[t] the corrected group stream and t = K n + c,

.. code-block:: text

   D1 = (A1 (y[t+1] - y[t-1]) + A2 (y[t+2] - y[t-2]) + A3 (y[t+3] - y[t-3]) + A4 (y[t+4] - y[t-4])
         + 2^9) >>> 10                                               24-bit signed, 2^-4 LSB
   D2 = (B0 y[t] + B1 (y[t+1] + y[t-1]) + B2 (y[t+2] + y[t-2]) + B3 (y[t+3] + y[t-3])
         + B4 (y[t+4] + y[t-4]) + 2^13) >>> 14                       21-bit signed
   s  = e * D2 - 4 (d * D1)                                          44-bit signed, 2^-26 LSB
   z  = sat16(y[t] + ((s + 2^25) >>> 26))

d is the channel's fine skew clamped to plus or minus 31457 (0.03 Ts), and e is the channel's e field.
sat16 saturates to -32768 and +32767. The derivative coefficients carry 14 fraction bits:

.. list-table::
   :header-rows: 1

   * - k
     - 0
     - 1
     - 2
     - 3
     - 4
   * - A_k (first derivative)
     -
     - 13888
     - -4133
     - 1054
     - -148
   * - B_k (second derivative)
     - -48192
     - 27477
     - -3953
     - 633
     - -61

The first-derivative error is below 0.08% up to 0.24 fs and the second-derivative error below 0.02%.
B sums to zero, so a constant input has D2 = 0. With every coefficient at zero, u = x', the gain and
skew terms are exactly zero, and z equals 16 x bit for bit.

The sign convention is the usual one: a channel whose instant is late by d Ts gives y(t + d Ts), and
z = y - d Ts y' + (d Ts)^2 y''/2 removes the error to second order.

Stream flags
------------

TUSER bit l is the clip flag of logical lane l of the slot. Discontinuity is flagged for a valid slot n
when any of the following holds, and both group bits carry the same flag:

- slot n-1 or slot n+1 is invalid, because the derivative taps reach into it,
- slot n-1 or slot n+1 runs a different mode from slot n,
- slot n is *unsettled*: it lies between a code strobe that changes the sampling instants of its mode
  and the landing of those codes (mode switch, hardware reset and calibration reset, see Trim).

A trim event of the calibration (or a software trim move) does not flag frames, because its landing
is compensated on exactly the landing frame.

Coefficient sets
================

A coefficient set holds, per channel, the fields below.

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Format
     - Range
   * - offset o
     - 12 signed
     - output LSB (1/16 of a converter LSB)
     - -2048 to 2047
   * - gain deviation g
     - 16 signed
     - 2^-18
     - -0.125 to 0.125 - 2^-18
   * - fine skew d
     - 16 signed
     - 2^-20 Ts
     - -31457 to +31457 (plus or minus 0.03 Ts)
   * - e = d^2 / 2
     - 16 unsigned
     - 2^-26 Ts^2
     - 0 to 30199

e is never written directly. Wherever d is written, e is computed with it as
``e = (d * d + 2^14) >> 15`` and both are stored in the same cycle.

Working sets and the write port
-------------------------------

Each mode has its own working set. The datapath never reads a working set. The working set of the running
mode is changed by

- a software apply, which copies the selected fields of the staging set (see Registers),
- a trim landing, which replaces d and e of the event's channels by the event's held pairs,
- a calibration reset, which clears it,
- loop write-backs from the estimators, one channel per cycle through a single write port.

A loop write-back is a read-modify-write. A write-back presented in the cycle after edge t is stored
at edge t + 1, with its e. It carries the epoch at which it read the set. The epoch
advances on every software apply, mode switch, calibration reset, and at the start and at the landing of
every trim event, and the port drops a write-back whose epoch is stale. A loop write-back in the same
cycle as a commit that changes the working set is dropped. Write-backs are dropped, not held, so a loop
always recomputes from the current value.

Commit banks
------------

The datapath reads one of four commit banks. Every slot carries a bank tag from ingest to the last
stage that uses a coefficient, and every stage indexes the bank by the slot's own tag. A *commit* on
slot n copies a snapshot into a free bank and tags slot n and every later slot with it, so no output
frame ever mixes two sets.

The ring is specified exactly, because it decides on which slot a deferred commit lands.

- ``cur`` is the bank tagged onto new slots. After reset it is bank 0 and every bank holds zeros.
- When a commit on slot n replaces ``cur`` by bank b, the old bank is *held* for 12 slots. It is free
  again for a commit on slot n + 12 or later.
- At slot n a bank is free when it is not ``cur`` and not held. ``free(n)`` counts the free banks before
  the commit of slot n, from 0 to 3.
- A commit writes the lowest-numbered free bank.
- At most one commit happens per slot. Requests that meet on one slot merge into one snapshot as given
  in the table below.

Commit sources
--------------

.. list-table::
   :header-rows: 1
   :widths: 18 40 42

   * - Source
     - Slot it applies to
     - Rule
   * - Sync
     - The slot whose ``frame_sync_i`` is high, if an apply or a mode switch is armed for frame sync and
       the previous sync commit was at least 12 slots earlier.
     - Always taken. An armed request that meets a sync closer than 12 slots to the previous sync commit
       stays armed for the next sync, and ``ERR.SYNC_HELD`` is set. The rule depends only on the sync
       stream, so every slice behaves alike.
   * - Landing
     - The landing slot of a trim event or calibration reset (strobe slot + 1 + S).
     - Always taken. The event itself only starts on a slot with free(n) of at least 2.
   * - Deferrable
     - The first slot at which free(n) = 3, no trim event is busy, and no sync or landing commit is
       taken.
     - Immediate apply, immediate mode switch and loop results. An immediate request reports pending in
       ``STATUS`` until it is taken.

A request written by an APB transfer that completes at edge k is first considered for slot k + 1. It
is accepted or refused on the state after the decisions of slot k - 1, so a commit on slot k - 1 already
counts, although a read completing at edge k does not show it yet.

Outcome of requests that meet on one slot:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests on one slot
     - Outcome
   * - Sync apply and landing
     - One commit. The snapshot is the working set after the apply, with the event's channels replaced by
       their held pairs, which are also written back into the working set.
   * - Sync mode switch and landing
     - The switch cancels the event (see Trim events), so the only commit is the switch's.
   * - Mode switch and apply (both at sync, or both immediate)
     - One commit. The switch is done first and the apply loads the staging fields into the new mode's
       working set.
   * - Sync and a waiting deferrable request
     - The sync commit is taken. The deferrable request stays pending, because free(n) drops below 3.
   * - Landing and a waiting deferrable request
     - Cannot meet, because no deferrable commit is taken while an event is busy.
   * - Staging write and apply on one slot
     - A commit on slot n copies staging as it stands after edge n, so it includes a staging write that
       completes at edge n. A staging write always completes before a later transfer can complete.
   * - Calibration reset and a sync commit
     - The calibration reset is not taken on a slot with a sync commit. It waits for a later slot.
   * - Loop write-back and any commit that changes the working set
     - The write-back is dropped.

With these rules the two exact-slot sources always find a bank. A deferrable commit leaves two free
banks. A sync commit can take one of them, and a trim event cannot start until two are free again, so its
landing has a bank. The next sync is at least 12 slots away, by which time the banks held by the earlier
commits are free.

Trim
====

Each mode's context holds a 7-bit code and a step size per channel. The codes reset to 64 and the steps
to 2097 (0.002 Ts, in 2^-20 Ts units). A code above 64 advances the channel's sampling instant by
(code - 64) steps, so the total skew correction of a channel is (code - 64) x step + d.

Strobe and landing
------------------

When codes change, ``trim_code_o`` takes the new values and ``trim_update_o`` is high for the one cycle
after edge n, where n is the *strobe slot*. The converter takes the frames of slots n + 1 + S and later
with the new codes, where S is the settling latency in ``TRIM_CTRL.SETTLE`` (1 to 5, reset 4). Slot
n + 1 + S is the *landing slot*.

S is bounded at 5 so that a mode switch flags at most 8 frames: the last old-mode slot, the switch slot,
and the S + 1 slots up to and including the landing.

Trim events
-----------

A trim event moves the codes of one or more channels of the running mode. For each moved channel it
holds the post-landing pair, computed from the working set when the event is accepted,

.. code-block:: text

   d' = clamp(d - (new_code - old_code) * step, -31457, +31457)
   e' = (d' * d' + 2^14) >> 15

An event written by an APB transfer that completes at edge k is accepted at edge k. The codes, steps
and skews it uses are those at acceptance, so later writes of ``TRIM_STAGE``, ``TRIM_STEP`` or the
staging set, which are allowed while it is busy, do not change it. Its strobe slot is
the first slot n of at least k + 4 with free(n) of at least 2. The
codes go out with the strobe. On the landing slot a landing commit copies the working set with the
event's channels replaced by the held pairs, and writes the pairs into the working set in the same
cycle. A sync commit between strobe and landing copies the plain working set, which is right because the
analog step has not arrived. Only one event is busy at a time. An event is *busy* from acceptance until
its landing or cancellation. An event strobe and a switch or reset strobe can fall on consecutive slots,
and ``trim_update_o`` is then high for two cycles, each cycle being one strobe.

- A software trim move (``TRIM_MOVE``) is an event on every channel whose ``TRIM_STAGE`` code differs
  from its running code. It is accepted only while calibration is frozen, no event is busy and no apply
  is pending.
  Otherwise ``ERR.MOVE_REFUSED`` is set and nothing happens.
- A mode switch cancels a busy event. If its strobe has gone out, the held pairs are written into the
  outgoing context's working set, whose codes already include the move, and the landing commit is not
  made. If the strobe has not gone out, the event is dropped and ``ERR.MOVE_REFUSED`` is set.
- A calibration reset cancels a busy event from the slot after its request. Its landing commit is not
  made, even when the calibration reset is taken on the event's own landing slot, its held pairs are
  never folded into a context, and ``ERR.MOVE_REFUSED`` is not set. A software move accepted while a
  calibration reset waits to be taken is cancelled the same way.

Automatic events from the estimators (threshold crossings and acquisition handoff) use the same
mechanism. The reference channel's code never moves.

Trim step assumption
--------------------

Every channel's skew, the reference channel's included, lies within plus or minus 0.06 Ts, so a channel
can sit 0.12 Ts from the pinned reference. The codes cover what the digital range of plus or minus
0.03 Ts leaves, 0.09 Ts, with 63 codes on the short side of 64. With a true step 20% short of nominal
that needs a nominal step of at least 0.09 / (63 x 0.8) = 0.0018 Ts. The reset step of 0.002 Ts meets
this, and the step registers accept 1888 (0.0018 Ts) to 65535.

Mode switch
-----------

A switch is requested through ``MODE`` and is taken at a frame sync (a sync commit) or at once (a
deferrable commit). On the switch slot f the lane map and the bank change together, and the new mode's
working set is committed. The new mode's codes are strobed with strobe slot f, so they land on slot
f + 1 + S. Slots f to f + 1 + S are unsettled and flagged, and slot f - 1 is flagged because its
look-ahead taps see slot f. ``IRQ_STATUS.SWITCH_DONE`` is set at edge f + 2 + S, one edge after the
landing slot. A switch taken while a calibration reset waits for its landing cancels that landing
commit, because the reset counts as a busy event. The cleared working set stays in the outgoing
context.

A switch into a mode whose map is not a permutation, or a request while another switch is pending, is
refused with ``ERR.SWITCH_REFUSED``. A switch to the running mode is allowed. It re-applies the mode's lane
map and strobes its codes.

Freeze and calibration reset
----------------------------

``CTRL.FREEZE`` stops loop write-backs and new automatic trim events. An event whose strobe has gone out
still lands, and ``STATUS.FREEZE_ACK`` is set once freeze is on and no event is busy. The estimators keep
running, so release resumes without windup.

Writing 1 to ``CTRL.CAL_RESET`` requests a calibration reset. It cancels any busy event and is taken at
the first slot n, from the slot after the request on, with free(n) of at least 2. On slot n the running
mode's working set is cleared to zero, its learned steps return to 2097, its codes return to 64 and are
strobed (strobe slot n), and the estimators' live and committed state is cleared and marked invalid. A
landing commit of the cleared set is tagged on slot n + 1 + S. Slots n to n + 1 + S are unsettled and
flagged, so no unflagged frame combines reset codes with old coefficients. From the slot it is taken
until its landing, a calibration reset counts as a busy trim event (``STATUS.TRIM_BUSY``, no deferrable
commit, software moves refused). The sample path keeps running throughout.

Calibration plane
=================

The estimators tap the corrected output z. This section fixes their formats and rules. The figures
behind the estimator structure are in the estimator notes (doc/estimator.rst).

Eligibility
-----------

A slot of group g is eligible for estimator updates when it is valid, not flagged discontinuous, not in
a warm-up period, and no clipped sample lies in slots n-1, n or n+1 of the group.

Qualification windows
---------------------

The calibration plane works in windows of W = 2^w slots, w in ``EST_WINDOW`` (8 to 16). tic_qual keeps
its own window sums, which are not gated. At the end of each window a group qualifies when all of these
hold:

.. list-table::
   :header-rows: 1

   * - Statistic
     - Test
     - Tone at f
     - Gaussian flat to 0.2 fs
     - White noise
   * - bandwidth, sum C / (2 sum P)
     - inside [``QUAL_BW_LO``, ``QUAL_BW_HI``]
     - 1 - cos(2 pi f / fs), 0.937 at 0.24 fs
     - 0.243
     - 1.0
   * - lag ratio, sum C2 / sum C
     - above ``QUAL_LAG``
     - at least 2.1 inside fs/4
     - at least 2.1
     - 1.0
   * - power, sum P
     - above ``QUAL_POWER``
     -
     -
     -
   * - clipped slots
     - below ``QUAL_CLIP``
     -
     -
     -
   * - mean channel variance / group variance
     - above ``QUAL_VAR``
     - near 0 at a multiple of fs/K
     - 1
     - 1
   * - spread of channel variances about their mean
     - below ``QUAL_SPREAD``
     - large at odd multiples of fs/(2K)
     - small
     - small

Gated estimators keep a live and a committed state. Eligible slots update the live state. At the end of
a window that qualifies, the committed state takes the live state. At the end of a window that fails,
the live state is restored from the committed state. Loops read only committed state. Parameter changes
take effect at the next window start. A mode switch and a calibration reset clear both live and committed
state and mark it invalid, and the loops wait for the first window that qualifies in the new mode.

MSD bank
--------

For every adjacent pair of a group, the wrap pair included, the bank forms u = (z_m[n] - z_{m-1}[n])^2 and
for the wrap pair u = (z_0[n] - z_{K-1}[n-1])^2, eq. (4) and (10) of the reference paper. u is 32-bit
unsigned. The accumulators are 48-bit unsigned with 16 fraction bits in recursive mode.

- Block mode, eq. (10): C is the sum of N = 2^b eligible values of u, b from 4 to 16, so it cannot
  overflow.
- Recursive mode, eq. (11) with beta = 2^-k, k from 4 to 20:
  ``C <- C - (C >> k) + (u << (16 - k))`` for k up to 16, and
  ``C <- C - (C >> k) + ((u + 2^(k-17)) >> (k - 16))`` for k above 16. C settles at 2^16 E[u], so it
  holds the largest possible u. Both shifts are logical.

The bank keeps the same accumulators for the lag-2 and lag-3 differences (z[t] - z[t - l])^2 of every
channel, wrap pairs included, and per-channel sums of z and z^2 with the same recursion. The
qualification uses the lag-1 and lag-2 sums, and the tracker uses all three lags.

Acquisition and tracking
------------------------

Acquisition solves eq. (9) with the noise term of eq. (13): per pair v = C - 2 sigma^2 with sigma^2
from ``EST_SIGMA2``, clamped to zero when negative (each clamp is counted), r = sqrt(v), B the group mean
of r, A_m the cyclic sum of r from the reference channel ``EST_REF``, and skew A_m / B - (m - ref). The
first pass starts after the offset and gain loops have been settled for ``ACQ_SETTLED`` windows. Each
pass hands its result to the trim split.

Tracking works once per committed window on MSDs measured after correction. Per lag l from 1 to 3,
kappa_l = sum C_l / (2 sum P) comes from the shared divider, and the normalized deviation
D_l(c) = C_l(c) - kappa_l (P(c) + P(c - l)) is formed at full accumulator precision. It has zero mean for
any stationary input once the skews are corrected, and no first-order gain term. The channel error is
e_m = sum over l = 1 to 3 and k = 0 to 1 of w(l, k) (D_l(m - k) - D_l(m + l + k)), divided by the group
mean of C_1, with channel indices wrapping around the group and six weights per mode in registers. The
ring is solved first (2 r_m - r_(m-1) - r_(m+1) = e_m with zero mean, by two cyclic prefix sums), then
a symmetric 5-tap filter across the channel ring is applied, and d_m is updated with loop gain
``TRACK_GAIN``, halved each time the window count doubles. Common-mode leakage pulls the group mean of d
to zero, and anti-windup stops integration toward the clamp. The estimator notes give the figures
behind this structure and the default weights. It replaces the plain lag-1 neighbor imbalance, which
leaves the skew error at 0.013 Ts at K = 32 after 2^17 frames. The offset and gain loops carry the same common-mode
leakage and round their updates without bias, so the group means of o and g cannot drift.

Step learning
-------------

After each single-code step, the change of d_m - d_ref over ``LEARN_PERIOD`` windows, with the
precompensation applied, updates the channel's learned step by a fraction 2^-``LEARN_SHIFT``. Using the
difference from the reference cancels the common-mode shift that the leakage adds after every landing.
A code at 0 or 127 stops further steps in that direction and sets ``IRQ_STATUS.TRIM_RAIL``.

Registers
=========

APB4 with 32-bit data and 16-bit byte addresses. Every transfer has one wait state: ``pready_o`` is low in
the first access cycle and high in the second. A transfer completes with ``pslverr_o`` high, and has no
effect, when

- the address is not mapped,
- it is a write with ``pstrb_i`` other than 4'b1111,
- it is a write to a read-only register,
- a written field is out of its range, or bits outside the fields are not zero (signed fields must be a
  sign extension),
- it writes the lane map of the running mode, or any lane map while a mode switch is pending.

Reads of write-only action registers return zero, and ``pstrb_i`` is ignored on reads. A transfer that
completes at edge k takes effect at edge k, and a read returns the state before edge k. A commit or any other decision on
slot n (working set, ``STATUS``, codes, steps) is visible from edge n + 1, so a read that completes at
edge k shows the decisions of slots up to k - 2. ``STATUS.FREE_BANKS`` read at edge k is free(k - 1).
``ERR`` and ``IRQ_STATUS`` bits caused by slot n are set at edge n + 1. When hardware
sets a W1C bit at the same edge as software clears it, the set wins. In the small build the array words
for lanes 8 and above are unmapped. A request that is well formed but cannot be taken in
the block's present state (an apply, a switch, a move) completes without error and sets a bit of ``ERR``.

Control and status
------------------

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Address
     - Name
     - Access
     - Fields (reset)
   * - 0x0000
     - ``ID``
     - RO
     - [31:16] 0x5443, [15:8] M, [7:0] version 1
   * - 0x0004
     - ``CTRL``
     - RW
     - [0] FREEZE (0). [1] CAL_RESET, write 1 to request, reads 0. Every write also writes FREEZE, so a
       calibration reset request carries the present FREEZE value.
   * - 0x0008
     - ``STATUS``
     - RO
     - [0] MODE running. [1] SWITCH_PENDING. [2] APPLY_PENDING. [3] FREEZE_ACK. [4] TRIM_BUSY.
       [6:5] BANK (``cur``). [10:8] FREE_BANKS (free(n) of the present slot).
   * - 0x000C
     - ``MODE``
     - RW
     - [0] TARGET (0 single, 1 dual). [1] AT_SYNC. A write requests a switch to TARGET, at the next frame
       sync when AT_SYNC is 1. Reads return the last value written (0).
   * - 0x0010
     - ``APPLY``
     - WO
     - [0] OFFSET, [1] GAIN, [2] SKEW, [8] AT_SYNC. A write with any of bits 2 to 0 set requests an apply of
       those staging fields, at the next frame sync when AT_SYNC is 1. Refused (``ERR.APPLY_REFUSED``) when
       an apply is pending, or when SKEW is set and calibration is not frozen or a trim event is busy.
   * - 0x0014
     - ``TRIM_CTRL``
     - RW
     - [2:0] SETTLE (4), 1 to 5.
   * - 0x0018
     - ``TRIM_MOVE``
     - WO
     - [0] write 1 to request a software trim move.
   * - 0x001C
     - ``ERR``
     - W1C
     - [0] APPLY_REFUSED. [1] SWITCH_REFUSED. [2] MOVE_REFUSED. [3] SYNC_HELD.
   * - 0x0020
     - ``IRQ_STATUS``
     - W1C
     - [0] QUAL_LOSS0, [1] QUAL_LOSS1, [2] EST_RANGE, [3] TRIM_RAIL, [4] PATTERN, [5] CAPTURE_DONE,
       [6] SWITCH_DONE, [7] ACQ_DONE.
   * - 0x0024
     - ``IRQ_ENABLE``
     - RW
     - [7:0] (0). ``irq_o`` is a flop holding the OR of ``IRQ_STATUS & IRQ_ENABLE`` as they stand
       after each edge, so it has no extra cycle of lag.
   * - 0x0028
     - ``PATTERN``
     - RW
     - [1:0] checker mode (0): 0 off, 1 ramp, 2 PRBS. 3 is out of range.
   * - 0x002C
     - ``PATTERN_ERR``
     - W1C
     - [M-1:0] sticky error per physical lane. Writing 1 also clears the lane's count.
   * - 0x0030
     - ``OVR_STATUS``
     - W1C
     - [M-1:0] sticky clip flag per channel. Writing 1 also clears the channel's count.

Arrays
------

Each array has one word per lane at base + 4 l, for l from 0 to M-1. Signed fields read back sign
extended to 32 bits.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - Base
     - Name
     - Access
     - Field (reset)
   * - 0x0100
     - ``PATTERN_COUNT[p]``
     - RO
     - [15:0] error count of physical lane p, saturating (0).
   * - 0x0180
     - ``OVR_COUNT[l]``
     - RO
     - [15:0] clipped valid slots of channel l, saturating (0).
   * - 0x0200
     - ``LANE_MAP_SINGLE[l]``
     - RW
     - [log2 M - 1:0] physical lane of logical lane l in single-input mode (l).
   * - 0x0280
     - ``LANE_MAP_DUAL[l]``
     - RW
     - same for dual-input mode (l).
   * - 0x0400
     - ``OFFSET_STAGE[l]``
     - RW
     - [11:0] staging offset (0).
   * - 0x0480
     - ``GAIN_STAGE[l]``
     - RW
     - [15:0] staging gain deviation (0).
   * - 0x0500
     - ``SKEW_STAGE[l]``
     - RW
     - [15:0] staging fine skew, -31457 to 31457 (0).
   * - 0x0580
     - ``ESQ_STAGE[l]``
     - RO
     - [15:0] e of the staging skew (0).
   * - 0x0600
     - ``OFFSET[l]``
     - RO
     - working set of the running mode
   * - 0x0680
     - ``GAIN[l]``
     - RO
     - working set of the running mode
   * - 0x0700
     - ``SKEW[l]``
     - RO
     - working set of the running mode
   * - 0x0780
     - ``ESQ[l]``
     - RO
     - working set of the running mode
   * - 0x0800
     - ``TRIM_STAGE[l]``
     - RW
     - [6:0] code for the next software trim move of channel l (64).
   * - 0x0880
     - ``TRIM_CODE[l]``
     - RO
     - [6:0] running code of channel l.
   * - 0x0900
     - ``TRIM_STEP[l]``
     - RW
     - [15:0] step of channel l in the running mode's context, 1888 to 65535 (2097).

Calibration plane registers
---------------------------

These registers belong to the estimators, the capture buffer and the snapshots. Their addresses are
fixed here. Their fields are refined together with the estimator RTL.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 60

   * - Address
     - Name
     - Access
     - Fields
   * - 0x0040
     - ``CAPTURE_CTRL``
     - RW
     - [0] ARM, [1] AT_SYNC, [2] SOURCE (0 corrected output, 1 lane-mapped input), [8] DONE (RO).
   * - 0x1000
     - ``EST_CTRL``
     - RW
     - [0] RECURSIVE, [5:1] BETA_K (4 to 20), [12:8] BLOCK_LOG2 (4 to 16), [20:16] EST_REF channel.
   * - 0x1004
     - ``EST_WINDOW``
     - RW
     - [4:0] w (8 to 16).
   * - 0x1008
     - ``EST_SIGMA2``
     - RW
     - [31:0] sigma^2 in u units (output LSB squared).
   * - 0x100C to 0x1020
     - ``QUAL_BW_LO``, ``QUAL_BW_HI``, ``QUAL_LAG``, ``QUAL_POWER``, ``QUAL_CLIP``, ``QUAL_VAR``
     - RW
     - qualification bounds
   * - 0x1024
     - ``QUAL_SPREAD``
     - RW
     - qualification bound
   * - 0x1030 to 0x103C
     - ``TRACK_GAIN``, ``OG_GAIN``, ``ACQ_PASSES``, ``ACQ_SETTLED``
     - RW
     - loop gains and acquisition control
   * - 0x1040 to 0x104C
     - ``TRIM_THRESHOLD``, ``LEARN_PERIOD``, ``LEARN_SHIFT``, ``EST_STATUS``
     - RW, RO
     - trim split and step learning
   * - 0x1100
     - ``SNAPSHOT``
     - RW
     - [0] write 1 to capture every 48-bit accumulator of the last committed window.
   * - 0x2000
     - ``SNAP_C[l]``
     - RO
     - three words per pair: [15:0], [31:16] and [47:32] of C, at 0x2000 + 16 l.
   * - 0x4000
     - ``CAPTURE[f][w]``
     - RO
     - capture buffer, 256 frames, readable once stopped.

Reset
=====

There is one clock domain and one hardware reset. Asserting ``rst_ni`` resets every flop of the block at
once, asynchronously. Release is synchronized through two flops: let r be the first rising edge at which
``rst_ni`` is sampled high; the block's logic leaves reset after edge r + 1, and slot 0 is sampled at edge
r + 2. Slots before slot 0 are not taken and give TVALID low. They count as invalid slots with zero samples,
so the derivative taps of slot 0 see zeros in frame -1 and slot 0 is flagged.

During reset and the synchronizer's release cycles no port accepts a transfer. ``pready_o``, TVALID and
``trim_update_o`` are low, and ``trim_code_o`` is 64 on every lane. An APB transfer whose setup phase
starts in the first cycle after ``rst_ni`` rises waits in its access phase and completes normally after
reset ends.

After hardware reset every register and context holds its reset value, every bank holds zeros and the
codes are 64. The block strobes the reset codes with strobe slot 0, so that the converter's codes and the
block's never disagree. Slots 0 to 1 + S (S = 4 after reset) are unsettled and flagged.

A calibration reset (``CTRL.CAL_RESET``) clears only the calibration state of the running mode, as
described under Freeze and calibration reset. It never stops the sample path and never affects APB.

Test-pattern checker and overrange counters
===========================================

The checker runs on the physical lanes before the lane map. For every physical lane, when ``PATTERN`` is
not off and slots n-1 and n are both valid, sample x[n] is compared with the value predicted from x[n-1],
taken as a 12-bit word:

- ramp: x[n-1] + 1, modulo 4096,
- PRBS: ``{x[n-1][10:0], x[n-1][11] ^ x[n-1][5] ^ x[n-1][3] ^ x[n-1][0]}``.

A mismatch in slot n sets the lane's bit in ``PATTERN_ERR`` and increments its count at edge n + 2. ``IRQ_STATUS.PATTERN`` is set
at the edge after any bit of ``PATTERN_ERR`` goes from 0 to 1, so further mismatches on a lane whose bit
is already set raise no new interrupt.

For every valid slot n, each channel whose clip flag is set increments ``OVR_COUNT`` and sets its bit in
``OVR_STATUS`` at edge n + 4. The counts saturate at 65535. A clear and a new event at the same edge
leave the bit set and the count at 1.
