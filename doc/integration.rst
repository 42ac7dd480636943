=================
Integration notes
=================

Turbana-TIADC sits between the converter core and the digital down-converter of the chip. It has one
clock and one reset, takes one frame of M samples per clock from the converter, sends the corrected
frame on as an AXI4-Stream beat without TREADY, drives a 7-bit skew trim code per sub-ADC to the analog
clock generator, and is programmed over APB4. The interface specification defines the ports and
registers.

We build the block in two sizes from one source, the large build (M = 32) by default and the small
build (M = 8) with the define ``TIC_SMALL`` (interface specification, Builds and clock). Everything
below holds for both unless a table says otherwise.

Clock and reset
===============

``clk_i`` is the 425 MHz frame clock, the conversion rate of one sub-ADC. The sample path, the
calibration plane and the APB port all run on it, so the block has no clock-domain crossing and no
clock gate. The APB master must therefore be clocked by ``clk_i``, or reach the block through a
clock-domain bridge on the chip side.

``rst_ni`` is active low. Assertion is asynchronous and needs no clock edge. Release is synchronized by
two flops in ``rtl/tic_rst_sync.sv``, the only synchronizer in the block, and its output drives the
asynchronous reset of the other registers. Where the chip has a hardened synchronizer cell, it is
placed inside this wrapper. Any low pulse on ``rst_ni`` resets the block, so the net must be glitch
free.

With r the first rising edge at which ``rst_ni`` is sampled high, the release runs as below
(interface specification, Reset).

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Edge
     - Event
   * - r
     - First synchronizer stage set.
   * - r + 1
     - The logic of the block leaves reset after this edge.
   * - r + 2
     - Slot 0 is sampled. It is also the strobe slot of the reset trim codes.
   * - r + 3
     - Earliest edge at which an APB transfer completes. The clock generator samples the reset strobe.
   * - r + 7
     - Landing slot of the reset codes (S = 4 after reset). Slots 0 to 5 are flagged discontinuous.
   * - r + 17
     - Beat of slot 0 on the stream port, the first that can have TVALID high.

The outputs behave as follows during reset and after it.

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - Output
     - While ``rst_ni`` is low and up to edge r + 1
     - After reset
   * - ``m_axis_tvalid_o``
     - Low.
     - Low until the beat of slot 0 at edge r + 17, then ``in_valid_i`` delayed by 15 slots.
   * - ``m_axis_tdata_o``, ``m_axis_tuser_o``
     - Zero.
     - Zero whenever TVALID is low. Both discontinuity bits are set on valid slots 0 to 1 + S.
   * - ``trim_code_o``
     - 64 on all lanes.
     - 64, strobed once with strobe slot 0. Later changes only with a strobe.
   * - ``trim_update_o``
     - Low.
     - High for the cycle after edge r + 2, then for one cycle per strobe.
   * - ``irq_o``
     - Low.
     - Low until an enabled bit of ``IRQ_STATUS`` is set. ``IRQ_ENABLE`` resets to zero.
   * - ``pready_o``
     - Low.
     - Low in the first access cycle of a transfer and high in the second.
   * - ``pslverr_o``, ``prdata_o``
     - Low and zero.
     - Valid only while ``pready_o`` is high. ``prdata_o`` is zero after a write.

An APB transfer whose setup phase falls in the first cycle after ``rst_ni`` rises waits in its access
phase and completes after reset ends. ``in_valid_i`` and ``frame_sync_i`` must never be unknown once
the block is out of reset, because they steer control state and the assertions of the block check them.
``in_sample_i`` and ``in_ovr_i`` may be unknown on invalid slots, where the block replaces them by
zero.

Control state and every output register have an asynchronous reset. Sample and arithmetic pipeline
registers, and the RAM contents, have none. Their values are qualified by reset control state, and the
gate-level target (``make gls``) starts the netlist of the small build from unknown state and checks
that the control outputs are known after reset. A scan or X-propagation flow on the chip side must allow
for these registers.

A calibration reset (``CTRL.CAL_RESET``) is a register action, not a port. It clears the calibration
state of the running mode and keeps the sample path and the APB port running (interface
specification, Freeze and calibration reset).

Frame sync and trim port
========================

Frame sync
----------

``frame_sync_i`` marks the frame presented in the same cycle, valid or not. It is meant to be shared
by all slices of the converter, so that loads, mode switches and captures armed for frame sync take
effect on the same frame in each of them. For that the chip must guarantee:

- each slice sees ``frame_sync_i`` high in the slot of the same converter frame, so the pulse passes
  through the same register stages as the samples between converter and block,
- the pulse is one clock wide, because each slot with ``frame_sync_i`` high is a sync slot,
- the sync comes after the arming writes of all slices have completed. A request written by a
  transfer that completes at edge k is first considered for slot k + 1 (interface specification,
  Commit sources).

Sync commits that apply must be at least 12 slots apart. An armed request that meets a closer sync
waits for the next one and sets ``ERR.SYNC_HELD``. The rule depends only on the sync stream, so slices
with the same sync stream and the same armed requests behave alike. Software should check
``STATUS.APPLY_PENDING`` or ``STATUS.SWITCH_PENDING`` on each slice before the sync is issued, and
``ERR.SYNC_HELD`` after it.

Trim strobe and landing
-----------------------

``trim_code_o`` carries one code per physical lane (sub-ADC). The running mode's lane map decides
which channel's code goes to which lane. When codes change, the new values and ``trim_update_o`` are
driven from flops after edge n, the strobe slot, and the clock generator samples them at edge n + 1.
The block then compensates the move digitally from exactly the landing slot n + 1 + S on, where S is
``TRIM_CTRL.SETTLE``, 1 to 5 with a reset value of 4 (interface specification, Strobe and landing).

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Edge
     - Event
   * - n
     - Strobe slot. ``trim_code_o`` takes the new codes and ``trim_update_o`` goes high after this edge.
   * - n + 1
     - The clock generator samples the strobe and the codes. ``trim_update_o`` falls unless another
       strobe follows.
   * - n + 1 to n + S
     - Frames sampled by the block with the old codes.
   * - n + 1 + S
     - Landing slot, the first frame sampled by the block with the new codes. Its landing commit
       carries the compensation.

The codes change only in a strobe cycle, and a strobe may follow in the very next cycle. This happens
when a trim event and a mode-switch or reset strobe fall on consecutive slots, and ``trim_update_o`` is
then high for two cycles, each one a strobe (interface specification, Trim events). The strobes of a
mode switch, a hardware reset and a calibration reset are not compensated. The block flags the frames
from their strobe slot to their landing as discontinuous instead (interface specification, Stream
flags), but the landing follows the same timing. A trim event cancelled by a calibration reset after
its strobe still changes the codes at its landing slot, and the block flags the slots from there to
the reset (interface specification, Trim events).

The analog clock generator must guarantee:

- the first frame taken with new codes is the one that the block samples exactly S edges after the
  generator sampled the strobe, on all lanes and for all strobes, over process, voltage and
  temperature. S counts all stages between the generator and the input port of the block, converter
  pipeline and retiming registers included, and must lie between 1 and 5,
- a strobe can be taken in each cycle,
- it comes out of reset with code 64 on all lanes. The reset strobe lands with the reset S of 4
  before software can write ``TRIM_CTRL``, so a generator with other codes would move the instants on
  unflagged frames,
- code 64 is the nominal instant, a code above 64 advances the instant by (code - 64) steps, and the
  nominal step is at least 0.0018 Ts with the true step within 20% of it, while the skew of each
  channel stays within plus or minus 0.06 Ts (interface specification, Trim step assumption).

Each strobe uses S as it stands at its strobe slot (interface specification, Strobe and landing), so
a write of ``TRIM_CTRL.SETTLE`` moves only later landings. Software still writes it once at bring-up,
before calibration is enabled, because S must match the generator's latency.

Port timing
===========

``syn/constraints.sdc`` leaves a fifth of the period outside the block on each side of each port, and
the rest of the period to the block (interface specification, Builds and clock). Synthesis and all
layouts use it unchanged.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Constraint
     - Value
     - Ports
   * - Clock
     - ``clk_i``, 2350 ps
     - ``clk_i``
   * - Input delay, max and min
     - 470 ps and 0
     - all inputs but ``clk_i``
   * - Output delay, max and min
     - 470 ps and 0
     - all outputs
   * - Delay reference
     - clock pin of one of the block's registers
     - all inputs and outputs
   * - Driving cell
     - ``BUFx2_ASAP7_75t_R``, pin Y
     - all inputs but ``clk_i``
   * - Load
     - 3.9 fF
     - all outputs
   * - False path
     - from the port
     - ``rst_ni``

The port delays count from the clock as it arrives at a leaf of the clock tree of the block. This is the
ideal edge before clock tree synthesis and the propagated tree delay at each corner after it. The
constraint therefore assumes that the registers outside the block are clocked at the same insertion
delay as the registers inside. Any skew between them comes out of the 470 ps for setup, and out of
the zero minimum delay for hold, so the chip clock tree must balance the block against its
neighbours, or the chip team budgets that skew in its own constraints.

On the input side ``in_valid_i``, ``in_sample_i`` and ``in_ovr_i`` go straight into registers.
``frame_sync_i`` is registered and also feeds the commit decision of the same cycle, and the APB
inputs feed the address decode before the first access register. On the output side the stream
port, the trim port, ``irq_o`` and ``pready_o`` come straight from flops, while ``pslverr_o`` and
``prdata_o`` pass through the read and error logic after their registers. These inside paths are
timed against the 1880 ps that the constraints leave.

The SDC sets no clock uncertainty and no clock transition, and apart from the false path from
``rst_ni`` it says nothing about the reset network. The synthesis timing script (``syn/sta.tcl``)
checks no recovery and removal, because the reset tree is only built at placement. The chip team adds
its own uncertainty and times the reset tree from ``tic_rst_sync`` to the asynchronous reset pins.

The README lists which timing and layout runs have been made and on which parts of the block. The
whole block has not been laid out in either build.

RAM macros and register files
=============================

The memories of the block sit behind two wrappers, which hold the only instances of the ASAP7
macros. Both have one cycle of read latency.

- ``rtl/tic_ram_sp.sv`` is a single-port RAM. It keeps arrays of up to 4096 bits in flops
  (``FLOP_MAX_BITS``) and maps larger ones to a fakeram macro, because the flow refuses larger arrays.
  A size without a macro stops elaboration.
- ``rtl/tic_ram_rf.sv`` is a register file with one write and one read port on the same clock. It
  tiles the array into 64 x 64 fakeregfile macros and takes at most 64 words.

The macros are selected by the define ``TIC_ASAP7_MACROS``. Without it both wrappers build behavioural
arrays.

.. list-table::
   :header-rows: 1
   :widths: 22 28 16 17 17

   * - Use
     - Instance (wrapper)
     - Words x bits
     - Small build
     - Large build
   * - Capture buffer, TDATA
     - ``g_data_ram[i].u_data_ram`` in tic_capture (``tic_ram_sp``)
     - 256 x 128 (small), 256 x 512 (large)
     - 1 x ``fakeram_256x128``
     - 2 x ``fakeram7_256x256``
   * - Capture buffer, TUSER
     - ``u_user_ram`` in tic_capture (``tic_ram_sp``)
     - 256 x 34
     - 1 x ``fakeram7_256x34``
     - 1 x ``fakeram7_256x34``
   * - Estimator delay of the output samples
     - ``u_z_delay.gen_ring.u_ring`` in tic_msd_est (``tic_ram_rf``)
     - 32 x 128 (small), 32 x 512 (large)
     - 2 x ``fakeregfile_64x64``
     - 8 x ``fakeregfile_64x64``

The estimator delay is a ring of 32 words for a delay of 29 slots, so the upper half of each 64-word
register file is never addressed. ``rtl/tic_est_delay.sv`` picks the ring over flops from the macro
size and an area of about 800 flops per macro, both ASAP7 figures, and keeps delays with a reset
in flops.

Builds with and without the macros
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Build
     - Sources
     - Used by
   * - Behavioural, large and small
     - ``rtl/tic_large.f`` or ``rtl/tic_small.f``
     - ``make lint``, ``test``, ``coverage``, ``elab``
   * - Simulation with macros
     - the same list, ``+define+TIC_ASAP7_MACROS`` and ``dv/tb/tic_fakeram_models.sv``
     - ``make lint``, ``make test`` (``tb-macros-small`` with one run of ``cal_experiment1``),
       ``make tb-macros-large``, ``make gls``
   * - Synthesis and layout
     - the same list with ``-D TIC_ASAP7_MACROS`` and the macros' LEF and Liberty files
       (``syn/config.mk``)
     - ``make synth``, ``synth-assembled-<build>``, ``pnr``

``rtl/tic_rtl.f`` lists the sources once. ``rtl/tic_large.f`` includes it as it is, and
``rtl/tic_small.f`` adds ``TIC_SMALL`` in front. The behavioural build is for simulation and checks
only. Synthesis and layout always use the macros.

The models in ``dv/tb/tic_fakeram_models.sv`` are our own, because the platform ships none. They read
with one cycle of latency, return the old word when the single-port RAM reads the word it writes, and
drive X after a cycle without an enable. The register-file model also returns X when it reads the
word being written, and takes the enables and the write mask as active high, which the macro's Liberty
file does not state (Known issues, Weaknesses found by reasoning or by a probe).

Replacing the macros
--------------------

The fakeram and fakeregfile macros are placeholders with abstract views and no layout
(``GDS_ALLOW_EMPTY = fake.*``). For tape-out the chip team replaces them with the output of the
foundry's memory compiler:

- in ``rtl/tic_ram_sp.sv`` and ``rtl/tic_ram_rf.sv``, the macro instances under ``TIC_ASAP7_MACROS``,
  with the foundry's single-port RAMs and two-port register files of the sizes in the table, or
  other tilings of them. Nothing outside the two wrappers names a macro,
- in ``syn/config.mk``, the macro list ``TIC_MACROS``, the LEF and Liberty paths and
  ``GDS_ALLOW_EMPTY``,
- in the Makefile, ``FAKERAM_MODELS``, with the compiler's simulation models, so that the macro lint,
  the macro testbenches and the gate-level runs use them,
- in ``rtl/tic_est_delay.sv``, the word count, width and flop-equivalent area of the register file,
  if the ring is still to be chosen by area.

A replacement must keep the behaviour that the block relies on:

- one cycle of read latency, with read data used only in the cycle after an enabled read,
- no reset of the contents, because no word is used before it has been written,
- no read of a word in the cycle it is written. The capture buffer reads only while it is not storing,
  and the ring keeps its read and write addresses apart. ``tic_ram_rf`` asserts this,
- the single-port RAMs write whole words, and the register file's write mask is tied to all ones.

The block has no memory built-in self-test or repair. Where the test plan of the chip needs them, they
go around the two wrappers. After a replacement we rerun ``make lint`` and ``make test``, which runs
``cal_experiment1`` on the small build with the macro models, then ``make tb-macros-large`` and
``scripts/run_tests.sh --one macros-large cal_capture 1`` for the large build.

Bring-up
========

The steps below take a slice from reset to tracking. Register names are those of the interface
specification, whose Registers section describes the fields. The calibration steps follow its
Calibration sequence section.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Step
     - Registers
     - Done when
   * - Identify
     - ``ID``
     - 0x5443 in [31:16], M in [15:8] and 0x10 in [7:0] for release 1.0
   * - Trim port
     - ``TRIM_CTRL.SETTLE``, and ``TRIM_STEP[l]`` if the nominal step is not 0.002 Ts
     - written before anything else moves a code
   * - Lane map
     - ``LANE_MAP_SINGLE[l]``, ``LANE_MAP_DUAL[l]``, ``MODE``
     - maps in place, ``IRQ_STATUS.SWITCH_DONE`` after a switch
   * - Test pattern
     - ``PATTERN``, ``PATTERN_ERR``, ``PATTERN_COUNT[p]``
     - no error bit set over the check, ``PATTERN`` back to 0
   * - Sigma squared
     - ``EST_SIGMA2``
     - written
   * - Acquisition
     - calibration registers, then ``EST_CTRL`` with ENABLE, ``CTRL.FREEZE`` at 0
     - ``IRQ_STATUS.ACQ_DONE``, all groups in TRACK in ``EST_STATUS``
   * - Tracking
     - ``EST_STATUS``, ``QUAL_STATUS``, ``QUAL_COUNT``
     - runs without software
   * - Interrupts
     - ``IRQ_ENABLE``, ``IRQ_STATUS``, ``ERR``
     - sources of operation enabled

Trim port
---------

``TRIM_CTRL.SETTLE`` is set to the latency S of the generator (Frame sync and trim port).
``TRIM_STEP[l]`` holds the nominal step of each channel in 2^-20 Ts and accepts 1888 to 65535. Codes and
steps belong to each mode's context, so the steps of the dual-input mode are written while that mode
runs.

Lane map
--------

Both maps reset to the identity, and the map of the running mode cannot be written. We therefore
connect the sub-ADCs to ``in_sample_i`` in time order, so that the reset maps serve both modes. A map
that must change is written while the other mode runs and takes effect with the next switch into its
mode (``MODE``). Changing the single-input map after reset thus takes a switch to dual-input mode and
back. A switch is refused (``ERR.SWITCH_REFUSED``) when the target map is not a permutation.

Test pattern
------------

With the converter sending a ramp or PRBS, ``PATTERN`` is set to 1 or 2 and ``PATTERN_ERR`` is cleared
by writing ones, which also clears the counts. The checker compares each physical lane with its own
previous valid sample before the lane map, so it finds broken bits and dead lanes but not a wrong lane
order. We check the order with a capture of the lane-mapped input (``CAPTURE_CTRL`` with SOURCE 1) on a
slow tone, where the logical lanes must follow the tone in sequence. ``PATTERN`` goes back to 0 before
calibration starts.

Sigma squared
-------------

``EST_SIGMA2`` is the white noise per sample in output LSB squared, the noise term of acquisition.
An output LSB is 1/16 of a converter LSB, so a noise of sigma converter LSB rms is written as
256 sigma^2. We take sigma from the converter's characterization or from a capture of the input with
no signal applied. Tracking does not use it, because the term cancels in its differences. A solver
clamp count in ``EST_STATUS`` that grows with each pass shows a value too large for the input.

Acquisition
-----------

The calibration registers reset to usable values. Any that are changed are written before
``EST_CTRL``, whose single write sets ENABLE together with the reference channel, block length and
forgetting factor. Each group then passes through SETTLE, where the offset and gain loops run for
``ACQ_SETTLED`` windows, and ACQUIRE, where each of ``ACQ_PASSES`` passes moves the codes by one
automatic trim event and shows its estimates in ``ACQ_EST``. After the last landing the group enters
TRACK and ``IRQ_STATUS.ACQ_DONE`` is set. Nothing advances while ``CTRL.FREEZE`` is 1. The dual-input
mode runs its own acquisition when it is first entered.

Tracking
--------

In TRACK the block needs no software. It steps the code of a channel whenever its fine skew passes
``TRIM_THRESHOLD`` and learns the steps. A window that fails qualification changes no coefficient, and
``QUAL_STATUS`` shows the failing check. ``IRQ_STATUS.TRIM_RAIL`` means that the skew of a channel lies
beyond the range of its trim, which points to the generator or a wrong step.

Interrupts
----------

``irq_o`` is a level output, the OR of the ``IRQ_STATUS`` bits enabled in ``IRQ_ENABLE``, and software
clears a bit by writing 1 to it. The status bits are set whether or not they are enabled, so enabling a
source late still reports an event that has already happened. In operation we enable ``QUAL_LOSS0``,
``QUAL_LOSS1``, ``EST_RANGE``, ``TRIM_RAIL`` and ``ACQ_DONE``, and ``PATTERN``, ``SWITCH_DONE`` and
``CAPTURE_DONE`` while software waits for them. Refused requests set bits of ``ERR``, which raise no
interrupt, so software reads ``ERR`` after each ``APPLY``, ``MODE``, ``TRIM_MOVE`` and
``CAPTURE_CTRL`` write.

Reading snapshots
=================

The 48-bit accumulators of the calibration plane are read through a snapshot, so that the three words
of a value and all lanes come from one window while the estimators run on (interface specification,
Calibration plane registers). Software reads a snapshot as follows:

- write ``SNAPSHOT`` with bit 0 set (``TIC_SNAPSHOT_TAKE_MASK``),
- read ``SNAPSHOT`` back. Bits [2:1] tell, per group, whether the committed state was valid. A group
  without a committed window reads zero,
- read words 0, 1 and 2 of each value at ``TIC_SNAP(value, lane, word)`` and join them. Words hold
  16 bits each, zero extended, except word 2 of the mean A, which is sign extended.

The values are C for lags 1 to 3, P, A and the window variance V(c), in the formats of the Estimator
state and Qualification sections. In the small build lanes 8 and above are unmapped and return
PSLVERR, as does word 3. With ``rd()`` the platform's 32-bit register read:

.. code-block:: c

   static int64_t tic_snap_value(unsigned value, unsigned lane)
   {
     uint32_t low = rd(TIC_SNAP(value, lane, 0));
     uint32_t mid = rd(TIC_SNAP(value, lane, 1));
     uint32_t high = rd(TIC_SNAP(value, lane, 2));

     return (int64_t)(int32_t)high * 4294967296LL + (int64_t)(mid << 16) + (int64_t)low;
   }

The snapshot is held until the next ``SNAPSHOT`` write, so only one agent may take and read it at a
time. ``sw/tic_regs.h`` holds the addresses and fields, and defaults to the large build. Software for
the small build defines ``TIC_LANES`` as 8 before including it.

The coefficient arrays (``OFFSET``, ``GAIN``, ``SKEW``, ``ESQ``) are not snapshots. They read the
running mode's working set as it stands, which the loops write one lane per cycle, and ``TRIM_CODE``
reads the running codes, which automatic events move. For a consistent set, software sets
``CTRL.FREEZE`` and waits for ``STATUS.FREEZE_ACK``. From then on no write-back and no automatic event
changes them until freeze is released.
