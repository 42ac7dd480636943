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

Every port of the block is timed with a fifth of the period (470 ps) outside the block on both sides.
Each unit is also synthesized alone under the same port budget, which does not add up across a
boundary between two units, so a path between units has one owner:

- The path spends the budget of the receiving unit. The sending unit drives every port that another
  unit reads from a register, with no more than 470 ps of logic and wire after the clock edge, which is
  what the receiving unit's own timing assumes.
- A port that needs more logic after its register spends the sending unit's budget. The receiving unit
  must then take that port into a register with no logic in between.
- The reset synchronizer's output is asynchronous and is not a data path.

The assembled top (every unit netlist read beside the top) decides whether a path meets.

Units past 40,000 cells are laid out module by module, and every module laid out alone is timed with
the same 470 ps outside each port, as is a unit's own logic with its large modules cut out. Most
ports at such a cut are registered on one side. That side needs less than 470 ps (a clock-to-output
or setup time and the wire), and the side with logic has the rest of the period, as at a boundary
between units. A cut port with logic on both sides is not bounded by the two layouts together, and
its paths are timed whole only before placement, in the unit's own synthesis.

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
came from, is corrected with the set of slot n. Across a mode change, frames n - 1 and n + 1 enter
with their own lane maps and are grouped into channels by the mode of slot n. With y[t] the corrected
group stream and t = K n + c,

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
  and the landing of those codes (mode switch, hardware reset and calibration reset, see Trim), or
  it lies in the run that a calibration reset leaves after cancelling a trim event whose strobe has
  gone out (see Trim events).

Apart from that run, a trim event of the calibration (or a software trim move) does not flag frames,
because its landing is compensated on exactly the landing frame.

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

A loop write-back is a read-modify-write. A write-back presented in the cycle after edge t is registered
at edge t + 1, its e is formed, and it is stored at edge t + 2 together with e. It carries the epoch at which it read the set. The epoch
advances on every software apply, mode switch, calibration reset, and at the acceptance and at the
landing of every trim event, and the port drops a write-back whose epoch is stale. A loop write-back in the same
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
n + 1 + S is the *landing slot*. Each strobe uses S as it stands at its strobe slot, so a write of
``TRIM_CTRL.SETTLE`` changes only the landings of later strobes. A ``TRIM_CTRL`` write that completes
at edge n applies to a strobe on slot n.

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
the first slot n of at least k + TRIM_PREP with free(n) of at least 2, where TRIM_PREP = M + 4 leaves
time to prepare the held pairs of all M channels through one multiplier and one squarer. The
codes go out with the strobe. On the landing slot a landing commit copies the working set with the
event's channels replaced by the held pairs, and writes the pairs into the working set in the same
cycle. A sync commit between strobe and landing copies the plain working set, which is right because the
analog step has not arrived. Only one event is busy at a time. An event is *busy* from acceptance until
its landing or cancellation. An event strobe and a switch or reset strobe can fall on consecutive slots,
and ``trim_update_o`` is then high for two cycles, each cycle being one strobe.

- A software trim move (``TRIM_MOVE``) is an event on every channel whose ``TRIM_STAGE`` code differs
  from its running code. It is accepted only while calibration is frozen, no event is busy and no apply
  is pending.
  Otherwise ``ERR.MOVE_REFUSED`` is set and nothing happens. With no such channel the move is still an
  event. It strobes the unchanged codes, is busy, and makes its landing commit.
- A mode switch cancels a busy event. If its strobe has gone out, the held pairs are written into the
  outgoing context's working set, whose codes already include the move, and the landing commit is not
  made. If the strobe has not gone out, the event is dropped and ``ERR.MOVE_REFUSED`` is set.
- A calibration reset cancels a busy event from the slot after its request. Its landing commit is not
  made, even when the calibration reset is taken on the event's own landing slot, and
  ``ERR.MOVE_REFUSED`` is not set. Its held pairs reach a context only through a mode switch, as given
  in the next item. A software move accepted while a calibration reset waits to be taken is cancelled
  the same way.
- A mode switch taken while the calibration reset still waits to be taken, after the reset has
  cancelled an event whose strobe had gone out, writes that event's held pairs into the outgoing
  context's working set, as a switch does for a busy event after its strobe. The outgoing codes
  already include the move, so the pairs must follow them. This holds on the first slot of the
  cancellation and on later slots, before or after the event's landing slot has been reached. Only
  the first such switch writes the pairs. The landing commit is still not made, and the calibration
  reset is taken later on the new running mode.
- The converter still takes the codes of a cancelled software move or automatic event whose strobe
  has gone out, from the event's landing slot L on, with no compensation. A sync commit or fewer
  than two free banks can hold the calibration reset back past L. When it is taken on a slot n
  later than L, slots L to n - 1 are unsettled and flagged like the reset's own slots. A calibration
  reset taken on or before L needs no such run, because its own unsettled slots cover L.

Automatic events from the estimators (threshold crossings and acquisition handoff) use the same
mechanism. An automatic event never moves the reference channel's code. A software move can.

Trim step assumption
--------------------

Every channel's skew, the reference channel's included, lies within plus or minus 0.06 Ts, so a channel
can sit 0.12 Ts from the pinned reference. The codes cover what the digital range of plus or minus
0.03 Ts leaves, 0.09 Ts, with 63 codes on the short side of 64. With a true step 20% short of nominal
that needs a nominal step of at least 0.09 / (63 x 0.8) = 0.0018 Ts. The reset step of 0.002 Ts meets
this, and the step registers accept writes of 1888 (0.0018 Ts) to 65535. A learned step estimates the
true step, which can be 20% short of the smallest nominal step, so step learning clamps to 1510 to
65535.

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

The switch slot f is seen by register writes from edge f + 1 on. A ``TRIM_STEP`` write that completes
at edge f therefore goes to the outgoing mode's context, and a software move accepted at edge f is
cancelled by the switch before its strobe (``ERR.MOVE_REFUSED``). A move accepted at the edge of the
slot where a calibration reset is taken is cancelled the same way, without the error bit.

Freeze and calibration reset
----------------------------

``CTRL.FREEZE`` stops loop write-backs and new automatic trim events. An event whose strobe has gone out
still lands, and ``STATUS.FREEZE_ACK`` is set once freeze is on and no event is busy. The estimators keep
running, so release resumes without windup.

Writing 1 to ``CTRL.CAL_RESET`` requests a calibration reset. It cancels any busy event and is taken at
the first slot n, from the slot after the request on, with free(n) of at least 2. On slot n the running
mode's working set is cleared to zero, its learned steps return to 2097, its codes return to 64 and are
strobed (strobe slot n), its offset and gain loop counts and fractions are cleared, and the
estimators' live and committed state is cleared and marked invalid. A
landing commit of the cleared set is tagged on slot n + 1 + S. Slots n to n + 1 + S are unsettled and
flagged, so no unflagged frame combines reset codes with old coefficients. Slots before n are flagged
as well when the reset has cancelled a trim event after its strobe (see Trim events). From the slot
it is taken until its landing, a calibration reset counts as a busy trim event (``STATUS.TRIM_BUSY``,
no deferrable commit, software moves refused). An apply still pending on slot n is dropped and
``ERR.APPLY_REFUSED`` is set, so the landing commits the cleared set. An apply accepted at edge n is
not pending on slot n and is kept. The sample path keeps running
throughout.

Calibration plane
=================

The calibration plane watches the corrected output and moves the coefficients and the trim codes. It
works per group: in single-input mode one group of K = M channels, in dual-input mode two groups of
K = M/2. Channel c of group g is logical lane gK + c, channel indices wrap around the group, and we
write K = 2^kappa. Nothing in this section ever crosses a group boundary.

The plane taps the beat of slot n, as it leaves on the stream at edge n + 15, together with the mode,
generation and restart flag of the slot. Every time below is an edge number relative to a slot
number. When a value "is set at edge X", a read that completes at edge X + 1 or later shows it.

Generation and restart
----------------------

The block keeps a 9-bit generation counter. It advances on the slot of a mode switch, on the slot where
a calibration reset is taken, on the slot of an apply that includes SKEW, and on slot k + 1 after a write
of ``EST_CTRL`` that changes EST_REF completes at edge k. Every slot carries the generation it was
taken with. A slot that is the switch slot of a mode switch, or the slot where a calibration reset is
taken, carries the *restart* flag.

A result of the plane (loop write-backs, an acquisition pass, a tracking event) belongs to the
generation of the last slot of its window. Nothing of a window's work starts when that is not the
present generation at the read point (below), and an automatic event is refused when its generation is
not the present one at its request. For a request at edge k that is the generation after slot k - 1, so
a skew apply taken on slot k - 1, or an ``EST_CTRL`` write that changes EST_REF and completes at edge
k - 2, refuses it. Together with the epoch of the write port, this is how a mode
switch, a calibration reset, a skew load or a reference change cancels work already in flight.

The counter advances at most once per slot, and both of these compares come at most 160 + 3M slots
after the last slot of the window (256 in the large build). That is fewer than the 512 counts of the
counter, so a compare never meets a count that has wrapped back to the window's generation.

Windows
-------

The plane counts windows of W = 2^w slots at the tap. A window starts at slot 0 after hardware reset,
on the slot after the last slot of the previous window, and on every slot with the restart flag. A
restart ends the window in progress without a decision. Each window uses the calibration registers
(``EST_*``, ``QUAL_*``, ``OG_GAIN``, ``TRACK_*``, ``ACQ_*``, ``TRIM_THRESHOLD``, ``LEARN_*``) as they
stand after edge S + 16, S being its first slot, so a change under traffic takes effect at the next
window start. ``CTRL.FREEZE`` is the exception and is used as it stands at each decision below.

Below, E is the last slot of a window, and the window's work follows a fixed schedule.

.. list-table::
   :header-rows: 1

   * - Edge
     - Name
     - Work
   * - E + 48
     - decision (CAL_DECIDE)
     - qualification decided, committed state updated or restored, working set and epoch read
   * - E + 160 + i
     - write-backs (CAL_WRITE)
     - write-back i stored (presented after edge E + 158 + i). i = l: offset of lane l; i = M + l: gain
       of lane l; i = 2M + l: skew of lane l
   * - E + 160 + 3M
     - event (CAL_EVENT)
     - loop commit request, acquisition or tracking event request, ``ACQ_EST`` and interrupts

The estimators take the sample terms of a slot 33 slots after the tap sees it, so the decision of a
window at edge E + 48 falls after the estimators have taken slot E and before they take slot E + 1.
We delay the estimators rather than leave them idle for the decision latency at the start of every
window, because such a periodic gap mixes a tone within a few bins of a multiple of fs/(KW) down to
a constant and biases the offset and skew estimates of every channel. The schedule of one window ends
before the decision of the next, since W is at least 256.

Eligibility and sample terms
----------------------------

Slot n is eligible for group g when it is valid, not flagged discontinuous, and no lane of group g has
its clip flag set in slots n - 1, n or n + 1. The flagged slots after a restart are the warm-up.

With z_c[n] the 16-bit output of channel c in slot n, the sample terms of channel c are

.. code-block:: text

   u_L(c)[n] = (z_c[n] - z_(c-L)[n])^2          L = 1, 2, 3, c >= L          32-bit unsigned
   u_L(c)[n] = (z_c[n] - z_(c-L+K)[n-1])^2      c < L (wrap pairs)
   q(c)[n]   = z_c[n]^2                                                    31-bit unsigned

so u_L(c) is the pair that ends on channel c, eq. (4) of the reference paper for L = 1.

Estimator state
---------------

Each channel has a live and a committed copy of

.. list-table::
   :header-rows: 1

   * - State
     - Unit
     - Format
     - Sample
   * - C_L(c), L = 1, 2, 3
     - tic_msd
     - 48-bit unsigned
     - u_L(c)
   * - P(c)
     - tic_offgain
     - 48-bit unsigned
     - q(c)
   * - A(c)
     - tic_offgain
     - 48-bit signed
     - z_c

and each group a live and committed count of eligible slots since its last clear, saturating at 2^17,
and a committed-valid flag. On every eligible slot of its group a state S with sample x is updated
with k = BETA_K of the window, eq. (11) with beta = 2^-k:

.. code-block:: text

   S <- S - (S >> k) + (x << (16 - k))                     k <= 16
   S <- S - (S >> k) + ((x + 2^(k - 17)) >> (k - 16))      k > 16

The shifts are logical for C and P and arithmetic for A. S settles at 2^16 times the mean of x. P and A
always use this recursion. C uses it too, except in the two other modes of the group's MSD bank:

- Block mode: C <- C + u for the first N = 2^b eligible slots after the clear (b = BLOCK_LOG2),
  eq. (10), and later eligible slots leave C unchanged.
- Window mode: C and the count, live and committed, are cleared at the start of every window, as by
  the sequencer clear below, and C <- C + u for every eligible slot of the window.

The sum of 2^16 values below 2^32 cannot overflow 48 bits, and the recursion settles below 2^48 for
any input. The bank mode of a group is fixed for a whole window and is set by the state after edge
S + 16, like the window's registers (Windows). It is window mode when the group is in TRACK in the
running mode, block mode when the group collects an acquisition pass (from the clear that starts or
repeats the pass until the clear that follows its last landing) and RECURSIVE is 0, and recursive mode
otherwise.

The tracker reads window sums because a tone near a multiple of fs/(2K) gives each pair's MSD a slow
ripple at 2fK cycles per slot. The recursion leaves about 2^-BETA_K / (2 pi delta) of it, with delta
the distance of 2fK from the nearest integer, and a tone on an FFT bin advances that ripple by a whole
number of cycles per window, so a recursive C read at every window end keeps the same error and the
tracker takes it for skew. A sum over the whole window cancels it, and the tracker's own gain schedule
averages the windows.

At the decision edge E + 48 each group's committed state takes its live state as it stands after slot
E if the window qualifies and is marked valid, and otherwise its live state is restored from the
committed state. Slot E + 1 then updates the state that the decision left. The loops, the solver and
the tracker read the committed state as the last decision left it. On a slot R with the restart
flag, the live and committed state of both groups are cleared, the counts zeroed and the
committed-valid flags cleared before the estimators take slot R, so a snapshot reads zeros until the
next commit. The sequencer also clears C and the count of a group (live and committed) at the start
of a window S, before the estimators take slot S, when a pass starts or repeats and after an
acquisition landing (see Calibration sequence), and window mode does the same at every window start.
These clears keep P, A and the committed-valid flag. Between two slots the order is: the
decision of the window that ends on the first, the restart clear, the sequencer clear, then the
update with the second. The clip lookahead groups the lanes of slots n - 1 and n + 1 by the mode of
slot n.

Qualification
-------------

tic_qual decides each window from sums that are not gated. They run over every slot n of the window,
valid or not (an invalid slot has z = 0), with W = 2^w:

.. code-block:: text

   SC1 = sum_n sum_c u_1(c)[n]     SC2 = sum_n sum_c u_2(c)[n]      SP = sum_n sum_c q(c)[n]
   S1(c) = sum_n z_c[n]            S2(c) = sum_n q(c)[n]            clips = slots with a clipped lane
   V(c)  = (W S2(c) - S1(c)^2) >> 2w
   SV    = sum_c V(c)
   G     = (K W SP - (sum_c S1(c))^2) >> (2w + 2 kappa)

   t     = max(0, bitlen(SP) - w - 16)
   V'(c) = V(c) >> t        SV' = sum_c V'(c)        SQ = sum_c V'(c)^2        G' = G >> t
   SD    = K SQ - SV'^2

V(c) is the channel's variance and G the group's, both in output LSB squared and rounded down.
bitlen(x) is the number of bits of x without leading zeros. SD is K times the sum of the squared
deviations of V'(c) from their mean, so it is never negative. Because V(c) and K G are at most SP / W,
the shift t keeps V'(c) and K G' below 2^16. The window qualifies for group g when all seven checks
pass. Bit i of the group's fail reasons is set when check i fails.

.. list-table::
   :header-rows: 1

   * - Bit
     - Check
     - Passes when
   * - 0
     - bandwidth low
     - SC1 x 2^14 >= SP x ``QUAL_BW_LO``
   * - 1
     - bandwidth high
     - SC1 x 2^14 <= SP x ``QUAL_BW_HI``
   * - 2
     - lag ratio
     - SC2 x 2^12 > SC1 x ``QUAL_LAG``
   * - 3
     - power floor
     - SP >= ``QUAL_POWER`` x 2^(w + kappa)
   * - 4
     - clipped slots
     - clips < ``QUAL_CLIP``
   * - 5
     - variance ratio
     - SV x 2^16 > ``QUAL_VAR`` x K x G
   * - 6
     - variance spread
     - SD x 2^33 <= (``QUAL_SPREAD`` x K x G')^2

The bandwidth statistic SC1 / (2 SP) is 1 - cos(2 pi f / fs) for a tone (0.937 at 0.24 fs), 0.243 for
Gaussian input flat to 0.2 fs and 1.0 for white noise. The lag ratio SC2 / SC1 is 1.0 for white noise
and at least 2.1 for any input inside fs/4. A tone at a multiple of fs/K is a constant in each channel,
so SV is near zero, and a tone at an odd multiple of fs/(2K) gives channel variances that depend on the
channel's phase and fail the spread check. A tone at (2j + 1) fs/(2K) + delta fs/K gives
V(c) = (A^2/2)(1 + rho cos(2 theta_c + psi)) with rho = abs(sin(2 pi delta W) / (W sin(2 pi delta))),
and SD = (K A^2/2)^2 rho^2 / 2, so the spread check fails the window when rho exceeds QUAL_SPREAD
2^-16, whatever psi. At the reset QUAL_SPREAD of 0.25 every window fails within 0.39 fs/(KW) of an odd
multiple of fs/(2K), which is 4.8e-5 fs at K = 32 and 3.8e-4 fs at K = 4 with W = 256. The first side
lobe of rho is 0.217, so once the gains have converged no other tone fails. Before that, a 2% gain
mismatch whose pattern lies in the tone's own spatial mode adds to rho, and at K = 4 it can fail a few
percent of the windows of a tone on the first side lobe. The band is not narrowed, because the gain
loops leave errors of several 1e-4 for tones just outside it after 2^17 frames.

The check weighs the deviations of all channels together because on input that does not change each
V(c) still scatters by about sqrt(2/W) of its mean, and at W = 256 and K = 32 one channel or another
strays by more than 0.25 in about one window in ten. SD averages that scatter over the channels. At
W = 256 and the reset QUAL_SPREAD its bound is at least four times its mean on such input, and about
3 windows in 10^4 fail at K = 4 and 8, 2 in 10^5 at K = 16 and none of 400,000 at K = 32 (estimator
notes, Variance spread on steady input). The bound uses K G' rather than SV' because G is formed early in the
decision schedule and SV only in its last cycles. The two are equal when the channel means are equal,
and K G is below SV / QUAL_VAR in any window that passes the variance-ratio check.

``QUAL_STATUS``, the counters and the loss interrupts are set
at edge E + 48. ``IRQ_STATUS.QUAL_LOSS0`` or ``QUAL_LOSS1`` is set when the group fails and its previous
decision since the last restart passed. A restart on slot R clears the counts and the memory of the
previous decision at edge R + 48, after the decision of a window that ends on slot R - 1 (edge R + 47),
and a decision on edge R + 48 itself is applied before the clear. In single-input mode only group 0 is decided, and the status of group 1 keeps its last value.

Offset and gain loops
---------------------

The loops of group g run on a window that qualifies for g, when the window's ENABLE is set, FREEZE is
0 before edge E + 48, the window's generation is the present one and the group took at least one
eligible slot in the window. They read the group's window sums and the working set o, g of the
running mode as it stands after edge E + 48 (the read point).

The window sums are kept in tic_offgain beside the recursive estimators. Over the eligible slots of
its group in the window, each channel sums

.. code-block:: text

   N     = eligible slots of the group                       17-bit unsigned
   W1(c) = sum z_c                                           33-bit signed
   W2(c) = sum q(c)                                          47-bit unsigned

The sums start at zero on the first slot of every window (Windows), so a restart also empties them,
and the decision at edge E + 48 reads them after slot E and before slot E + 1, so they cover exactly
slots S to E. Every eligible slot counts, with or without clips in other groups. They are scaled to
the format of A and P with nu = bitlen(N - 1), the exponent of N rounded up:

.. code-block:: text

   M1(c) = W1(c) << (16 - nu)          M2(c) = W2(c) << (16 - nu)

M1 and M2 are 2^16 times the window means of z and q when N is a power of two, as in a full window,
and otherwise between one half and one times them.

Each group of each mode's context has a loop count n, the number of windows on which its loops ran
since the last hardware reset or calibration reset of that mode, saturating at 65535. A mode switch
keeps it, so a mode switched back to resumes its own schedule, and it holds while the loops do not
run. With n as it stands before this window's run, we write n + 1 = 2^l + f with 0 <= f < 2^l and
take F = floor(f 2^8 / 2^l), the eight bits of n + 1 below its leading one. A loop with shift S and
L = min(l, OG_RAMP) uses

.. code-block:: text

   s = max(S, L)
   r = 512 - F    when S <= l < OG_RAMP,    r = 512 otherwise

The offset loop takes so and ro from S = OFFSET_SHIFT, the gain loop gs and rg from S = GAIN_SHIFT.
The loop gain r 2^-(s + 9) is 2^-S while n + 1 < 2^S. From there it falls linearly between powers of
two, from 2^-l at n + 1 = 2^l towards 2^-(l + 1), so it stays between 1 and 1.13 times 1/(n + 1),
and from n + 1 = 2^OG_RAMP on it holds at 2^-max(S, OG_RAMP). The loops therefore take close to the
plain mean of all the window means since the count started, with weights that change smoothly from
window to window. A gain that halves in steps instead leaves a tone's window means in the
coefficients at several times the size that a plain mean leaves, and a gain below 1/(n + 1) forgets
the starting error more slowly than 1/n. At the end of the ramp the loops still follow drift. Each
channel keeps 16 fraction bits of its offset and of its gain in each mode's context, because the late
steps are far below one LSB. A software apply and a mode switch keep the fractions.

Once so and gs of a group are both at least 4, the loops of the group run one window late. At the
read point of window k they take the sums of window k - 1, the window decided before it, and only if
the loops of the group ran late on window k - 1 (so they did not take it then), also ran on window
k - 2, late or not, and no restart came between the read points of windows k - 2 and k. Otherwise the
group's working set and fractions are left as they are, and no write-back is made for it. n counts
every run of the loops, whether it takes a window or not, and the run uses n and the loop shifts as
they stand at its own read point. A window that is preceded or followed by a failing window of its
group is therefore never taken. Where the input changes inside a window, that window can pass
qualification while the window before or after it fails, and at the late loop gains it would stay in
the coefficients for hundreds of windows.

.. code-block:: text

   e(c)   = M1(c) - ((sum_c M1(c)) >>> kappa)
   do(c)  = ((e(c) ro) >>> (so + 9)) - ((sum_c o(c)) << (12 - kappa))
   X(c)   = clamp(o(c) 2^16 + fo(c) + do(c), -2048 x 2^16, 2047 x 2^16)
   o'(c)  = (X(c) + 2^15) >>> 16,      fo'(c) = X(c) - o'(c) 2^16

   Pm     = (sum_c M2(c)) >> kappa,    lambda = position of the leading one of Pm
   f(c)   = M2(c) - Pm,                D = max_c abs(f(c))
   h      = max(lambda + gs, bitlen(D) + 6) - 33
   q(c)   = (f(c) rg) >>> (h + 9)  when h >= -9,   (f(c) rg) << -(h + 9)  otherwise
   dg(c)  = clamp(-q(c) - ((sum_c g(c)) << (12 - kappa)), -2^33, 2^33)
   Y(c)   = clamp(g(c) 2^16 + fg(c) + dg(c), -32768 x 2^16, 32767 x 2^16)
   g'(c)  = (Y(c) + 2^15) >>> 16,      fg'(c) = Y(c) - g'(c) 2^16

fo and fg are 16-bit signed. The written values are rounded to nearest and the fraction keeps the
remainder, so no rounding bias builds up. The offset loop drives every channel's mean to the group mean
and the gain loop every channel's power to the group mean power, with the inverse of the mean power
taken as a power of two. The second term of each update is the common-mode leakage, 2^-4 of the group
mean of o or g per window, so the group means stay at zero. The second term of the maximum in h
lowers the gain loop of the whole group by powers of two until abs(q(c)) is at most 2^27 in every
channel, so no gain moves by more than 2^-7 in one window. The first windows of the ramp would
otherwise write most of a tone's channel power pattern into the gains, and near the band that the
variance-spread check refuses, such a gain error makes the check pass mainly the windows in which the
tone's pattern cancels it, so the loop stops short. Lowering the gain of the group, rather than
clamping each step, keeps the sum of the steps and so the group mean. When Pm is zero the gains and their
fractions are left as they are. The fraction of write-back i (Write-backs and events) is stored at edge
E + 159 + i, one edge before the write, even if the port then drops the write. A calibration reset of
the mode taken on slot n clears the fractions at edge n + 1, after a fraction stored at that edge.

An update reaches the output about 3M + 170 slots after the end of its window, so in the large build
with W = 256 the next window is measured entirely with the old values and the loop sees one window of
delay. The offset loop gain is at most 2^-OFFSET_SHIFT and the power loop gain below
2^(1 - GAIN_SHIFT), so both stay below one at every allowed setting (OFFSET_SHIFT and GAIN_SHIFT of at least 1), which keeps a loop
with one window of delay stable. A late loop sees two windows of delay, and its gain of at most
2^-4 (offset) or below 2^-3 (power) keeps it stable as well.

Calibration sequence
--------------------

Every group of every mode's context has a calibration state, SETTLE, ACQUIRE or TRACK, with a settled
count, a pass count and a tracking count. After hardware reset all are in SETTLE with zero counts. A
calibration reset returns the running mode's groups to SETTLE with zero counts, clears the tracker
fractions and stops step learning. A mode switch keeps each context, so a mode switched back to resumes
tracking. Nothing of the sequence advances while FREEZE is 1 or ENABLE is 0, and the estimators keep
running.

- SETTLE: each window on which the group's offset and gain loops run adds one to the settled count. When
  it reaches ``ACQ_SETTLED`` the group enters ACQUIRE and its first pass starts.
- ACQUIRE: a pass starts by clearing C at the next window start. The pass is complete on a window that
  qualifies with a committed count of at least 2^b. The solver then runs, and its event is requested at
  edge E + CAL_EVENT. When the event is accepted the group waits for its landing, the pass count then
  increments, and the group starts its next pass or, after ``ACQ_PASSES`` passes, ``ACQ_PASSES`` being
  that of the window that completed the pass, enters TRACK and sets ``IRQ_STATUS.ACQ_DONE`` at the edge
  after the landing slot. A pass whose event is not accepted, or whose
  result is dropped, is repeated. A pass cut by a mode switch or a calibration reset after its read
  point makes no repeat clear, because the restart clears the estimators and sets the new mode's bank
  level. Its own context repeats it when the mode returns (a calibration reset returns it to SETTLE).
  A skew load or a reference change keeps the context, so the pass whose event it refuses is repeated
  with a clear. When any generation advance, a switch to the running mode included, falls between the
  last slot and the read point of the window that completes a pass, and the window's mode is running
  at the read point, that pass is not solved but repeated with the same clear, because its block was
  measured before the corrected output changed. After a switch to the other mode the pass is left to
  its own context.
- TRACK: C is cleared at the first window start after the last landing and the MSD bank runs in
  window mode (Estimator state). The tracker runs on a window that qualifies with a committed count of
  at least 2^(w - 1), half the window. The landing of a tracking event does not clear C.
  It moves one code and lands its compensation on the same frame, so the corrected output's sampling
  instants move only by the step error, which the tracker then removes like any other skew.

The clear that starts a pass from SETTLE, or repeats a pass, applies to the first window whose first
slot S reaches the tap after the decision edge (edge S + 16), which is the window after the next one.
The landing on slot L of every acquisition event clears C of its groups, applied to the first window whose
first slot is L or later. A landing on a slot after window start S is not covered by the clear at S,
even where the estimators take slot S after the landing (slot S + 49 and later). From the decision
that starts or repeats a pass, and from an acquisition landing, neither the solver nor the tracker runs on the group until that clear has reached the
estimators, so no pass and no tracker update uses a block measured before it. A mode switch while a pass
waits for its landing makes that pass repeat when the mode returns. The offset and gain loops run in
every state.

Acquisition
-----------

The solver works on the committed lag-1 MSDs of the group, eq. (9) with the noise term of eq. (13). The
noise term is scaled to the accumulator, 2^b in block mode and 2^16 in recursive mode. ref is EST_REF
modulo K. The solver and the split use C_1 as the decision at edge E + 48 left it, and the working set,
the codes and the steps as they stand after that edge, so a clear, a calibration reset or a mode switch
after the read point changes neither the pass's estimates nor ``ACQ_EST`` nor the interrupts set at edge
E + CAL_EVENT.

.. code-block:: text

   v(c)  = C_1(c) - 2 EST_SIGMA2 x 2^b (block) or x 2^16 (recursive); when negative, 0 and counted
   r(c)  = floor(sqrt(v(c)))
   B     = sum_c r(c)                          no result when B = 0
   j(m)  = (m - ref) mod K
   Q(m)  = sum over i = 1 to j(m) of r(ref + i)
   s(m)  = floor((K Q(m) 2^20 + floor(B / 2)) / B) - j(m) 2^20          2^-20 Ts, signed

s(m) is the skew of channel m relative to the reference, positive when m samples late, and is shown in
``ACQ_EST`` at edge E + CAL_EVENT. The count of negative v(c) is added to the solver clamps of
``EST_STATUS`` at the same edge. A pass with no result leaves ``ACQ_EST`` and the codes as they are,
makes no event, sets no interrupt and is repeated. The split of a pass, for every channel m other than the reference, with
d(m), the code and the step of the running mode at the read point:

.. code-block:: text

   t(m)    = d(m) + s(m)
   n(m)    = sign(t) x floor((abs(t) + floor(step / 2)) / step)
   code'   = clamp(code + n(m), 0, 127)

The pass is an event on every channel of the group with the new codes code'. Like every trim event it
takes its held pairs with the codes and steps at acceptance, so code_k and step_k below are the
channel's code and step as they stand after the writes of its request edge k (Write-backs and events):

.. code-block:: text

   d'      = clamp(t(m) - (code' - code_k) x step_k, -31457, +31457)

So a whole pass moves several codes at once and the fine skew keeps only the remainder. The reference
channel keeps its code and its d. A ``TRIM_STEP`` write that completes between the read point and edge
k changes d' but not code'. We read the step at the request rather than at the read point because d'
compensates the analog move that the event makes, and the step at the request is the newest estimate
of that move. Holding the steps of the read point would also need a second step register for every
channel (512 flops in the large build) that only this event kind uses.

``IRQ_STATUS.EST_RANGE`` is set at edge E + CAL_EVENT when a code' had to be clamped or the remainder
t(m) - (code' - code) x step, with the code and the step of the read point, lies beyond plus or minus
31457, that is when the estimate lies beyond the combined trim and digital range, and
``IRQ_STATUS.TRIM_RAIL`` is set at the same edge when a code was clamped. The square root and the divider are
pipelined, shared and accept one operand per cycle.

Tracking
--------

The tracker runs on the committed state of a group in TRACK, at the read point, under the same conditions
as the offset and gain loops. It follows the estimator notes (doc/estimator.rst, Recommendation) in
the integer form below. w(L, j) are the six weights and f0, f1, f2 the three filter coefficients of the
running mode (``TRACK_WEIGHT``, ``TRACK_FILTER``, signed with 12 fraction bits).

.. code-block:: text

   SC_L  = sum_c C_L(c),   SP = sum_c W2(c)            no update when SP = 0 or SC_1 = 0
   sh    = max(0, bitlen(SP) - 32)
   kL    = min(floor(((SC_L >> sh) << 17) / (SP >> sh)), 2^26 - 1)
   D_L(c)= C_L(c) - ((kL x (W2(c) + W2(c - L))) >> 18)
   e(m)  = (sum over L = 1..3, j = 0..1 of w(L, j) (D_L(m - j) - D_L(m + L + j))) >>> 12
   sh1   = max(0, bitlen(SC_1) - 32),  a = abs(e(m)) >> sh1,  den = SC_1 >> sh1
   y(m)  = 2^25 - 1                  when a K >= den 2^5
           floor(a K 2^20 / den)     otherwise,  with the sign of e(m)

C_L are the committed window sums of the group and W2 the power sums of the same window (Offset and
gain loops), both as the decision at edge E + 48 left them, so the power term carries no ripple of its
own. kL is kappa_L = SC_L / (2 SP) with 18 fraction bits, and y(m) is the channel's error normalized by
the group mean of C_1. The ring is solved by two cyclic prefix
sums, each less its mean, and filtered across the ring:

.. code-block:: text

   y'(m)  = y(m) - ((sum y) >>> kappa)
   S1(m)  = sum over j <= m of y'(j),    S1'(m) = S1(m) - ((sum S1) >>> kappa)
   S2(m)  = sum over j <= m of S1'(j),   S2'(m) = S2(m) - ((sum S2) >>> kappa)
   r(m)   = -S2'(m - 1)
   v(m)   = (f0 r(m) + f1 (r(m - 1) + r(m + 1)) + f2 (r(m - 2) + r(m + 2))) >>> 12

so that 2 r(m) - r(m - 1) - r(m + 1) = y'(m) up to rounding. The tracker keeps 8 fraction bits of d per
channel in each mode's context, which a software apply and a mode switch keep, and n counts the runs
of the tracker since the group entered TRACK (saturating at 65535, held while frozen). With j = max(BLOCK_LOG2 - EST_W, 0) and s = min(TRACK_INIT +
floor(log2(n + 2^j)), TRACK_FLOOR), BLOCK_LOG2 and EST_W being those of the window:

.. code-block:: text

   X(m)   = d(m) x 256 + frac(m)
   leak   = (sum_m X(m)) >>> (kappa + 4)
   dx(m)  = ((v(m) << 8) >>> s) - leak,   0 when d(m) = +31457 and dx > 0, or d(m) = -31457 and dx < 0
   X'(m)  = clamp(X(m) + dx(m), -31457 x 256, 31457 x 256)
   d'(m)  = X'(m) >>> 8,   frac'(m) = X'(m) mod 256

The loop gain halves each time the update count doubles, down to the floor, which keeps slow drift
tracked. The count starts as though the tracker had already averaged the 2^j windows of one
acquisition block, because the error that acquisition leaves is smaller than the error of the
tracker's first windows. Starting from n + 1 instead, the first updates replaced that estimate by
the noise of a single recursion length. The leakage holds the group mean of d at zero, and the clamp
test is the anti-windup. The frac(m) of write-back i (Write-backs and events) is kept at edge
E + 159 + i, one edge before the write, even if the port then drops the write. A calibration reset of
the mode taken on slot n clears the fractions at edge n + 1, after a fraction kept at that edge.

Once s of a group is at least 8, the tracker of the group runs one window late. Each run still finds
y(m) of its own window, with that window's weights, and keeps it. The update above then uses the y(m)
kept by the group's previous run instead, and only if that run was late too and found y(m) (SP and
SC_1 not zero), the tracker also ran on the group at the read point before that run (late or not, with
or without y(m)), and no generation advance came between the first and the last of these three read
points, even one that brings the count back. Otherwise the group's working set and fractions are left
as they are and no skew write-back is made for it. Everything after y(m) (filter, s, leakage, d and
frac) is taken at the run's own read point, and n, the settled flag, step learning and the tracking
event follow every run, whether it takes a window or not. A window is taken only when the windows
before and after it in its group qualify and the tracker runs on both, and never across a mode switch,
a calibration reset, a skew load or a reference change, each of which advances the generation. A group
in TRACK sees no other clear of C.

We chose 8 because a window taken at a gain of 2^-8 or less stays in d for hundreds of windows, while
at larger gains the later windows dilute it within a few updates, and the delay of a late run slows
the early, fast part of the schedule (estimator notes, Windows at a change of input). At the reset
TRACK_INIT of 1 and with BLOCK_LOG2 - EST_W = 5, s reaches 8 at the 97th run of a group.

Write-backs and events
----------------------

Write-backs use the working-set write port with the epoch read at edge E + 48, so each is dropped when
the epoch has advanced in between (Working sets and the write port).
FREEZE as it stands after edge t - 1 drops a write-back stored at edge t, so freezing in the middle of
a schedule leaves part of a window's update. The
offset and gain of every lane whose loops took a window, and the skew of every lane whose tracker made an update, are written
in the schedule of the table under Windows, even when unchanged. At edge E + CAL_EVENT the plane requests
a deferrable loop commit when it presented any write-back for this window, whether the port stores it
or drops it (first considered for slot E + CAL_EVENT itself), and requests at most one automatic trim
event: the acquisition event of a group whose pass completed (group 0 first), or else a tracking event.

A tracking event covers every channel m other than the reference of the groups whose tracker ran, with
abs(d(m)) above ``TRIM_THRESHOLD`` in the working set at the request. When no channel moves, no event is
made and nothing is dropped. Each moves by one code toward the
sign of d(m), with the held pair d' = clamp(d - sign(d) x step). A channel whose code is at 127 (or 0)
and would step up (or down) is not moved, and ``IRQ_STATUS.TRIM_RAIL`` is set.

An automatic event is accepted at its request edge k when FREEZE is 0, the window's ENABLE is set, no event is busy,
no apply is pending, no calibration reset is pending and the generation is the present one. Otherwise it
is dropped and ``ERR.AUTO_DROPPED`` is set. Like a software move, it is decided on the state after slot
k - 1 and takes effect after slot k, so ``STATUS.TRIM_BUSY`` shows it first to a read that completes at
edge k + 2. Its channels and codes come from the mode running after slot k - 1, and a mode switch taken
on slot k cancels it like any busy event whose strobe has not gone out (``ERR.MOVE_REFUSED``), and an
acquisition pass cut this way repeats when its mode returns. An accepted event follows the rules of
every trim event (Trim events): its strobe slot is the first slot of at least k + TRIM_PREP with two
banks free, and its held pairs land with a landing commit.

Step learning
-------------

Each channel of a group in TRACK has a learner in the running mode's context. With v(m) = d(m) - d(ref) at
the read point of every tracker run of the group:

- Every ``LEARN_PERIOD`` tracker runs of the group, each channel takes trend(m) = v(m) - last(m) and
  last(m) = v(m).
- A tracking event that moves channel m by one code D = +1 or -1 arms m's learner when it is idle,
  the group's last tracker run used s = TRACK_FLOOR (its *settled* flag), and
  abs(trend(m)) <= step(m) >> 3, so a channel that the tracker is still moving does not learn. The
  settled flag of a group is taken at each of its tracker runs and cleared by a mode switch or a
  calibration reset. At the landing the learner takes x0 = d'(m) - d'(ref) from the landed pairs,
  with ref that of the window that requested the event.
- On the ``LEARN_PERIOD``-th tracker run of the group after the landing, the learner takes
  obs = v(m) - x0 - T, with T the trend it held when it was armed, and sets step(m) = clamp(step(m) - D x (obs >>> LEARN_SHIFT), 1510, 65535)
  at that read point, and goes idle.
- Another event on channel m, a mode switch or a calibration reset makes the learner idle. The trend,
  last value and period count start at zero, are kept per mode and are cleared by a calibration reset.
  A step write in the cycle of the read point wins over a learned step.

Since the tracker closes the error of a landing whose step was wrong, the change of d(m) - d(ref) after
it is the step error, and the difference from the reference removes the common shift of the leakage.

Capture buffer
--------------

The capture buffer stores 256 consecutive slots in the RAM macros. A write of ``CAPTURE_CTRL`` with ARM
set that completes at edge k, while no capture runs, arms it. Without AT_SYNC it stores slots k + 1 to
k + 256, and with AT_SYNC slots n to n + 255, n being the first slot from k + 1 on whose
``frame_sync_i`` is high. Each stored frame holds, for SOURCE 0, the slot's TDATA and TUSER as the
stream carries them, and for SOURCE 1 the lane-mapped input: 16 x the ingest sample of every logical
lane, the clip flags in TUSER bits M - 1 to 0 and zero discontinuity bits. Invalid slots store zeros.
DONE and ``IRQ_STATUS.CAPTURE_DONE`` are set at edge n_last + 16, n_last being the last stored slot.
Arming clears DONE. Any write of ``CAPTURE_CTRL`` while a capture runs is refused with
``ERR.CAPTURE_REFUSED`` and changes nothing. Mode switches and calibration resets do not affect a
capture, and hardware reset stops it and clears DONE.

ARM reads 1 from edge k + 1 until edge n_last + 16, where DONE rises. DONE (bit 8) is read-only and
ignored on write. A write of ``CAPTURE_CTRL`` with bits outside its fields completes with PSLVERR and,
even while a capture runs, does not set ``ERR.CAPTURE_REFUSED``.

``CAPTURE[f][w]`` at 0x4000 + 128 f + 4 w reads word w of stored frame f (f = 0 is the first stored
slot). Words 0 to M/2 - 1 hold lanes 2w (bits 15 to 0) and 2w + 1 (bits 31 to 16), word 16 holds TUSER
bits 31 to 0 and, in the large build, word 17 holds TUSER bits M + 1 to 32. A read of another word, or a
read while DONE is 0, completes with PSLVERR. Every read that completes with PSLVERR returns zero.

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
     - [31:16] 0x5443, [15:8] M, [7:4] major version 1, [3:0] minor version 0 (release 1.0 reads 0x10)
   * - 0x0004
     - ``CTRL``
     - RW
     - [0] FREEZE (0). [1] CAL_RESET, write 1 to request, reads 0. Every write also writes FREEZE, so a
       calibration reset request carries the present FREEZE value.
   * - 0x0008
     - ``STATUS``
     - RO
     - [0] MODE running. [1] SWITCH_PENDING. [2] APPLY_PENDING. [3] FREEZE_ACK. [4] TRIM_BUSY.
       [6:5] BANK (``cur``). [10:8] FREE_BANKS (free(n) of the present slot). The pending bits are
       set from a request's acceptance to its commit, for an immediate request and for one armed for
       frame sync alike.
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
     - [0] APPLY_REFUSED. [1] SWITCH_REFUSED. [2] MOVE_REFUSED. [3] SYNC_HELD. [4] CAPTURE_REFUSED.
       [5] AUTO_DROPPED.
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
     - [15:0] step of channel l in the running mode's context, written 1888 to 65535, learned 1510 to
       65535 (2097).

Calibration plane registers
---------------------------

Every field below is range-checked on write, and a write with a field out of range, or with bits set
outside the fields, completes with PSLVERR and has no effect. The values a window uses are those after
edge S + 16 of its first slot (see Windows).

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Address
     - Name
     - Access
     - Fields (reset)
   * - 0x0040
     - ``CAPTURE_CTRL``
     - RW
     - [0] ARM, write 1 to arm, reads 1 while a capture is armed or storing (0). [1] AT_SYNC (0).
       [2] SOURCE, 0 corrected output, 1 lane-mapped input (0). [8] DONE, read-only (0).
   * - 0x1000
     - ``EST_CTRL``
     - RW
     - [0] RECURSIVE, acquisition on the recursive estimate (0). [5:1] BETA_K, 4 to 20 (12).
       [12:8] BLOCK_LOG2, 4 to 16 (13). [20:16] EST_REF, below M (0). [24] ENABLE (0).
   * - 0x1004
     - ``EST_WINDOW``
     - RW
     - [4:0] w, 8 to 16 (8).
   * - 0x1008
     - ``EST_SIGMA2``
     - RW
     - [31:0] sigma^2 per sample in output LSB squared (0).
   * - 0x100C
     - ``QUAL_BW_LO``
     - RW
     - [15:0] lower bandwidth bound, 2^-15 units (131, 0.004).
   * - 0x1010
     - ``QUAL_BW_HI``
     - RW
     - [15:0] upper bandwidth bound, 2^-15 units (32768, 1.0, which admits inputs below fs/4).
   * - 0x1014
     - ``QUAL_LAG``
     - RW
     - [15:0] lag-ratio bound, 2^-12 units (6144, 1.5).
   * - 0x1018
     - ``QUAL_POWER``
     - RW
     - [31:0] power floor per sample in output LSB squared (1024).
   * - 0x101C
     - ``QUAL_CLIP``
     - RW
     - [15:0] clipped slots allowed per window, the window fails at this count (16).
   * - 0x1020
     - ``QUAL_VAR``
     - RW
     - [15:0] variance-ratio bound, 2^-16 units (32768, 0.5).
   * - 0x1024
     - ``QUAL_SPREAD``
     - RW
     - [15:0] variance-spread bound, the largest pattern amplitude rho that passes, 2^-16 units
       (16384, 0.25).
   * - 0x1028
     - ``QUAL_STATUS``
     - RO
     - [6:0] fail reasons of group 0, [7] group 0 qualified, [14:8] and [15] the same for group 1. Last
       decision (0).
   * - 0x102C
     - ``QUAL_COUNT``
     - RO
     - [15:0] qualified windows of group 0, [31:16] of group 1, saturating, cleared by a restart (0).
   * - 0x1030
     - ``TRACK_GAIN``
     - RW
     - [4:0] TRACK_INIT (1), [12:8] TRACK_FLOOR (12), 0 to 31 each, TRACK_FLOOR not below TRACK_INIT.
   * - 0x1034
     - ``OG_GAIN``
     - RW
     - [3:0] OFFSET_SHIFT, 1 to 15 (1). [11:8] GAIN_SHIFT, 1 to 15 (1). [19:16] OG_RAMP, 0 to 15 (9).
   * - 0x1038
     - ``ACQ_PASSES``
     - RW
     - [3:0] passes, 1 to 15 (3).
   * - 0x103C
     - ``ACQ_SETTLED``
     - RW
     - [7:0] windows of offset and gain loops before the first pass (16).
   * - 0x1040
     - ``TRIM_THRESHOLD``
     - RW
     - [15:0] abs(d) above which tracking moves a code, 1048 to 31457 in 2^-20 Ts (3146, 0.003 Ts).
   * - 0x1044
     - ``LEARN_PERIOD``
     - RW
     - [7:0] tracker runs per learning observation, 1 to 255 (16).
   * - 0x1048
     - ``LEARN_SHIFT``
     - RW
     - [3:0] learning fraction 2^-LEARN_SHIFT (2).
   * - 0x104C
     - ``EST_STATUS``
     - RO
     - [1:0] state of group 0 (0 SETTLE, 1 ACQUIRE, 2 TRACK), [3:2] of group 1, [7:4] passes done by
       group 0, [11:8] by group 1, all of the running mode, [13:12] committed-valid per group, and
       [31:16] solver clamps of both modes, saturating and cleared only by hardware reset. In
       single-input mode the group-1 fields read 0 (SETTLE, 0).
   * - 0x1050
     - ``OG_COUNT``
     - RO
     - [15:0] offset and gain loop count n of group 0, [31:16] of group 1, running mode. In
       single-input mode [31:16] reads 0 (0).
   * - 0x1100
     - ``SNAPSHOT``
     - RW
     - [0] write 1 to take a snapshot, reads 0. [2:1] committed-valid per group at the snapshot,
       read-only and ignored on write (0). The snapshot words reset to 0.
   * - 0x1200
     - ``ACQ_EST[l]``
     - RO
     - last acquisition estimate s of channel l, 2^-20 Ts, sign extended (0).
   * - 0x1300
     - ``TRACK_WEIGHT_SINGLE[i]``
     - RW
     - six words, i = 0 to 5 for w(1,0), w(1,1), w(2,0), w(2,1), w(3,0), w(3,1), [15:0] signed with 12
       fraction bits (4096, 0, 0, 0, 0, 0).
   * - 0x1320
     - ``TRACK_WEIGHT_DUAL[i]``
     - RW
     - the same for dual-input mode.
   * - 0x1340
     - ``TRACK_FILTER_SINGLE[i]``
     - RW
     - three words f0, f1, f2, [15:0] signed with 12 fraction bits (4096, 0, 0).
   * - 0x1350
     - ``TRACK_FILTER_DUAL[i]``
     - RW
     - the same for dual-input mode.
   * - 0x2000
     - ``SNAP[q][l][w]``
     - RO
     - snapshot at 0x2000 + 0x200 q + 16 l + 4 w. q = 0, 1, 2 for C_1, C_2, C_3, 3 for P, 4 for A, 5 for
       V(c) of the last decided window. w = 0, 1, 2 for bits [15:0], [31:16], [47:32] of the value, zero
       extended, except that word 2 of A is sign extended. Word 3 is unmapped (0).
   * - 0x4000
     - ``CAPTURE[f][w]``
     - RO
     - capture buffer (see Capture buffer).

The default weights and filter make the tracker the lag-1 neighbour imbalance with a ring solve, which
is stable for every tone from 0.02 to 0.24 fs. The multi-lag sets of the estimator notes lower the skew
noise on Gaussian input and can be loaded through these registers.

A snapshot write that completes at edge k copies at edge k the committed state as it stands before edge
k, so every word of every value comes from one window, and software reads it at leisure while the
estimators run on. The groups of a snapshot are those of the mode of the last slot that the
estimators took, which is the old mode for 48 slots after a switch.

Reset
=====

There is one clock domain and one hardware reset. Asserting ``rst_ni`` resets every control flop and every
output register of the block at once, asynchronously. Sample and arithmetic pipeline registers and
the RAM contents are not reset, and they reach no port or control decision before they are written. Release is synchronized through two flops: let r be the first rising edge at which
``rst_ni`` is sampled high; the block's logic leaves reset after edge r + 1, and slot 0 is sampled at edge
r + 2. A low pulse that holds no rising edge resets the block in the same way, with r the first rising
edge after the pulse. Slots before slot 0 are not taken and give TVALID low. They count as invalid slots with zero samples,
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

The comparison of slot n uses the mode held after edge n, so a ``PATTERN`` write that completes at edge k
already applies to slot k. This differs from the requests of the commit sources, which start at slot k + 1.
A mismatch in slot n sets the lane's bit in ``PATTERN_ERR`` and increments its count at edge n + 2. ``IRQ_STATUS.PATTERN`` is set
at the edge after any bit of ``PATTERN_ERR`` goes from 0 to 1, so further mismatches on a lane whose bit
is already set raise no new interrupt.

For every valid slot n, each channel whose clip flag is set increments ``OVR_COUNT`` and sets its bit in
``OVR_STATUS`` at edge n + 4. The counts saturate at 65535. A clear and a new event at the same edge
leave the bit set and the count at 1.
