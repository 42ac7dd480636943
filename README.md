# Turbana-TIADC

Turbana-TIADC is the digital calibration block of a time-interleaved 12-bit converter. It takes one
frame of M samples per clock (M = 32 in the large build, 8 in the small build), corrects each sample for
its sub-ADC's offset, gain and sampling skew, and sends the frame on as one AXI4-Stream beat. A
calibration plane beside the sample path estimates the coefficients blindly from the corrected output
and moves the analog skew trims. The coefficients live in four commit banks, so every output frame is
corrected with exactly one set, and analog skew trims land together with their digital compensation on
the same frame.

This is release 1.0 with five fixes to the calibration plane made after it (`doc/design_review.rst`,
F21 to F25). The ID register reads major version 1 and minor version 0 in its low byte (0x10,
`doc/interface.rst`, Registers), and `sw/tic_regs.h` gives the same fields.

```
                 +-----------+   +------------+   +-------------+   +---------+
 in_sample_i --->| tic_ingest|-->| tic_offgain|-->| tic_fdcorr  |-->| tic_out |---> m_axis_*
 in_ovr_i        | clip, map |   | y = (x'-o) |   | z = y - dD1 |   | stream, |
 frame_sync_i    | bank tag  |   |   (1 + g)  |   |     + eD2   |   | capture |
                 +-----^-----+   +-----^------+   +------^------+   +----+----+
                       |  tag          |  banks (4)      |               | tap (z)
                 +-----+---------------+-----------------+-----+    +----v----+   +----------+
                 | tic_ctx: working sets per mode, staging,    |    | tic_msd |-->| tic_qual |
                 | commit ring, mode switch, freeze, cal reset |    | windows |   | checks   |
                 +-----^-----------------^-------------^-------+    +----+----+   +----+-----+
                       |                 | write-backs |                 | C, P, A     |
                 +-----+------+    +-----+-------------+-----------------v-------------v--+
  APB4 <-------->|  tic_csr   |    | tic_calseq: window schedule, states, offset and gain |
  irq_o <--------| registers, |    | loops (tic_offgain), tic_solve (eq. (9), (13)),     |
                 | snapshots  |    | tic_track (multi-lag ring tracker)                   |
                 +-----+------+    +--------------------------+--------------------------+
                       |                                      | automatic events
                       |                               +------v------+
                       +------------------------------>|  tic_trim   |---> trim_code_o, trim_update_o
                                                       | events, step|
                                                       | learning    |
                                                       +-------------+
```

## Features

- Full-rate sample path for both builds, 15-clock latency in every mode, no stalls.
- Single-input and dual-input modes with a programmable lane map per mode.
- Offset and gain correction, and a second-order Taylor skew corrector with 9-tap derivative filters
  whose taps reach into the neighbouring frames (range plus or minus 0.03 Ts).
- Four-bank commit ring with frame-sync, immediate, trim-landing and loop commits, so no frame mixes two
  coefficient sets. The bank write is pipelined behind the slot decision.
- Trim events with held post-landing pairs prepared through one multiplier and one squarer, a
  programmable settling latency, the compensation landing on exactly the frame where the analog step
  arrives, and a trim port driven from flops.
- Calibration plane: windows of 2^8 to 2^16 slots, eligibility gating (clips in slots n-1 to n+1,
  discontinuities, warm-up), live and committed estimator state that a failed window cannot reach.
  The estimators run 33 slots behind the qualification sums, so the decision falls between two slots
  and every slot of a window is eligible. The wide part of that delay is a ring in 1R1W register file
  macros.
  The MSD bank keeps lags 1 to 3 of every channel, wrap pairs included, in 48-bit accumulators in block
  mode (eq. (10)) or recursive mode (eq. (11), beta = 2^-4 to 2^-20).
- Qualification of every window: bandwidth, lag ratio, power floor, clip count, variance ratio and
  variance spread, all by cross-multiplication. The spread check bounds the summed squared deviations
  of all channel variances, so steady Gaussian input fails it in none of 400,000 windows at K = 32 and
  in about 3 of 10^4 at K = 4 and 8 (doc/estimator.rst, Variance spread on steady input). Tones within 0.39 fs/(KW) of an odd multiple of fs/(2K) fail it
  in every window and are not calibrated (4.8e-5, 9.6e-5, 1.9e-4 and 3.8e-4 fs at K = 32, 16, 8 and 4
  with the reset window of 256 slots), because their channel gains cannot be told apart from the
  tone's phase.
- Offset and gain loops on gated window sums of every channel, normalized to the group mean, with a gain
  that halves each time the loop count doubles (up to OG_RAMP halvings), 16 fraction bits per mode,
  rounding to nearest and leakage. Once a loop's gain is 2^-4 or less it runs one window late, so a window
  next to a failing window, which can hold the start or the end of an input change, is never taken.
  The tracker follows the same rule once its gain is 2^-8 or less. Open-loop
  acquisition per eq. (9) and (13) on a shared pipelined square root and divider, handed to the trims
  by automatic events; a normalized multi-lag tracker with ring solve, ring filter, halving gain with a
  floor, leakage and anti-windup, which keeps its statistics across tracking landings; tracking trim
  steps at a threshold and step learning.
- Generations and epochs that drop calibration work overtaken by a mode switch, a calibration reset, a
  skew load or a reference change.
- APB4 registers, coherent snapshots of every accumulator, all interrupt sources, overrange counters, a
  ramp/PRBS test-pattern checker, and a 256-frame capture buffer in the RAM macros.
- A double-precision NumPy model of the estimator (eq. (4) to (15) of the reference paper) with the
  skew RMSE floor per interleave factor.

The blind-calibration targets are not all met yet: see Measured results and `doc/known_issues.rst`.

## Documents

- `doc/interface.rst`: ports, formats, commit rules, trim, calibration plane, registers and reset. It
  decides every expected value of the tests.
- `doc/estimator.rst`: estimator figures and the chosen MSD bank and tracker structure.
- `doc/design_review.rst`: review findings, fixes and the tests that cover them.
- `doc/integration.rst`: clock and reset, frame-sync and trim-port timing, the port timing that the SDC
  assumes, the memories, bring-up and snapshot reads, for the team that integrates the block.
- `doc/known_issues.rst`: one line per open issue, failing test or missed target.
- `sw/tic_regs.h`: register header for software.

## Build and test

The test command is `make ci`. It runs `test`, `mutants`, `unit`, `coverage`, `lint`, `formal`, `elab` and
`pnr-report-check` in four lanes side by side (`CI_LANES`), prints each result with its time, and fails if any of them fails.
`.ci/run` installs what a clean machine lacks, checks that Verilator, slang, Yosys and Verible are on the PATH, and then runs
`make ci`. On a clean clone it took 20 minutes on an 8-core machine beside a gate-level run and 153 minutes of processor
time, so about 80 minutes or more on two cores.

CI runs every line of `dv/tests.list`: every functional test, all 20 spur seeds of both builds in each mode, and the few
seeds listed of the other calibration tests. `make regress` runs the calibration runs of `dv/tests.list` together with
`dv/regress.list`, which holds the RMSE seeds 2 to 6 (2 to 30 at K = 32), the RMSE runs over 2^20 frames and more
seeds of `cal_corner_end`, with random corner sequences. It prints
every SUMMARY line and a table of the runs that failed or are known, and fails on a failed run that is not marked known
or on an RMSE residual worse than release 1.0 (`dv/python/tic_cal_summary.py`). It is not part of CI.

| Target | What it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on both builds, with and without the ASAP7 RAM macros. Any warning fails. Waivers and their reasons are in `rtl/lint_waivers.vlt`. |
| `elab` | Yosys (read_slang) reads each build and fails on an undriven net, a latch, a combinational loop or conflicting drivers. |
| `test` | The quick NumPy theory check, then one Verilator testbench per build running every line of `dv/tests.list` against the bit-exact reference model, and one calibration run on a testbench built with the RAM and register file macro models. A run passes only with exit status 0, no error line and a final `TEST PASSED`. Lines marked `known` are reported without failing the target. Each run's log and output folder in `build/test/` are named by its whole line, plusargs included, and a list in which two lines would share a name is refused before anything runs. |
| `unit` | The unit testbenches of `dv/tb/unit` (MSD bank, qualification, offset and gain loops, divider, square root, solver, tracker, trim, registers, capture) on the small build and one seed. `UNIT_SIZES="small large"` and `UNIT_SEEDS` widen the run. |
| `coverage` | Builds both testbenches with line and branch coverage, runs a fixed subset of `dv/tests.list` (in `scripts/coverage.py`), merges the data and fails below 90% of the RTL's lines or branches or on a testbench cover point never hit. Arms that cannot be reached are marked `coverage_off` in the source with their reason. |
| `formal` | SymbiYosys proofs of the commit ring on `tic_ctx_ring` alone (k-induction), of the ring with `tic_ctx` and `tic_trim` (bounded, depth 24) and of the trim landing schedule on the same units (abc pdr, unbounded), then the proof tops under random traffic in Verilator so that every proof property also runs as a concurrent assertion. The proof of the landed pair values (abc pdr, unbounded, small build, S = 1 to 5, any watched channel) lands one held pair fixed for the run with loads tied to zero and drives software moves and calibration resets only, so it leaves out the held-pair arithmetic and automatic events. It takes 7 to 37 minutes on a shared machine (404 to 800 s of processor time), so it runs only with `FORMAL_PROOFS=tic_land_pair`. |
| `theory` | The full NumPy model run (about 4 minutes on 8 cores, and about 100 s more on one core for the register search of `--best`). |
| `mutants` | Applies each row of `dv/mutants.tsv`, a table of deliberate one-line bugs, to a copy of the repository and runs its test. It fails on a survivor that is not waived in `dv/mutants_waived.tsv`. |
| `fir` | Regenerates `rtl/tic_fir_pkg.sv` from `scripts/gen_fir.py`. |
| `format`, `format-check` | Verible formatting of `rtl/` and `dv/tb/`. |
| `synth` | The stock OpenROAD flow's synthesis of each build (slang front end, RAM macros), hierarchical by default so that every lane module is mapped once, then OpenSTA on the assembled netlist at the slow corner, data pins only, with failing endpoints grouped by unit and an area table by unit. `TOP=<unit>` synthesizes one unit, `SYNTH_HIERARCHICAL=0` the flat netlist. Not part of CI. |
| `synth-assembled-<build>` | Each unit of `tic_top` synthesized alone as `synth` with `TOP=<unit>` does (again where its netlist is older than a file that the unit reads, `scripts/unit_sources.py`), the top synthesized with the units as black boxes, then OpenSTA on the top with the unit netlists beside it at the slow corner, data pins only. `scripts/synth_report.py` prints the area of every unit, the build total, the worst and total negative slack and the failing endpoints by start and end unit, and fails on a missing section, an unparsed line or negative slack. Not part of CI. |
| `pnr` | The stock flow from synthesis to routing (WC and BC corners, RAM macros with a halo) on each layout of `PNR_UNITS` of the small build (a unit, a module of a unit past 40,000 cells, or a unit's own logic with those modules as black boxes, see Layout), and `scripts/pnr_report.py`, which prints setup and hold slack per corner, area, utilization, DRC count and power and fails on a missing section, negative slack or a DRC violation. Not part of CI. |
| `pnr-report-check` | Checks that the layout report script rejects a fixture report with any one section removed. |
| `gls` | The assembled netlist of the small build (`GLS_SYNTH`, by default that of `make synth-assembled-small`) and the tic_out netlist in Icarus from unknown state, with the platform's cell models. The top replays `gls_top`, whose stimulus and expected outputs the Verilator testbench's reference model writes. Not part of CI. |
| `budget` | Reruns the blind spur misses (`BUDGET_RUNS`) with `+BUDGET` and `BUDGET_ARGS`, for example `+TRUTH_OG` or `+TRUTH_SKEW`, and prints per channel the offset, gain and sampling error left against the front end's truth and the spur each predicts (`dv/python/tic_budget.py`). Not part of CI. |
| `rmse-long` | The skew RMSE tests for `RMSE_FRAMES` frames (2^20 by default), printing the frame count from which each group holds 0.002 Ts. Not part of CI. |
| `regress` | The calibration regression described above, on both builds. Not part of CI. |

The large build is the default. The small build adds `+define+TIC_SMALL` (`rtl/tic_small.f`).

## Measured results

| Figure | Requirement | Measured | Target that measured it |
|---|---|---|---|
| Input-to-output latency | at most 24 clocks, equal in every mode | 15 clocks in every mode of both builds | `make test` (zero_coef) |
| Zero coefficients | output equals input bit for bit | bit-exact against the reference model | `make test` (zero_coef) |
| Frames flagged by a mode switch | at most 8 | S + 3, at most 8 with S = 5 | `make test` (mode_context) |
| Output frames checked bit for bit across coefficient loads, commits, trim moves, mode switches, calibration resets and offset and gain loop write-backs | no invalid frame, no frame mixing two sets | 0 mismatches in the passing runs | `make test` |
| Corrector spurs, trims taking the coarse skew, residual d loaded, tones 0.02 to 0.24 fs | -70 dBc | worst -77.7 dBc (small, dual), -79.8 dBc (large, dual) | `make test` (static_trimmed) |
| Experiment 1 of the reference paper, 4-way at 0.1 fs, RTL acquisition | Table I, and the fixed-point model exactly | -0.05803, 0.05799, 0.02906 Ts against -0.0577, 0.0595, 0.0307 (seed 1; within 0.0022 Ts over 4 seeds); equal to the fixed-point solver | `make test` (cal_experiment1) |
| Spurs after 2^17 frames of blind calibration, reset settings, tones 0.02 to 0.24 fs, 20 seeds per build and mode | -70 dBc | met in all 80 runs: worst -76.7 dBc (small, single, seed 10), -72.0 dBc (small, dual, seed 20), -81.5 dBc (large, single, seed 19), -80.3 dBc (large, dual, seed 4) | `make test` and `make regress` (cal_spurs_single, cal_spurs_dual, all 80 runs in both) |
| Skew RMSE at 2^17 frames, Gaussian input to 0.2 fs | 0.002 Ts | missed: sampling error left 0.0045 Ts (K = 4), 0.0042 (K = 8), 0.0053 (K = 16), 0.0086 Ts (K = 32), 1.04 to 1.18 times the tracker theory, 0.0076 Ts at K = 32 over seeds 7 to 30 (1.04 times), each at or below its release 1.0 figure (0.0045, 0.0044, 0.0055, 0.0102 and 0.0083 Ts); the block's own estimate 0.0092, 0.0071, 0.0075 and 0.0093 Ts (RMS over seeds 1 to 6; table below) | `make regress` (seed 1 also in `make test`; cal_rmse_single, cal_rmse_dual; known issue) |
| Skew RMSE over 2^20 frames | 0.002 Ts | the sampling error left holds 0.002 Ts from 311,296 and 573,440 frames (K = 4, two groups), 180,224 (K = 8), 671,744 frames for group 0 at K = 16 while group 1 ends at 0.00215 Ts, and from 1,032,192 frames at K = 32, so K = 16 and 32 are worse than release 1.0 (688,128 and 507,904, and 704,512 frames, known issue); over 24 seeds at K = 32 and 16 groups at K = 16 the residual at 2^20 frames is 0.00251 and 0.00147 Ts RMS, against 0.00259 and 0.00141 Ts on release 1.0; the block's own estimate does not hold it within 2^20 frames at any K (0.0042 to 0.0092 Ts at 2^20) | `make regress` (the `+FRAMES=1048576` lines), `make rmse-long` (`RMSE_SEEDS` 1 to 24 and 1 to 8, large build) |
| Spurs within 1,024 frames of switching back to a mode | -70 dBc | -77.2 to -83.9 dBc in every case | `make test` (cal_switch_back, cal_midway) |
| Corner inputs after convergence (fs/M tone, odd multiple of fs/(2K), near fs/2, silence, noise, clipping) | nothing moves while a corner fails qualification, spurs afterwards within the target | no offset, gain, skew or code moves on failed windows in either build; spurs after every corner within the target: small single-input run -82.6 to -85.9 dBc, small dual-input -73.7 to -85.0 dBc (clipping corner worst), large single-input -81.3 to -83.6 dBc, large dual-input -78.9 to -83.0 dBc | `make test` (cal_corners_single, cal_corners_dual) |
| Corner inputs that start and end inside a window while calibration runs | -70 dBc, nothing of a failing input in the coefficients | fs/M tone over six windows and 70 (large) or 90 (small) slots of the seventh: -80.6 to -85.1 dBc eight windows later (seeds 1 to 6, both builds); the six corners in random order from random slot to random slot: worst -73.8 dBc over 612 measurements of 40 runs | `make test` and `make regress` (cal_corner_end) |
| Learned trim step against the true step, steps 10% to 20% off | learned within the step range and toward the true step | every non-reference channel moves toward its true step (error 0.28 to 0.75 of the nominal error after three events, 71 channels); learning waits for the tracker gain floor, so the RMSE runs keep the reset steps, and within 2^17 frames on Gaussian input no rule on the block's estimates moves every step toward its true step (doc/estimator.rst, Step information within 2^17 frames) | `make test` (track_learn_single, track_learn_dual), `dv/python/tic_learn_bound.py` on `make rmse-long RMSE_ARGS="+BUDGET +LEARN_LOG"` |
| Skew drift of 0.002 Ts over 2^16 frames, then a freeze of 2^15 slots | tracked, and nothing moves while frozen | worst error during the ramp 0.00025 to 0.00034 Ts at the TRACK_FLOOR of 6 that the drift runs set, in every drift run of both builds, 0.00059 Ts at 7, and 0.00188 Ts at the reset floor of 12, beyond the test's bound (known issue); lower floors miss -70 dBc in spur runs (doc/estimator.rst, Gain floor and drift), so the reset value stays 12; every count and coefficient held while frozen | `make test` (track_drift_single, track_drift_dual), `scripts/run_tests.sh` with `+TRACK_FLOOR` |
| Skew RMSE floor at 2^17 frames, reset estimator (theory) | 0.002 Ts | 0.0030 (K = 4), 0.0032 (8), 0.0041 (16), 0.0058 Ts (32); the tracker's own theory 0.0040 to 0.0077 Ts | `make theory` (`tic_theory.py --floor`) |
| Skew RMSE at 2^17 frames, lowest-floor register setting (doc/estimator.rst) | 0.002 Ts | missed: floor 0.0018 (K = 4), 0.0023 (8), 0.0026 (16), 0.0030 Ts (32), tracker theory 0.0022 to 0.0049 Ts, block residual 0.0033 (K = 4), 0.0039 (8), 0.0038 and 0.0049 (16), 0.0065 Ts (32); 71 of 80 spur runs meet -70 dBc against 72 at the reset setting (four small-build runs and large dual seed 19 lost at tones of 0.228 to 0.240 fs, large single seeds 2 and 6 and dual seeds 2 and 12 gained), so the reset weights stay | `make theory` (`tic_theory.py --best`), `scripts/run_tests.sh --one` (cal_rmse_single, cal_rmse_dual, cal_spurs_single, cal_spurs_dual) |
| Timing at 425 MHz, slow corner, before placement | 2.35 ns | both builds assembled from their unit netlists, every path between units timed: small worst slack +448.3 ps, large +173.4 ps, both from tic_ctx's mode copy to the tic_trim step registers, total negative slack 0, no failing and no unconstrained endpoint; every unit alone meets, worst large tic_trim +58.6 ps and large tic_msd +269.4 ps (mapped with ABC's speed script) | `make synth-assembled-small`, `make synth-assembled-large` |
| Layout of the small build, WC and BC corners | every net routed, no DRC violation, no negative slack | missed for the build as a whole: every layout that finished meets (on the release RTL tic_out, tic_solve, tic_fd_lane and tic_offgain_lane, the rest on earlier RTL, table under Layout); tic_csr and tic_ctx did not route in two attempts, tic_og_est was stopped in routing, and tic_qual, tic_track_ring and the other parts listed under Layout are in no layout (known issue) | `make pnr PNR_UNITS=<layout>` |
| Small top netlist from unknown state (every unit netlist of `make synth-assembled-small` beside the top) | every control output known after reset, one top-level test passes | TVALID, TUSER, the trim codes and strobe, irq_o, PREADY and PSLVERR known from the first reset cycle on; `gls_top` (a load applied at a frame sync, a software trim move, a pattern interrupt, 480 edges, 455 valid beats, 61 APB transfers, 2 trim strobes) matches the reference model's expected outputs with 0 mismatches on the netlist of the present RTL; Icarus took 121 s and 7.6 GB to build and 511 s and 3.0 GB to run beside other runs | `make gls` |
| tic_out netlist from unknown state | every control output known after reset, one test passes | the synthesized netlist of the present RTL passes in Icarus (400 frames, a capture, 64 reads); the routed netlist (`GLS_NETLIST`) passed on older RTL and was not run again | `make gls` |
| RTL line and branch coverage | 90% | 99.2% of lines, 98.4% of branches, every testbench cover point hit | `make coverage` |
| No frame mixes coefficient sets, trim compensation lands on the right frame | proved by SymbiYosys at a small size | ring rules proved by k-induction on `tic_ctx_ring`, and to depth 24 with `tic_ctx` and `tic_trim` (values tied to zero); strobe slot, landing on slot k + 1 + S, landing commit and no landing after a cancel proved unbounded for S = 1 to 5 (small build); landed pair values proved unbounded for S = 1 to 5 (small build, software moves and calibration resets, any watched channel, one held pair fixed for the run, loads tied to zero), and checked with real pairs in random simulation (about 3,200 per seed) | `make formal`, 1 minute alone and 4 to 5 minutes beside the other CI lanes; the pair proof `make formal FORMAL_PROOFS=tic_land_pair` on the release RTL, 37 minutes on a loaded machine (800 s of processor time), outside CI (known issue) |

Skew RMSE per interleave factor, Gaussian input to 0.2 fs, reset settings. The floor is that of the
reset estimator and the tracker theory that of the reset tracker (`make theory`), the residual and the
own estimate the RMS over the groups of seeds 1 to 6 at 2^17 frames, and the last two columns the
2^20-frame runs of seed 1 (`make regress`).

The regression figures are of the present RTL, from one `make regress` run (188 runs, no failed run
outside the known list). `make regress` also compares the residual of every K with the release 1.0
figures, and on the present RTL it fails that comparison for the 2^20-frame runs at K = 16 and 32
(known issue). The lowest-floor row was measured on the RTL before the tracker ran one window
late from gain shift 8 on, and was not measured again.

| K | Floor (Ts) | Tracker theory (Ts) | Residual (Ts) | Own estimate (Ts) | Residual holds 0.002 Ts from (frames) | Own estimate holds 0.002 Ts from |
|---|---:|---:|---:|---:|---|---|
| 4 | 0.0030 | 0.0038 | 0.0045 | 0.0092 | 311,296 and 573,440 | not within 2^20 |
| 8 | 0.0032 | 0.0040 | 0.0042 | 0.0071 | 180,224 | not within 2^20 |
| 16 | 0.0041 | 0.0051 | 0.0053 | 0.0075 | 671,744 and not within 2^20 | not within 2^20 |
| 32 | 0.0058 | 0.0073 | 0.0086 (0.0076 over seeds 7 to 30) | 0.0093 (0.0102) | 1,032,192 | not within 2^20 |

The first rows come from the Verilator testbench, whose bit-exact reference model is written from the
specification. Both builds are timed whole before placement, from their unit netlists. Only parts of the
small build are in layouts that meet, four of them on the release RTL, whose logic in those parts is
the present one (Layout).

## Area

Every unit of both builds, each synthesized alone with its lanes kept as one module (the unit runs of
`make synth-assembled-small` and `make synth-assembled-large`, which are `make synth-<build> TOP=<unit>`),
ASAP7 slow corner, before placement, on the present RTL. Macros are RAM macros and register files. The
units took from 11 s to 13 minutes each (large tic_msd), 20 minutes (small) and 47 minutes (large) in
all, on this 8-core machine while test runs shared it.

| Unit | Small cells | Small area (um^2) | Small flip-flops | Small macros | Large cells | Large area (um^2) | Large flip-flops | Large macros |
|---|---:|---:|---:|---:|---:|---:|---:|---:|
| tic_msd | 191,762 | 24,499 | 12,102 | 2 | 706,677 | 89,192 | 39,594 | 8 |
| tic_calseq | 168,176 | 22,751 | 17,275 | 0 | 264,655 | 36,007 | 31,704 | 0 |
| tic_offgain | 138,876 | 17,708 | 10,830 | 0 | 386,169 | 49,117 | 30,736 | 0 |
| tic_fdcorr | 92,266 | 11,967 | 5,692 | 0 | 366,552 | 47,564 | 22,444 | 0 |
| tic_qual | 40,353 | 5,219 | 3,316 | 0 | 53,199 | 7,175 | 5,656 | 0 |
| tic_trim | 31,323 | 3,885 | 2,289 | 0 | 144,795 | 16,825 | 8,739 | 0 |
| tic_ctx | 23,371 | 3,071 | 3,501 | 0 | 81,385 | 10,793 | 13,583 | 0 |
| tic_csr | 19,682 | 2,670 | 3,186 | 0 | 72,663 | 9,317 | 10,160 | 0 |
| tic_ingest | 4,759 | 639 | 756 | 0 | 36,542 | 4,200 | 2,980 | 0 |
| tic_out | 1,385 | 1,905 | 177 | 2 | 4,368 | 6,409 | 585 | 3 |
| tic_rst_sync | 5 | 1 | 2 | 0 | 5 | 1 | 2 | 0 |
| total | 711,958 | 94,315 | 59,126 | 4 | 2,117,010 | 276,600 | 166,183 | 11 |

The sample path and the estimators dominate. tic_msd, tic_offgain, tic_fdcorr and tic_calseq hold 83% of
the small build's cells, because every lane keeps wide accumulators with a live and a committed copy,
every lane of the corrector has its own derivative FIRs and products, and the tracker of tic_calseq
solves the ring. In the large build tic_msd holds a third of the cells, most of them in the lag sums and
accumulators of its 32 lanes.

The estimators take every slot 33 slots after the tap. The wide part of that delay (every lane's
16-bit output for 29 slots) is a ring in 64 x 64 register files. Synthesized alone on older RTL, it
falls from 3,712 flip-flops (1,362 um^2) to 5 flip-flops and 2 macros (462 um^2) in the small build,
and from 14,848 flip-flops (5,449 um^2) to 5 and 8 macros (1,838 um^2) in the large build. The other large
arrays stay in flip-flops because they are read or written whole in one cycle: the working sets, banks
and staging set of tic_ctx (3,360 bits small, 13,440 large), the committed estimator copies, which
commit and restore every lane between two slots (1,920 and 7,680 bits), the trim contexts, whose codes
of both modes are read in parallel (928 and 3,712 bits), and the snapshot words, which take every lane
in one cycle so that a snapshot comes from one window (2,168 and 8,672 bits).

## Layout

The small build is laid out with the stock flow at the WC and BC corners, from one config
(`syn/pnr.mk`) and one SDC (`syn/constraints.sdc`). Units under 40,000 cells are laid out whole. The
larger units are laid out as their large modules, with a module that repeats per lane laid out once,
and as the unit's own logic with those modules cut out as black boxes. Their pins become ports under
the same budget (`doc/interface.rst`, Builds and clock). A port bit that only passes a signal through
the unit's own logic carries none of it and is left out. The die is sized for 40% utilization, or
for 0.2 um of edge per pin where that is larger. tic_csr and tic_offgain put their pins on M4 to M7 at
0.1 um each (`PNR_WIDE_PINS` in the Makefile), which halves the die. Each row was made by
`make pnr PNR_UNITS=<layout>`, and the cells are those of the layout's own synthesis.

The RTL column says which RTL a row was made from. Release rows are of the release RTL or of RTL whose
logic in that module is the same. Earlier rows were made before the last control fixes (the generation
and epoch widths, the trim landing rules), and their modules may carry some of those changes, so they
are not figures of the release. tic_trim, tic_ingest, tic_fd_fir, tic_fdcorr, tic_og_win, tic_og_loop
and tic_msd_lane need a layout of the release RTL.

The fixes after release 1.0 changed tic_og_defer, which is part of tic_offgain's own logic, the own
logic of tic_track and of tic_calseq, the variance-spread check of tic_qual, and an assertion of
tic_offgain, which is not synthesized. No layout of the table holds any of them, so no row was laid
out again, and the release rows are also rows of the present RTL. Those parts are still in no layout.

| Layout | RTL | Cells | Setup WC / BC (ps) | Hold WC / BC (ps) | DRC | Area (um^2) | Utilization | Die (um) | Power WC (mW) | Result |
|---|---|---:|---|---|---:|---:|---:|---:|---:|---|
| tic_out | release | 1,338 | +1342.7 / +1553.7 | +37.8 / +3.1 | 0 | 2,093 | 12.4% | 140 | 2.97 | meets |
| tic_solve | release | 26,901 | +510.2 / +1221.6 | +48.6 / +20.1 | 0 | 4,157 | 38.6% | 108 | 12.0 | meets |
| tic_fd_lane (one lane) | release | 5,146 | +355.0 / +1179.9 | +45.7 / +22.7 | 0 | 648 | 41.4% | 44 | 2.46 | meets |
| tic_offgain_lane (one of 24) | release | 2,084 | +594.4 / +1282.4 | +37.1 / +19.3 | 0 | 268 | 42.0% | 29 | 1.42 | meets |
| tic_trim | earlier | 29,168 | +62.5 / +803.7 | +47.2 / +20.4 | 0 | 3,810 | 42.1% | 99 | 11.8 | meets |
| tic_ingest | earlier | 4,732 | +1139.8 / +1554.7 | +41.1 / +18.6 | 0 | 727 | 46.4% | 44 | 0.68 | meets |
| tic_fd_fir (one lane) | earlier, older SDC | 5,740 | +916.6 / +1432.7 | +44.6 / +19.8 | 0 | 822 | 42.1% | 48 | 4.40 | meets |
| tic_fdcorr, own logic (tic_fd_fir and tic_fd_lane as black boxes) | earlier, older SDC | 3,316 | +747.4 / +1063.1 | +58.0 / +23.4 | 0 | 663 | 4.6% | 124 | 0.67 | meets |
| tic_og_win | earlier, older SDC | 13,842 | +750.1 / +1337.9 | +38.9 / +15.9 | 0 | 2,044 | 29.1% | 88 | 4.49 | meets |
| tic_og_loop | earlier | 26,853 | +277.4 / +1367.5 | +36.9 / +14.6 | 0 | 3,915 | 42.7% | 100 | 8.78 | meets |
| tic_msd_lane (one lane) | earlier | 16,177 | +551.1 / +1273.8 | +37.5 / +16.0 | 0 | 2,001 | 41.1% | 74 | 10.2 | meets |
| tic_csr (5,778 pins) | release | 19,290 | +531.8 after global routing | +20.0 after global routing | 8,742 after the first pass | 3,694 after global routing | 18.6% | 145 | not reached | missed, two attempts |

Every layout that finished meets. The misses and the parts of the small build in no layout:

- tic_csr did not route in two attempts. The second, on the pins of M4 to M7, ended its first
  detailed-routing pass with 8,742 violations at 12.9 GB and passed 13 GB in the second, where it was
  stopped. Clock tree synthesis needed 5,367 hold buffers for 2,001 endpoints (worst -59.2 ps before
  repair), the snapshot registers fed straight from input ports. Their cause is the clock tree's own
  skew (arrivals from 182 to 371 ps at WC), against port delays counted from one register's clock pin.
- tic_ctx (4,740 pins) did not route in two attempts on the earlier RTL and SDC: 7,873 violations in
  the second pass on a 125 um die at 10.6 GB, and out of memory at 12.1 GB on a 180 um die.
- tic_og_est (45,347 cells) had 12,362 violations partway into its second detailed-routing pass at
  13.4 GB on a 121 um die and was stopped, one attempt. A lower utilization needs a larger die and
  more memory.
- Not laid out: tic_qual (40,353 cells) and tic_track_ring (33,008 cells), each of which needs about
  two hours alone on this machine, tic_msd_est, the own logic of tic_offgain, tic_msd, tic_track and
  tic_calseq, and tic_msd_sums (62,800 cells) and tic_track_error (77,600 cells), which pass 40,000
  cells and have no lane parameter for a reduced size.

## Known issues

See `doc/known_issues.rst`.
