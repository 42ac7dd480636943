#!/usr/bin/env python3
import argparse
import math
import re
import sys
from collections import defaultdict

import numpy as np

from tic_budget import BUDGET

EVENT = re.compile(r"LEARN_EVENT (\d+) kind (\d) lane (\d+) code (\d+) new (\d+) d (-?\d+) held (-?\d+) "
                   r"step (\d+) est (-?\d+)")
TRACK = re.compile(r"LEARN_TRACK (\d+) g (\d+) shift (\d+) d((?: -?\d+)+)")
SUMMARY = re.compile(r"SUMMARY rmse \d+ (\S+) K (\d+) seed (\d+) group (\d+) at_2\^17 (\S+) residual_at_2\^17 (\S+) "
                     r".* frames (\d+)")
TS = float(1 << 20)
STEP_RESET = 2097


def read_log(path, mark):
    budget = defaultdict(dict)
    events = []
    tracks = defaultdict(list)
    summary = {}
    with open(path, encoding="ascii", errors="replace") as handle:
        for line in handle:
            match = EVENT.search(line)
            if match:
                words = [int(word) for word in match.groups()]
                events.append(dict(zip(("slot", "kind", "lane", "code", "new", "d", "held", "step", "est"), words)))
                continue
            match = TRACK.search(line)
            if match:
                tracks[int(match.group(2))].append(
                    (int(match.group(1)), int(match.group(3)), [int(word) for word in match.group(4).split()]))
                continue
            match = BUDGET.search(line)
            if match and int(match.group(1)) == mark:
                words = match.groups()
                budget[int(words[1])][int(words[2])] = {
                    "lane": int(words[3]), "d": int(words[6]), "code": int(words[7]), "landed": int(words[8]),
                    "skew": float(words[11]), "step": float(words[12])}
                continue
            match = SUMMARY.search(line)
            if match:
                summary[int(match.group(4))] = (int(match.group(3)), float(match.group(5)), float(match.group(6)),
                                                int(match.group(7)))
    return budget, events, tracks, summary


def rms(values):
    values = list(values)
    return math.sqrt(sum(value * value for value in values) / len(values)) if values else float("nan")


class Group:
    """Everything the block knows about one group at the mark, with the truth beside it."""

    def __init__(self, rows, events, tracks, channels, group):
        self.k = channels
        self.lanes = [group * channels + c for c in range(channels)]
        moved = {event["lane"] for event in events if event["lane"] in self.lanes}
        refs = [c for c in range(channels) if self.lanes[c] not in moved]
        self.ref = refs[0] if len(refs) == 1 else 0
        self.others = [c for c in range(channels) if c != self.ref]
        ref = rows[self.ref]
        self.x = {c: (rows[c]["skew"] - ref["skew"]) * TS for c in range(channels)}  # true, 2^-20 Ts
        self.step = {c: rows[c]["step"] * TS for c in range(channels)}
        self.code = {c: rows[c]["landed"] - 64 for c in range(channels)}
        self.d = {c: rows[c]["d"] - ref["d"] for c in range(channels)}
        self.left = {c: self.x[c] - self.code[c] * self.step[c] - self.d[c] for c in range(channels)}

        # Acquisition passes: one record per pass and channel, with the codes before it
        self.passes = defaultdict(list)
        self.tracking = defaultdict(list)
        for event in events:
            if event["lane"] not in self.lanes:
                continue
            c = self.lanes.index(event["lane"])
            if event["kind"] == 0:
                self.passes[c].append(event)
            else:
                self.tracking[c].append(event)

        # Tracker d relative to the reference at each update
        self.track = [(window, shift, [value - d[self.ref] for value in d]) for window, shift, d in tracks]


def own(group, steps):
    """Own estimate error of each channel, 2^-20 Ts, for the given steps."""
    return {c: group.code[c] * steps[c] + group.d[c] - group.x[c] for c in group.others}


def rule_reset(group, gain):
    return {c: float(STEP_RESET) for c in group.others}


def rule_first_pass(group, gain):
    """The first pass saw code 64 and d = 0 on every channel, so its estimate over the gain is the
    skew itself, and the final code and d give the step."""
    steps = {}
    for c in group.others:
        first = group.passes[c][0]["est"] / gain if group.passes[c] else 0.0
        steps[c] = (first - group.d[c]) / group.code[c] if group.code[c] else float(STEP_RESET)
    return steps


def rule_first_pass_weighted(group, gain, spread=1024.0):
    """The first pass against the final code and d, weighted c^2 / (c^2 + spread) against the
    reset step. That is the least-squares weight when spread is the first pass's variance over the
    step's prior variance, in codes squared."""
    first = rule_first_pass(group, gain)
    steps = {}
    for c in group.others:
        code = group.code[c]
        weight = code * code / (code * code + spread)
        steps[c] = STEP_RESET + weight * (first[c] - STEP_RESET)
    return steps


def rule_next_pass(group, gain):
    """A pass that moves a channel n codes leaves it (1 - G) e - n (p - step) away, e being the error
    it saw, so the next pass gives n (p - step) = ((1 - G) s_k - s_(k+1)) / G. The pass pairs are
    weighted by their move."""
    steps = {}
    for c in group.others:
        passes = group.passes[c]
        numerator = 0.0
        weight = 0.0
        for before, after in zip(passes, passes[1:]):
            moved = before["new"] - before["code"]
            if moved == 0:
                continue
            change = ((1.0 - gain) * before["est"] - after["est"]) / gain + before["held"] - after["d"]
            numerator += moved * moved * before["step"] + moved * change
            weight += moved * moved
        steps[c] = numerator / weight if weight else float(STEP_RESET)
    return steps


def rule_least_squares(group, gain):
    """Least squares over every pass and the tracker's final d: est_k / gain = x - code_k p - d_k,
    and 0 = x - code p - d at the mark, with the pass and tracker noise weighted alike."""
    steps = {}
    for c in group.others:
        rows = []
        values = []
        for event in group.passes[c]:
            rows.append((1.0, -(event["code"] - 64)))
            values.append(event["est"] / gain + event["d"])
        rows.append((1.0, -group.code[c]))
        values.append(group.d[c])
        matrix = np.array(rows)
        if np.linalg.matrix_rank(matrix) < 2:
            steps[c] = float(STEP_RESET)
            continue
        solution, *_ = np.linalg.lstsq(matrix, np.array(values), rcond=None)
        steps[c] = float(solution[1])
    return steps


def tracking_observations(group, span):
    """Every tracking event of one code: the change of the tracker's d over span updates after the
    landing against the span before. A step up lands d one true step lower once the tracker has
    closed the error, so -D (after - before) - step is a share of p - step, plus noise."""
    observations = []
    updates = group.track
    windows = [window for window, _, _ in updates]
    for c in group.others:
        for event in group.tracking[c]:
            # Every landing comes within 64 slots of its acceptance (TRIM_PREP and the settling latency)
            index = next((i for i, window in enumerate(windows) if window > event["slot"] + 64), None)
            if index is None or index < span or index + span > len(updates):
                continue
            before = np.mean([updates[i][2][c] for i in range(index - span, index)])
            after = np.mean([updates[i][2][c] for i in range(index, index + span)])
            direction = event["new"] - event["code"]
            observations.append((c, -direction * (after - before) - event["step"], group.step[c] - event["step"]))
    return observations


def rule_tracking(group, gain, span=32):
    steps = {}
    observations = tracking_observations(group, span)
    for c in group.others:
        mine = [value for channel, value, _ in observations if channel == c]
        steps[c] = STEP_RESET + (sum(mine) / len(mine) if mine else 0.0)
    return steps


RULES = {
    "reset step": rule_reset,
    "first pass against final": rule_first_pass,
    "first pass, c^2/(c^2+1024)": rule_first_pass_weighted,
    "next pass after a move": rule_next_pass,
    "least squares, passes and d": rule_least_squares,
    "tracking events": rule_tracking,
}


def shrink(group, steps, weight):
    return {c: STEP_RESET + weight * (steps[c] - STEP_RESET) for c in group.others}


def evaluate(groups, rule, gain, weight=1.0):
    errors = []
    step_errors = []
    toward = 0
    total = 0
    for group in groups:
        steps = shrink(group, RULES[rule](group, gain), weight)
        errors.extend(own(group, steps).values())
        for c in group.others:
            true = group.step[c]
            step_errors.append((steps[c] - true) / true)
            total += 1
            if abs(steps[c] - true) < abs(STEP_RESET - true):
                toward += 1
    return rms(errors), rms(step_errors), toward, total


def fitted_gain(groups):
    """Gain of the first pass, the least-squares slope of its estimates on the true skews, and the
    error of the first pass with and without that gain taken off."""
    pairs = [(group.passes[c][0]["est"], group.x[c]) for group in groups for c in group.others if group.passes[c]]
    estimate = np.array([pair[0] for pair in pairs])
    truth = np.array([pair[1] for pair in pairs])
    gain = float(estimate @ truth / (truth @ truth))
    return gain, rms((estimate - truth) / TS), rms((estimate / gain - truth) / TS)


def pass_noise(groups, gain):
    """RMS error of each pass over the gain against the sampling error it saw, and of the tracker's
    final d against the sampling error left, 2^-20 Ts."""
    errors = defaultdict(list)
    for group in groups:
        for c in group.others:
            # The reference keeps code 64 and d = 0 until tracking starts
            for index, event in enumerate(group.passes[c]):
                seen = group.x[c] - (event["code"] - 64) * group.step[c] - event["d"]
                errors[index].append(event["est"] / gain - seen)
            errors["final"].append(group.left[c])
    return {key: rms(values) for key, values in errors.items()}


def bound_steps(group, gain, noise):
    """Weighted least squares on x and p per channel over every pass, the final d and the prior of
    the step (uniform within 20%), with the noise of each measured on the truth. The own estimate
    that the best step gives is the estimate of x itself, so the step is (x - d) / code."""
    prior = 0.2 / math.sqrt(3.0) * STEP_RESET
    steps = {}
    for c in group.others:
        rows = [(1.0, -(event["code"] - 64), event["est"] / gain + event["d"], noise[index])
                for index, event in enumerate(group.passes[c])]
        rows.append((1.0, -group.code[c], group.d[c], noise["final"]))
        rows.append((0.0, 1.0, float(STEP_RESET), prior))
        matrix = np.array([(row[0] / row[3], row[1] / row[3]) for row in rows])
        values = np.array([row[2] / row[3] for row in rows])
        solution, *_ = np.linalg.lstsq(matrix, values, rcond=None)
        code = group.code[c]
        steps[c] = (float(solution[0]) - group.d[c]) / code if code else float(STEP_RESET)
    return steps


def score(group, steps):
    """Own estimate RMS (Ts), step errors relative to the true step, and the count of steps that
    are nearer their true step than the reset step is."""
    errors = own(group, steps)
    relative = [(steps[c] - group.step[c]) / group.step[c] for c in group.others]
    toward = sum(1 for c in group.others if abs(steps[c] - group.step[c]) < abs(STEP_RESET - group.step[c]))
    return rms(errors.values()) / TS, relative, toward


def main():
    parser = argparse.ArgumentParser(
        description="Step information of calibration runs from +BUDGET +LEARN_LOG logs, and the own skew "
                    "estimate that each learning rule gives at the mark.")
    parser.add_argument("logs", nargs="+")
    parser.add_argument("--frames", type=int, default=1 << 17)
    args = parser.parse_args()

    by_k = defaultdict(list)
    status = 0
    for path in args.logs:
        budget, events, tracks, summary = read_log(path, args.frames)
        if not budget or not events or not tracks:
            print(f"{path}: no BUDGET lines at {args.frames} frames, or no LEARN_EVENT or LEARN_TRACK lines")
            status = 1
            continue
        for g, rows in sorted(budget.items()):
            group = Group(rows, events, tracks[g], len(rows), g)
            block = summary.get(g)
            # Every event and update of the log is taken, so the run must end at the mark.
            if block is None or block[3] != args.frames:
                print(f"{path}: no SUMMARY line for group {g}, or a run that does not end at {args.frames} frames")
                status = 1
                continue
            group.seed, group.own_block, group.residual_block, _ = block
            # The block's own figure must come back from the registers as read
            own_rms, _, _ = score(group, rule_reset(group, 1.0))
            if abs(own_rms - group.own_block) > 0.1 * group.own_block + 2e-4:
                print(f"{path} g {g}: own estimate {own_rms:.5f} Ts from the BUDGET lines against "
                      f"{group.own_block:.5f} Ts in SUMMARY")
                status = 1
            by_k[len(rows)].append(group)

    for k, groups in sorted(by_k.items()):
        gain, first_rms, first_scaled = fitted_gain(groups)
        residual = rms(group.left[c] / TS for group in groups for c in group.others)
        noise = pass_noise(groups, 1.0)
        codes = [abs(group.code[c]) for group in groups for c in group.others]
        print(f"\n== K {k}, {len(groups)} groups, residual {residual:.5f} Ts")
        print(f"   first pass: gain {gain:.4f}, error {first_rms:.5f} Ts, {first_scaled:.5f} Ts over the gain")
        print("   pass errors " + ", ".join(f"{key + 1}: {value / TS:.5f}" for key, value in noise.items()
                                          if key != "final") + f" Ts, final d {noise['final'] / TS:.5f} Ts")
        near = sum(1 for group in groups for c in group.others
                   if abs(group.step[c] - STEP_RESET) < 0.02 * STEP_RESET)
        print(f"   code distance from 64: rms {rms(codes):.1f}, largest {max(codes)}; {near} of {len(codes)} "
              f"true steps within 2% of the reset step")
        for span in (16, 32, 64):
            observations = [entry for group in groups for entry in tracking_observations(group, span)]
            if len(observations) < 3:
                continue
            observed = np.array([entry[1] for entry in observations])
            truth = np.array([entry[2] for entry in observations])
            slope = float(observed @ truth / (truth @ truth))
            spread = rms(observed - slope * truth)
            print(f"   tracking events over {span} updates: {len(observations)}, slope on the step error "
                  f"{slope:.2f}, noise {spread / TS:.5f} Ts, step error rms {rms(truth) / TS:.6f} Ts")

        print("   seed g   residual   own today   own rule   own bound   rule toward   bound toward")
        totals = defaultdict(list)
        counts = defaultdict(int)
        for group in sorted(groups, key=lambda item: (item.seed, item.lanes[0])):
            cells = []
            for name, steps in (("reset", rule_reset(group, 1.0)),
                                ("rule", rule_first_pass_weighted(group, 1.0)),
                                ("bound", bound_steps(group, 1.0, noise))):
                value, relative, toward = score(group, steps)
                totals[name].extend(own(group, steps).values())
                totals[name + " step"].extend(relative)
                counts[name] += toward
                cells.append((value, toward))
            others = len(group.others)
            print(f"   {group.seed:4d} {group.lanes[0] // k:1d}   {rms(group.left[c] for c in group.others) / TS:.5f}"
                  f"   {cells[0][0]:.5f}     {cells[1][0]:.5f}    {cells[2][0]:.5f}     "
                  f"{cells[1][1]:2d} of {others:2d}      {cells[2][1]:2d} of {others:2d}")
        total = sum(len(group.others) for group in groups)
        print(f"   all      {residual:.5f}   {rms(totals['reset']) / TS:.5f}     {rms(totals['rule']) / TS:.5f}    "
              f"{rms(totals['bound']) / TS:.5f}    {counts['rule']:3d} of {total:3d}    {counts['bound']:3d} of {total:3d}")
        print(f"   step error rms: reset {rms(totals['reset step']):.3f}, rule {rms(totals['rule step']):.3f}, "
              f"bound {rms(totals['bound step']):.3f}")

        print(f"   {'rule':30s} {'gain':>6s} {'weight':>6s} {'own (Ts)':>9s} {'own/res':>7s} "
              f"{'step err':>8s} {'toward':>10s}")
        for rule in RULES:
            for rule_gain in (1.0, round(gain, 4)):
                if rule in ("reset step", "tracking events") and rule_gain != 1.0:
                    continue
                # The best fixed weight toward the reset step, fitted on these runs
                best = min((evaluate(groups, rule, rule_gain, weight)[0], weight)
                           for weight in np.linspace(0.05, 1.0, 20))
                for weight in sorted({1.0, round(best[1], 2)}, reverse=True):
                    own_rms, step_rms, toward, count = evaluate(groups, rule, rule_gain, weight)
                    print(f"   {rule:30s} {rule_gain:6.4f} {weight:6.2f} {own_rms / TS:9.5f} "
                          f"{own_rms / TS / residual:7.2f} {step_rms:8.4f} {toward:3d} of {count:3d}")
    return status


if __name__ == "__main__":
    sys.exit(main())
