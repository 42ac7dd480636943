# Turbana-TIADC

Turbana-TIADC is the digital calibration block of a time-interleaved 12-bit converter. It takes one
frame of M samples per clock (M = 32 in the large build, 8 in the small build), corrects each sample for
its sub-ADC's offset, gain and sampling skew, and sends the frame on as one AXI4-Stream beat. The
coefficients live in four commit banks, so every output frame is corrected with exactly one set, and
analog skew trims land together with their digital compensation on the same frame.

```
                 +-----------+   +------------+   +-------------+   +---------+
 in_sample_i --->| tic_ingest|-->| tic_offgain|-->| tic_fdcorr  |-->| tic_out |---> m_axis_*
 in_ovr_i        | clip, map |   | y = (x'-o) |   | z = y - dD1 |   | TDATA   |
 frame_sync_i    | bank tag  |   |   (1 + g)  |   |     + eD2   |   | TUSER   |
                 +-----^-----+   +-----^------+   +------^------+   +---------+
                       |  tag          |  banks (4)      |
                 +-----+---------------+-----------------+-----+
                 | tic_ctx: working sets per mode, staging,    |
                 | commit ring, mode switch, freeze, cal reset |
                 +-----^-------------------------------^-------+
                       |                               |
                 +-----+------+                  +-----+-----+
  APB4 <-------->|  tic_csr   |----------------->| tic_trim  |---> trim_code_o, trim_update_o
  irq_o <--------| registers  |                  | events,   |
                 +------------+                  | landing   |
                                                 +-----------+
```

## Features

What is built and tested now:

- Full-rate sample path for both builds, 15-clock latency in every mode, no stalls.
- Single-input and dual-input modes with a programmable lane map per mode.
- Offset and gain correction, and a second-order Taylor skew corrector with 9-tap derivative filters
  whose taps reach into the neighbouring frames (range plus or minus 0.03 Ts).
- Four-bank commit ring with frame-sync, immediate and trim-landing commits, so no frame mixes two
  coefficient sets.
- Trim events with held post-landing pairs, a programmable settling latency, and the compensation
  landing on exactly the frame where the analog step arrives. Mode switch and calibration reset follow
  the same mechanism.
- APB4 registers, error and interrupt status, overrange counters and a ramp/PRBS test-pattern checker.
- A double-precision NumPy model of the estimator (eq. (4) to (15) of the reference paper) with the
  skew RMSE floor per interleave factor.

Not built yet: the estimators and loops (MSD bank, qualification, acquisition solver, tracker, offset
and gain loops, step learning, automatic trim events) and the capture buffer. Their registers answer
with PSLVERR. `doc/known_issues.rst` lists these and every other open point.

## Documents

- `doc/interface.rst`: ports, formats, commit rules, trim, registers and reset. It decides every
  expected value of the tests.
- `doc/estimator.rst`: estimator figures and the chosen MSD bank and tracker structure.
- `doc/design_review.rst`: review findings, fixes and the tests that cover them.
- `doc/known_issues.rst`: one line per open issue, failing test or missed target.
- `sw/tic_regs.h`: register header for software.

## Build and test

The test command is `make ci`. It runs `lint`, `test` and `mutants`, with `elab` beside them, prints
each result with its time, and fails if any of them fails. `.ci/run` installs what a clean machine lacks, checks that Verilator,
slang, Yosys and Verible are on the PATH, and then runs `make ci`.

| Target | What it does |
|---|---|
| `lint` | Verilator `-Wall` and slang on both builds, with and without the ASAP7 RAM macros. Any warning fails. Waivers and their reasons are in `rtl/lint_waivers.vlt`. |
| `elab` | Yosys (read_slang) reads each build and fails on an undriven net, a latch, a combinational loop or conflicting drivers. |
| `test` | The quick NumPy theory check, then one Verilator testbench per build running every line of `dv/tests.list`. A run passes only with exit status 0, no error line and a final `TEST PASSED`. Logs are in `build/test/`. |
| `theory` | The full NumPy model run (about 4 minutes on 8 cores). |
| `mutants` | Applies each row of `dv/mutants.tsv`, a table of deliberate one-line bugs, to a copy of the repository and runs its test. It fails on a survivor that is not waived in `dv/mutants_waived.tsv`. |
| `fir` | Regenerates `rtl/tic_fir_pkg.sv` from `scripts/gen_fir.py`. |
| `format`, `format-check` | Verible formatting of `rtl/` and `dv/tb/`. |
| `synth` | Synthesizes the large build to ASAP7 cells with the RAM macros as black boxes. Not part of CI. |

The large build is the default. The small build adds `+define+TIC_SMALL` (`rtl/tic_small.f`).

## Measured results

| Figure | Requirement | Measured | Target that measured it |
|---|---|---|---|
| Input-to-output latency | at most 24 clocks, equal in every mode | 15 clocks in every mode of both builds | `make test` (zero_coef) |
| Zero coefficients | output equals input bit for bit | bit-exact against the reference model | `make test` (zero_coef) |
| Frames flagged by a mode switch | at most 8 | S + 3, at most 8 with S = 5 | `make test` (mode_context) |
| Output frames checked bit for bit across coefficient loads, commits, trim moves, mode switches and calibration resets | no invalid frame, no frame mixing two sets | 0 mismatches in 148 runs | `make test` (coef_random, ring_review, trim_moves, mode_context, cal_reset) |
| Corrector spurs, trims taking the coarse skew, residual d loaded, tones 0.02 to 0.24 fs | -70 dBc | worst -77.7 dBc (small, dual), -79.8 dBc (large, dual), -80.1 dBc or better single | `make test` (static_trimmed) |
| Corrector spurs, skews over the whole digital range of 0.03 Ts | -70 dBc | worst -63.6 dBc, missed | `make test` (static_accuracy, known issue) |
| Experiment 1 of the reference paper, 4-way at 0.1 fs | Table I | within 0.0023 Ts of Table I | `make theory-quick` |
| Skew RMSE floor at 2^17 frames, recommended tracker (theory) | 0.002 Ts | 0.0018 (K = 4), 0.0023 (8), 0.0026 (16), 0.0030 Ts (32), missed above K = 4 | `make theory` |

The first rows come from the Verilator testbench, whose bit-exact reference model is written from the
specification. Blind-calibration figures (spurs after 2^17 frames, measured skew RMSE) wait for the
estimator RTL. Timing at 425 MHz has not been measured.

## Known issues

See `doc/known_issues.rst`.
