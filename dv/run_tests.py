#!/usr/bin/env python3
import argparse
import concurrent.futures
import math
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from dataclasses import dataclass, field
from pathlib import Path

BUILDS = ("default", "min", "max")
UNIT_BUILD = "unit"
UNIT_BUILDS = (UNIT_BUILD,) + tuple(f"{UNIT_BUILD}-{build}" for build in BUILDS)
TEMPLATES = ("batch", "top_row", "unit_row", "top_build", "unit_build", "top_start", "unit_start")

# A top-level test whose name ends so starts from unknown values, without the
# random start state, so that its checks for X in the outputs can fire.
X_START_SUFFIX = "_xinit"

RESULT_LINE = re.compile(r"^RN_TEST (PASS|FAIL) (\S+)(?: (.*))?$")
RECORD_LINE = re.compile(r"^(\d+) V (.*)$")
EXIT_RECORD = re.compile(r"^EXIT status=(\d+)$")
TIMEOUT_RECORD = "NONE timeout"
FIGURE_LINE = re.compile(r"^RN_FIGURE (\S+) (\S+) (\S+)$")


class ListError(Exception):
    pass


@dataclass(frozen=True)
class Run:
    test: str
    seed: int
    build: str

    @property
    def is_unit(self):
        return self.build in UNIT_BUILDS

    # A unit row without a build takes the configuration of its tb.f, and one
    # that names a build takes the unit's tb_<build>.f.
    @property
    def unit_list(self):
        named = self.build[len(UNIT_BUILD) + 1:] if self.is_unit else ""
        return f"dv/unit/{self.test}/tb_{named}.f" if named else f"dv/unit/{self.test}/tb.f"

    @property
    def group(self):
        return (self.build, self.test) if self.is_unit else (self.build, "")

    def label(self):
        return f"{self.build:<8} {self.test} {self.seed}"


@dataclass
class Verdict:
    run: Run
    status: str  # pass, fail, timeout or build error
    reason: str = ""
    seconds: float = 0.0
    figures: list = field(default_factory=list)
    log: Path = None


# LIST FILES
def read_rows(path, min_fields, max_fields=None):
    if not path.is_file():
        raise ListError(f"{path}: file is missing")
    rows = []
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        stripped = text.strip()
        if not stripped or stripped.startswith("#"):
            continue
        words = stripped.split(None, max_fields - 1 if max_fields else -1)
        if len(words) < min_fields:
            raise ListError(f"{path}:{number}: cannot parse '{text}'")
        rows.append((number, words))
    return rows


def parse_seed(path, number, word):
    if not re.fullmatch(r"\d+", word):
        raise ListError(f"{path}:{number}: seed '{word}' is not a number")
    return int(word)


def read_testlist(path):
    runs = []
    for number, words in read_rows(path, 3):
        if len(words) != 3:
            raise ListError(f"{path}:{number}: expected '<test> <seed> <build>'")
        test, seed, build = words
        if build not in BUILDS:
            raise ListError(f"{path}:{number}: unknown build '{build}'")
        runs.append(Run(test, parse_seed(path, number, seed), build))
    return runs


# A regress row that names a unit of the unit list runs that unit, from the
# tb_<build>.f of its build.
def read_lists(lists, regress=False):
    tests = read_testlist(lists / "testlist")
    units = read_unitlist(lists / "unitlist")
    if regress:
        unit_names = {run.test for run in units}
        for run in read_testlist(lists / "regresslist"):
            if run.test in unit_names:
                units.append(Run(run.test, run.seed, unit_build(run.build)))
            else:
                tests.append(run)
    known = read_known_issues(lists / "known_issues")
    return list(dict.fromkeys(tests)), units, known


def unit_build(build):
    return f"{UNIT_BUILD}-{build}" if build else UNIT_BUILD


def read_unitlist(path):
    runs = []
    for number, words in read_rows(path, 2):
        if len(words) not in (2, 3):
            raise ListError(f"{path}:{number}: expected '<unit> <seed> [<build>]'")
        build = words[2] if len(words) == 3 else ""
        if build and build not in BUILDS:
            raise ListError(f"{path}:{number}: unknown build '{build}'")
        runs.append(Run(words[0], parse_seed(path, number, words[1]), unit_build(build)))
    return runs


def read_known_issues(path):
    known = {}
    for number, words in read_rows(path, 4, 4):
        test, seed, build, reason = words
        if build not in BUILDS + UNIT_BUILDS:
            raise ListError(f"{path}:{number}: unknown build '{build}'")
        known[Run(test, parse_seed(path, number, seed), build)] = reason.strip()
    return known


# SELECTION
def select_runs(args, tests, units):
    if args.test:
        unit_names = {run.test for run in units}
        top_names = {run.test for run in tests}
        as_unit = args.test in unit_names and args.test not in top_names
        pool = units if as_unit else tests
        build = unit_build(args.params) if as_unit else (args.params or "default")
        if args.seed is not None:
            seed = args.seed
        else:
            seeds = [run.seed for run in pool if run.test == args.test and run.build == build]
            seeds += [run.seed for run in pool if run.test == args.test]
            seed = seeds[0] if seeds else 1
        return [Run(args.test, seed, build)]

    if args.params:
        chosen = []
        for run in tests:
            swept = Run(run.test, run.seed, args.params)
            if swept not in chosen:
                chosen.append(swept)
        return chosen

    return list(dict.fromkeys(units + tests))


# ONE RUN
# A unit testbench that tests modules other than rn_<unit> names them in the
# file dut of its folder, one a line. The build check elaborates each of them
# and the random start state reaches each, through the {dut} word of a
# template, which is repeated once a module.
def dut_modules(root, run):
    path = root / "dv" / "unit" / run.test / "dut"
    if not run.is_unit or not path.is_file():
        return [f"rn_{run.test}"]
    names = [line.strip() for line in path.read_text().splitlines()
             if line.strip() and not line.strip().startswith("#")]
    if not names or any(not re.fullmatch(r"\w+", name) for name in names):
        raise ListError(f"{path}: expected one module name a line")
    return names


def expand(template, run, root):
    values = {
        "{test}": run.test,
        "{unit}": run.test,
        "{seed}": str(run.seed),
        "{build}": run.build,
        "{unit_list}": run.unit_list,
    }
    words = []
    for word in shlex.split(template):
        for key, value in values.items():
            word = word.replace(key, value)
        if "{dut}" in word:
            words += [word.replace("{dut}", name) for name in dut_modules(root, run)]
        else:
            words.append(word)
    return words


def command(run, templates, step, root):
    prefix = "unit" if run.is_unit else "top"
    words = expand(templates[f"{prefix}_{step}"], run, root)
    starts_unknown = not run.is_unit and run.test.endswith(X_START_SUFFIX)
    if step == "row" and not starts_unknown:
        words += expand(templates[f"{prefix}_start"], run, root)
    return words


def log_path(out, run):
    return out / run.build / f"{run.test}_{run.seed}.log"


def execute(words, log, root, timeout):
    log.parent.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    with open(log, "w") as handle:
        handle.write("# " + shlex.join(words) + "\n")
        handle.flush()
        process = subprocess.Popen(
            words,
            cwd=root,
            stdin=subprocess.DEVNULL,
            stdout=handle,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            code = None
    return code, time.monotonic() - start


def judge(run, code, text):
    results = []
    figures = []
    for line in text.splitlines():
        if line.startswith("RN_TEST"):
            match = RESULT_LINE.match(line)
            if not match:
                return "fail", f"cannot parse '{line}'", figures
            results.append(match.groups())
        elif line.startswith("RN_FIGURE"):
            match = FIGURE_LINE.match(line)
            if not match:
                return "fail", f"cannot parse '{line}'", figures
            figures.append(match.groups())

    if code is not None and code < 0:
        return "fail", f"simulator ended by signal {-code}", figures
    if not results:
        return "fail", f"no RN_TEST line (exit code {code})", figures
    if len(results) > 1:
        return "fail", f"{len(results)} RN_TEST lines", figures

    outcome, name, reason = results[0]
    if outcome == "FAIL":
        return "fail", reason or "RN_TEST FAIL", figures
    if name != run.test:
        return "fail", f"RN_TEST PASS names '{name}'", figures
    if code != 0:
        return "fail", f"simulator exit code {code}", figures
    return "pass", "", figures


def build_check(run, templates, root, out, timeout):
    name = f"{run.test}_build.log" if run.is_unit else "build.log"
    log = out / run.build / name
    code, seconds = execute(command(run, templates, "build", root), log, root, timeout)
    if code == 0:
        return None
    reason = "build timed out" if code is None else f"build exit code {code}"
    return Verdict(run, "build error", reason, seconds, log=log)


# BATCH
# All runs go to the simulator as one batch, one row a run, so that rows of
# one build and start mode share a compile. Each row has the per-run timeout,
# and the batch as a whole is stopped only if it outlives every row by far.
def read_records(path):
    records = {}
    if path.is_file():
        for line in path.read_text(errors="replace").splitlines():
            match = RECORD_LINE.match(line.strip())
            if match:
                records[int(match.group(1))] = match.group(2).strip()
    return records


def row_seconds(folder):
    files = [folder / "stdout", folder / "stderr"]
    try:
        start = folder.stat().st_mtime
        end = max(f.stat().st_mtime for f in files if f.is_file())
    except (OSError, ValueError):
        return 0.0
    return max(0.0, end - start)


def row_verdict(run, index, words, record, folder, log):
    parts = [f"# row {index}: {shlex.join(words)}\n"]
    for name in ("stdout", "stderr"):
        path = folder / name
        if path.is_file():
            parts.append(path.read_text(errors="replace"))
    if record is not None:
        parts.append(f"# record: {record}\n")
    text = "".join(parts)
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text(text)
    seconds = row_seconds(folder)

    if record is None:
        return Verdict(run, "fail", "no record of the row in the batch", seconds, log=log)
    if record == TIMEOUT_RECORD:
        return Verdict(run, "timeout", "timed out in the batch", seconds, log=log)
    match = EXIT_RECORD.match(record)
    if not match:
        return Verdict(run, "fail", f"cannot parse record '{record}'", seconds, log=log)
    status, reason, figures = judge(run, int(match.group(1)), text)
    return Verdict(run, status, reason, seconds, figures, log)


def run_batch(runs, templates, root, out, jobs, timeout, folder):
    rows = [command(run, templates, "row", root) for run in runs]
    for run, words in zip(runs, rows):
        if any(not word or any(c.isspace() for c in word) for word in words):
            raise ListError(f"{run.label()}: a row word is empty or holds a space")

    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    lanes = folder / "rows.in"
    lanes.write_text("".join(" ".join(words) + "\n" for words in rows))
    results = folder / "out"
    values = {"{jobs}": str(jobs), "{timeout}": str(int(timeout)),
              "{rows}": str(lanes), "{out}": str(results)}
    words = []
    for word in shlex.split(templates["batch"]):
        for key, value in values.items():
            word = word.replace(key, value)
        words.append(word)

    compile_groups = len({tuple(w for w in row if not w.startswith("+") and not w.isdigit()) for row in rows})
    limit = timeout * (math.ceil(len(rows) / max(1, jobs)) + compile_groups) + 60
    code, seconds = execute(words, folder / "batch.log", root, limit)

    records = read_records(results / "records.txt")
    verdicts = {}
    for index, (run, row) in enumerate(zip(runs, rows)):
        verdict = row_verdict(run, index, row, records.get(index), results / "rows" / str(index),
                              log_path(out, run))
        if code is None and index not in records:
            verdict = Verdict(run, "timeout", f"batch stopped after {seconds:.0f} s", verdict.seconds,
                              log=verdict.log)
        verdicts[run] = verdict
    return verdicts


def simulate(run, templates, root, out, timeout):
    return run_batch([run], templates, root, out, 1, timeout, out / "batch" / f"{run.build}_{run.test}_{run.seed}")[run]


# SCHEDULING
# Each group is compiled once without running, so a build error is told
# apart from a failing test. The runs of every group that builds then go in
# one batch. Tests with more listed runs go first, since those are the long
# random ones, which keeps the tail of the batch short.
def run_all(runs, templates, root, out, jobs, timeout, report=None):
    groups = {}
    for run in runs:
        groups.setdefault(run.group, []).append(run)

    verdicts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        checks = {key: pool.submit(build_check, members[0], templates, root, out, timeout)
                  for key, members in groups.items()}
        failures = {key: future.result() for key, future in checks.items()}

    batch = []
    for key, members in groups.items():
        failed = failures[key]
        if not failed:
            batch += members
            continue
        for run in members:
            verdicts[run] = Verdict(run, "build error", failed.reason, 0.0, log=failed.log)
            if report:
                report(verdicts[run])

    counts = {}
    for run in batch:
        counts[run.test] = counts.get(run.test, 0) + 1
    batch.sort(key=lambda run: -counts[run.test])
    if batch:
        print(f"batch of {len(batch)} runs started", flush=True)
        results = run_batch(batch, templates, root, out, jobs, timeout, out / "batch")
        for run in batch:
            verdicts[run] = results[run]
            if report:
                report(verdicts[run])
    return [verdicts[run] for run in runs]


def add_template_options(parser):
    helps = {
        "batch": "simulator command of a batch, with {rows}, {out}, {jobs} and {timeout}",
        "top_row": "batch row of a top-level run",
        "unit_row": "batch row of a unit run",
        "top_build": "compile-only command of a top-level build",
        "unit_build": "compile-only command of a unit build",
        "top_start": "options added to a top-level run for a random start state",
        "unit_start": "options added to a unit run for a random start state",
    }
    for name in TEMPLATES:
        parser.add_argument("--" + name.replace("_", "-"), required=True, help=helps[name])


# SUMMARY
def write_figures(path, verdicts):
    lines = []
    for verdict in verdicts:
        run = verdict.run
        for name, value, unit in verdict.figures:
            lines.append(f"{run.build} {run.test} {run.seed} {name} {value} {unit}")
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("".join(line + "\n" for line in sorted(lines)))


def main():
    parser = argparse.ArgumentParser(description="Run the unit and top-level simulations.")
    parser.add_argument("--root", default=".", type=Path)
    parser.add_argument("--out", default="build/test", type=Path)
    add_template_options(parser)
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=float, default=600.0, help="seconds per run")
    parser.add_argument("--test", default="")
    parser.add_argument("--seed", type=int)
    parser.add_argument("--params", default="", choices=("",) + BUILDS)
    parser.add_argument("--regress", action="store_true",
                        help="add the runs of dv/tests/regresslist to those of dv/tests/testlist")
    args = parser.parse_args()

    root = args.root.resolve()
    out = args.out if args.out.is_absolute() else root / args.out
    lists = root / "dv" / "tests"
    try:
        tests, units, known = read_lists(lists, args.regress)
    except ListError as error:
        print(f"error: {error}", file=sys.stderr)
        return 2

    if args.seed is not None and not args.test:
        print("error: SEED needs TEST", file=sys.stderr)
        return 2

    runs = select_runs(args, tests, units)
    templates = {name: getattr(args, name) for name in TEMPLATES}

    def report(verdict):
        run = verdict.run
        tag = verdict.status.upper()
        if run in known:
            tag = "KNOWN-PASS" if verdict.status == "pass" else "KNOWN-FAIL"
        detail = f"  {verdict.reason}" if verdict.reason else ""
        print(f"{tag:<12} {run.label():<40} {verdict.seconds:7.1f} s{detail}", flush=True)

    print(f"{len(runs)} runs on {args.jobs} jobs, logs in {out}", flush=True)
    try:
        verdicts = run_all(runs, templates, root, out, args.jobs, args.timeout, report)
    except ListError as error:
        print(f"error: {error}", file=sys.stderr)
        return 2
    write_figures(out / "figures.txt", verdicts)

    passed = [v for v in verdicts if v.status == "pass"]
    failed = [v for v in verdicts if v.status != "pass" and v.run not in known]
    known_failed = [v for v in verdicts if v.status != "pass" and v.run in known]
    known_passed = [v for v in passed if v.run in known]

    lines = []
    for verdict in failed:
        lines.append(f"failed: {verdict.run.label()}  {verdict.status}: {verdict.reason}  ({verdict.log})")
    for verdict in known_failed:
        lines.append(f"known issue: {verdict.run.label()}  {verdict.status}: {verdict.reason}"
                     f"  listed as: {known[verdict.run]}")
    for verdict in known_passed:
        lines.append(f"known issue now passes: {verdict.run.label()}  listed as: {known[verdict.run]}")
    (out / "summary.txt").write_text(
        "".join(f"{v.status} {v.run.build} {v.run.test} {v.run.seed} {v.reason}\n" for v in verdicts))

    print()
    for line in lines:
        print(line)
    if known_failed or known_passed:
        print(f"Known issues: {len(known_failed)} failed as listed, {len(known_passed)} passed")
    print(f"{len(passed)} passed, {len(failed)} failed")

    if not verdicts:
        print("error: no run was executed", file=sys.stderr)
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
