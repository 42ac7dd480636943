#!/usr/bin/env python3
import argparse
import filecmp
import hashlib
import math
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
WAIVERS = ROOT / "dv" / "mutants_waived.tsv"
TESTS = ROOT / "dv" / "tests.list"
WORK = ROOT / os.environ.get("BUILD", "build") / "mutants"
COLUMNS = ["id", "file", "line", "class", "operator", "old", "new", "test"]
MAX_WAIVED = 2

TABLE_HEADER = """\
# Deliberate one-line bugs that check the tests. scripts/mutants.py applies each row to a copy of
# the repository under build/mutants/ and never to the sources. Rows are only ever added.
"""

CONTROL_NAME = re.compile(
    r"(state|valid|ready|flag|busy|done|pending|enable|_en|^en_|start|freeze|armed|sel|mode|req"
    r"|ack|hold|clear|commit|irq|error|err_|count|cnt|ptr|epoch|bank|disc|strobe|last|first)",
    re.IGNORECASE)
ASSIGN = re.compile(r"^(\s*(?:\w+\s*:\s*)?)(assign\s+)?([\w.\[\]:+\-*' ]+?)\s*(<=|=)(?!=)\s*(.+?);?\s*$")
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(")
CASE = re.compile(r"^\s*(unique\s+|priority\s+)?case[zx]?\s*\(")
ELSE = re.compile(r"\belse\b(?!\s+if\b)")
SKIP = re.compile(r"assert|assume|cover|\$display|\$error|\$fatal|\$warning|\"")


# OPERATORS
def replace_matches(code, span, pattern, new):
    lo, hi = span
    return [(m.start(), m.end(), new(m.group(0)) if callable(new) else new)
            for m in re.finditer(pattern, code) if lo <= m.start() and m.end() <= hi]


def op_eq(code, span, names):
    return replace_matches(code, span, r"(?<![=!<>])==(?!=)", "!=")


def op_ne(code, span, names):
    return replace_matches(code, span, r"!=(?!=)", "==")


def op_and(code, span, names):
    return replace_matches(code, span, r"&&|(?<!&)&(?![&=])", lambda s: "||" if s == "&&" else "|")


def op_or(code, span, names):
    return replace_matches(code, span, r"\|\||(?<!\|)\|(?![|=\->])",
                           lambda s: "&&" if s == "||" else "&")


def op_plus(code, span, names):
    return replace_matches(code, span, r"(?<!\+)\+(?![+:=])", "-")


def op_minus(code, span, names):
    return replace_matches(code, span, r"(?<![-])-(?![-:>=])", "+")


def op_compare(code, span, names):
    swaps = {"<": "<=", ">": ">=", "<=": "<", ">=": ">"}
    return replace_matches(code, span, r"(?<![<>=\-|])(<=|>=|<|>)(?![<>=])", lambda s: swaps[s])


def op_shift(code, span, names):
    swaps = {"<<<": ">>>", ">>>": "<<<", "<<": ">>", ">>": "<<"}
    return replace_matches(code, span, r"<<<|>>>|<<(?!=)|>>(?!=)", lambda s: swaps[s])


def op_invert(code, span, names):
    if not CONDITION.match(code) or span[1] <= span[0]:
        return []
    return [(span[0], span[1], f"(!({code[span[0] + 1:span[1] - 1]}))")]


def op_bit(code, span, names):
    return replace_matches(code, span, r"1'b[01]", lambda s: "1'b0" if s == "1'b1" else "1'b1")


def op_swap_dq(code, span, names):
    def other(name):
        return name[:-2] + ("_d" if name.endswith("_q") else "_q")
    # A combinational read of the assigned signal gives a loop or, after a default assignment, no
    # change. A register that holds its own value is a fault worth keeping.
    assign = ASSIGN.match(code)
    target = None
    if assign and assign.group(4) == "=":
        target = re.match(r"\w+", assign.group(3).strip()).group(0)
    return [(m.start(), m.end(), other(m.group(0)))
            for m in re.finditer(r"\b\w+_[dq]\b", code)
            if span[0] <= m.start() and m.end() <= span[1] and other(m.group(0)) in names
            and other(m.group(0)) != target]


def op_drop_else(code, span, names):
    return [(m.start(), m.end(), "else if (1'b0)") for m in ELSE.finditer(code)]


def op_off_by_one(code, span, names):
    faults = []
    pattern = r"\b(\d+)'([sS]?)([dDhHoO])([0-9a-fA-F_]+)\b|(?<!['\w])(\d+)\b(?!')"
    for m in re.finditer(pattern, code):
        if not (span[0] <= m.start() and m.end() <= span[1]):
            continue
        if m.group(5):
            faults.append((m.start(), m.end(), str(int(m.group(5)) + 1)))
            continue
        size, signed, base, digits = m.groups()[:4]
        radix = {"d": 10, "h": 16, "o": 8}[base.lower()]
        number = int(digits.replace("_", ""), radix) + 1
        if number < 2 ** (int(size) - (1 if signed else 0)):
            text = {10: str(number), 16: f"{number:x}", 8: f"{number:o}"}[radix]
            faults.append((m.start(), m.end(), f"{size}'{signed}{base}{text}"))
    return faults


OPERATORS = [
    ("eq_to_ne", op_eq),
    ("ne_to_eq", op_ne),
    ("and_to_or", op_and),
    ("or_to_and", op_or),
    ("plus_to_minus", op_plus),
    ("minus_to_plus", op_minus),
    ("compare_bound", op_compare),
    ("shift_direction", op_shift),
    ("invert_condition", op_invert),
    ("flip_bit", op_bit),
    ("swap_d_q", op_swap_dq),
    ("drop_else", op_drop_else),
    ("off_by_one", op_off_by_one),
]


# SOURCE SCAN
def condition_span(text, start):
    depth = 0
    for index in range(start, len(text)):
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        if depth == 0:
            return (start, index + 1)
    return (start, start)


def strip_comments(lines):
    code = []
    in_block = False
    for line in lines:
        out = ""
        index = 0
        while index < len(line):
            if in_block:
                end = line.find("*/", index)
                if end < 0:
                    index = len(line)
                else:
                    in_block = False
                    index = end + 2
            elif line.startswith("//", index):
                break
            elif line.startswith("/*", index):
                in_block = True
                index += 2
            else:
                out += line[index]
                index += 1
        code.append(out.rstrip())
    return code


def candidates(path):
    """Return (number, class, line, code, faults) for each line that can take a one-line fault."""
    lines = path.read_text().splitlines()
    code = strip_comments(lines)
    names = set(re.findall(r"\b\w+\b", "\n".join(code)))
    enums = set(re.findall(r"\b\w+_e\s+(\w+)", "\n".join(code)))
    found = []
    conditions = []
    continuation = None
    in_always = False
    combinational = False
    pending = False
    depth = 0
    for number, text in enumerate(code, start=1):
        directive = re.match(r"\s*`(ifdef|ifndef|else|endif)\b\s*(\w*)", text)
        if directive:
            kind, macro = directive.groups()
            if kind in ("ifdef", "ifndef"):
                conditions.append([macro, kind == "ifndef"])
            elif kind == "else" and conditions:
                conditions[-1][1] = not conditions[-1][1]
            elif kind == "endif" and conditions:
                conditions.pop()
            continue
        simulation_only = any(macro == "SYNTHESIS" and inactive for macro, inactive in conditions)
        block = re.search(r"\balways(_ff|_comb|_latch)?\b(\s*@\s*\(?\*)?", text)
        if block:
            combinational = block.group(1) != "_ff" and (block.group(1) or block.group(2))
            in_always = True
            pending = True
            depth = 0
        statement_line = in_always
        if in_always:
            for token in re.findall(r"\b(begin|end)\b", text):
                depth += 1 if token == "begin" else -1
                pending = False
            if depth <= 0 and not pending:
                in_always = False
            elif pending and text.rstrip().endswith(";"):
                in_always = False
        # A statement split over lines keeps the class of its first line.
        follows = continuation
        if continuation and text.rstrip().endswith(";"):
            continuation = None
        if simulation_only or SKIP.search(text) or not text.strip():
            continue
        if not lines[number - 1].startswith(text):
            continue

        kind = None
        span = None
        assign = ASSIGN.match(text)
        opening = CONDITION.match(text) or CASE.match(text)
        if follows:
            kind, span = follows, (0, len(text))
        elif statement_line and opening:
            kind, span = "control", condition_span(text, opening.end() - 1)
        elif statement_line and ELSE.search(text):
            kind, span = "control", (0, 0)
        elif assign and (statement_line or assign.group(2)):
            target = re.match(r"\w+", assign.group(3).strip())
            target = target.group(0) if target else ""
            if target.startswith("unused"):
                continue
            is_control = bool(CONTROL_NAME.search(target)) or target in enums
            kind = "control" if is_control else "data"
            span = (assign.start(5), assign.end(5))
            if not text.rstrip().endswith(";"):
                continuation = kind
        if kind is None:
            continue

        # In combinational code a _d signal usually holds its _q value by default, so reading it in
        # place of _q changes nothing.
        faults = []
        for name, operator in OPERATORS:
            for start, end, new in operator(text, span, names):
                if name == "swap_d_q" and new.endswith("_d") and statement_line and combinational:
                    continue
                faults.append((name, start, end, new))
        if faults:
            found.append((number, kind, lines[number - 1], text, faults))
    return found


# TABLE
def read_table():
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if not line.strip() or line.startswith("#") or line.startswith("id\t"):
                continue
            fields = line.split("\t")
            if len(fields) != len(COLUMNS):
                sys.exit(f"{TABLE}: bad row: {line}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_tests():
    # A mutant's test is the first passing line of that test.
    tests = {}
    for line in TESTS.read_text().splitlines():
        fields = line.split()
        if fields and not fields[0].startswith("#") and fields[0] != "known" and len(fields) >= 3:
            tests.setdefault(fields[1], (fields[0], fields[2], fields[3:]))
    return tests


def random_source(seed, path):
    with open(path, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def shuffle_pick(items, count, source):
    if count == 0:
        return []
    if len(items) < count:
        sys.exit(f"only {len(items)} candidate lines for {count} mutants")
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.split()


def draw(args):
    rows = read_table()
    tests = read_tests()
    if args.test not in tests:
        sys.exit(f"test {args.test} is not in {TESTS}")
    taken = {(row["file"], row["line"]) for row in rows}

    pools = {"control": [], "data": []}
    details = {}
    for file in args.files:
        path = (ROOT / file).resolve()
        relative = os.path.relpath(path, ROOT)
        for number, kind, line, code, faults in candidates(path):
            if (relative, str(number)) in taken:
                continue
            key = f"{relative}:{number}"
            pools[kind].append(key)
            details[key] = (relative, number, kind, line, faults)

    control = math.ceil(args.count / 2)
    with tempfile.TemporaryDirectory() as scratch:
        source = Path(scratch) / "random"
        random_source(args.seed, source)
        chosen = shuffle_pick(pools["control"], control, source)
        chosen += shuffle_pick(pools["data"], args.count - control, source)

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    new_rows = []
    for key in chosen:
        relative, number, kind, line, faults = details[key]
        pick = random.Random(f"{args.seed}:{key}")
        operators = sorted({fault[0] for fault in faults}, key=[o[0] for o in OPERATORS].index)
        operator = pick.choice(operators)
        name, start, end, new = pick.choice([f for f in faults if f[0] == operator])
        mutated = line[:start] + new + line[end:]
        new_rows.append([f"m{next_id:03d}", relative, str(number), kind, operator,
                         line.strip().replace("\t", " "), mutated.strip().replace("\t", " "),
                         args.test])
        next_id += 1

    fresh = not TABLE.exists()
    with open(TABLE, "a") as handle:
        if fresh:
            handle.write(TABLE_HEADER + "\t".join(COLUMNS) + "\n")
        handle.write(f"# draw --seed {args.seed} --count {args.count} --test {args.test} "
                     f"{' '.join(args.files)}\n")
        for row in new_rows:
            handle.write("\t".join(row) + "\n")
    for row in new_rows:
        print("\t".join(row))


# RUN
def copy_repository(target):
    if target.exists():
        shutil.rmtree(target)
    shutil.copytree(ROOT, target, symlinks=True,
                    ignore=lambda folder, names: [n for n in names if n in (".git", "build")]
                    if Path(folder) == ROOT else [])


def apply(row, target):
    path = target / row["file"]
    if not path.exists():
        return "line gone"
    lines = path.read_text().splitlines(keepends=True)
    want = int(row["line"]) - 1
    # Formatting may realign a line, so lines are compared with their whitespace collapsed.
    old = " ".join(row["old"].split())
    matches = [index for index, line in enumerate(lines) if " ".join(line.split()) == old]
    if not matches:
        return "line gone"
    index = min(matches, key=lambda i: abs(i - want))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


# Every build of the mutants compiles one object per Verilator output file (OUTPUT_GROUPS=0). A mutant
# changes one or two of those files, so its build takes the objects of every unchanged file from the
# baseline build of its size and compiles only the rest.
MUTANT_OPT = "SIM_OPT=OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
OBJECTS = (".o", ".d", ".gch")
SOURCES = (".cpp", ".h", ".mk")


def reuse(baseline, target):
    baseline, target = Path(baseline), Path(target)
    if not baseline.is_dir():
        sys.exit(f"no baseline build in {baseline}")
    taken = 0
    for old in sorted(baseline.iterdir()):
        new = target / old.name
        if old.name.endswith(OBJECTS):
            shutil.copy2(old, new)
        elif old.name.endswith(SOURCES) and new.is_file() and filecmp.cmp(old, new, shallow=False):
            # The file is the baseline's, so it gets the baseline's time, which is older than the
            # object made from it.
            times = old.stat()
            os.utime(new, ns=(times.st_atime_ns, times.st_mtime_ns))
            taken += 1
    print(f"{taken} generated files unchanged from {baseline}")


def build(target, build_name, jobs, baseline=None):
    env = dict(os.environ, BUILD="build", JOBS=str(jobs))
    env.pop("MAKEFLAGS", None)
    log = target / "build" / f"mutant_{build_name}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    command = ["make", "--no-print-directory", f"tb-{build_name}", f"JOBS={jobs}", "OUTPUT_GROUPS=0",
               MUTANT_OPT]
    if baseline:
        command.append(f"REUSE_FROM={baseline / 'build' / 'tb' / build_name}")
    with open(log, "w") as handle:
        made = subprocess.run(command, cwd=target, env=env, stdout=handle, stderr=subprocess.STDOUT)
    return made.returncode == 0


def run_test(target, test, tests):
    build_name, seed, plusargs = tests[test]
    env = dict(os.environ, BUILD="build")
    with open(target / "build" / f"mutant_{test}.log", "w") as handle:
        ran = subprocess.run(["scripts/run_tests.sh", "--one", build_name, test, seed, *plusargs],
                             cwd=target, env=env, stdout=handle, stderr=subprocess.STDOUT)
    return "passed" if ran.returncode == 0 else "failed"


def run(args):
    rows = read_table()
    if not rows:
        sys.exit(f"no mutants in {TABLE}")
    tests = read_tests()
    waived = {}
    if WAIVERS.exists():
        for line in WAIVERS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, _, reason = line.partition("\t")
                if not reason.strip():
                    sys.exit(f"{WAIVERS}: waiver {ident} has no reason")
                waived[ident] = reason.strip()
    stray = sorted(set(waived) - {row["id"] for row in rows})
    if stray:
        sys.exit(f"{WAIVERS}: no such mutants: {' '.join(stray)}")
    if len(waived) > MAX_WAIVED:
        sys.exit(f"{WAIVERS}: {len(waived)} waivers, at most {MAX_WAIVED} are allowed")
    unknown = [row["test"] for row in rows if row["test"] not in tests]
    if unknown:
        sys.exit(f"tests not in {TESTS}: {' '.join(sorted(set(unknown)))}")
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]

    # The baselines build on every core. A mutant's build is mostly single-threaded (Verilator and
    # one or two compiles), so as many mutants run at once as there are cores.
    cores = args.cores or int(os.environ.get("JOBS") or os.cpu_count())
    parallel = args.jobs or cores

    # A mutant counts as killed only if the same test passes on the unchanged sources. The unchanged
    # sources are built once per build and every needed test runs on that build.
    needed = sorted({row["test"] for row in rows})
    builds = sorted({tests[test][0] for test in needed})

    def baseline_build(build_name):
        target = WORK / f"baseline_{build_name}"
        copy_repository(target)
        return build(target, build_name, max(1, cores // len(builds)))

    with ThreadPoolExecutor(len(builds)) as pool:
        built = dict(zip(builds, pool.map(baseline_build, builds)))

    def baseline(test):
        build_name = tests[test][0]
        if not built[build_name]:
            return "does not build"
        return run_test(WORK / f"baseline_{build_name}", test, tests)

    def mutant(row):
        target = WORK / row["id"]
        start = time.monotonic()
        copy_repository(target)
        problem = apply(row, target)
        if problem:
            return problem
        build_name = tests[row["test"]][0]
        if not built[build_name]:
            return "baseline fails"
        if not build(target, build_name, 2, WORK / f"baseline_{build_name}"):
            return "does not build"
        compiled = time.monotonic()
        if base[row["test"]].result() != "passed":
            return "baseline fails"
        result = {"failed": "killed", "passed": "survived"}[run_test(target, row["test"], tests)]
        shutil.rmtree(target / "build" / "tb", ignore_errors=True)
        print(f"{row['id']} {result} (build {compiled - start:.0f} s, test {time.monotonic() - compiled:.0f} s)",
              file=sys.stderr, flush=True)
        return result

    # Baseline runs go on while the mutants build.
    with ThreadPoolExecutor(len(needed)) as checks, ThreadPoolExecutor(parallel) as pool:
        base = {test: checks.submit(baseline, test) for test in needed}
        results = list(pool.map(mutant, rows))
        for test, outcome in base.items():
            if outcome.result() != "passed":
                print(f"baseline {test} {outcome.result()}", file=sys.stderr, flush=True)

    lines = ["\t".join(["id", "class", "file", "line", "test", "result"])]
    for row, result in zip(rows, results):
        if result == "survived" and row["id"] in waived:
            result = f"survived, waived ({waived[row['id']]})"
        lines.append("\t".join([row["id"], row["class"], row["file"], row["line"], row["test"],
                                result]))
    report = "\n".join(lines) + "\n"
    WORK.mkdir(parents=True, exist_ok=True)
    (WORK / "report.tsv").write_text(report)
    print(report, end="")

    count = {key: results.count(key) for key in
             ("killed", "survived", "does not build", "line gone", "baseline fails")}
    open_survivors = [row["id"] for row, result in zip(rows, results)
                      if result == "survived" and row["id"] not in waived]
    print(f"{count['killed']} killed, {count['survived']} survived "
          f"({count['survived'] - len(open_survivors)} waived), "
          f"{count['does not build']} do not build, {count['line gone']} lines gone, "
          f"{count['baseline fails']} with a failing baseline")
    if open_survivors or count["baseline fails"]:
        sys.exit(1)


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    drawing = commands.add_parser("draw", help="append newly drawn mutants to the table")
    drawing.add_argument("--count", type=int, required=True)
    drawing.add_argument("--test", required=True, help="test of dv/tests.list that catches them")
    drawing.add_argument("--seed", type=int, default=1)
    drawing.add_argument("files", nargs="+")
    running = commands.add_parser("run", help="apply every mutant to a copy and run its test")
    running.add_argument("--jobs", type=int, default=0, help="mutants run at once")
    running.add_argument("--cores", type=int, default=0, help="cores to use (JOBS, else all)")
    running.add_argument("--only", nargs="*", help="mutant ids to run")
    reusing = commands.add_parser("reuse", help="take unchanged objects from a baseline build")
    reusing.add_argument("baseline")
    reusing.add_argument("target")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
    elif args.command == "run":
        run(args)
    else:
        reuse(args.baseline, args.target)


if __name__ == "__main__":
    main()
