#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import shlex
import sys
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import run_tests  # noqa: E402
from run_tests import ListError  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parent))
import summary  # noqa: E402

TEMPLATES = ("top_build", "unit_build", "top_run", "unit_run", "merge", "annotate")


# COMMANDS
def expand(template, values):
    words = []
    for word in shlex.split(template):
        for key, value in values.items():
            word = word.replace("{" + key + "}", str(value))
        words.append(word)
    return words


def model_dir(out, run):
    name = f"{run.build}_{run.test}" if run.is_unit else run.build
    return out / "obj" / name


def data_path(out, run):
    return out / "data" / run.build / f"{run.test}_{run.seed}.dat"


def build(run, templates, root, out, jobs, timeout):
    directory = model_dir(out, run)
    directory.mkdir(parents=True, exist_ok=True)
    template = templates["unit_build" if run.is_unit else "top_build"]
    values = {"build": run.build, "unit": run.test, "unit_list": run.unit_list, "dir": directory, "jobs": jobs}
    log = out / "logs" / f"build_{directory.name}.log"
    code, seconds = run_tests.execute(expand(template, values), log, root, timeout)
    if code is None:
        return f"build timed out after {timeout} s ({log})", seconds
    if code != 0:
        return f"build exit code {code} ({log})", seconds
    return "", seconds


def simulate(run, templates, root, out, timeout):
    data = data_path(out, run)
    data.parent.mkdir(parents=True, exist_ok=True)
    data.unlink(missing_ok=True)
    template = templates["unit_run" if run.is_unit else "top_run"]
    values = {"dir": model_dir(out, run), "test": run.test, "unit": run.test,
              "seed": run.seed, "data": data}
    log = out / "logs" / run.build / f"{run.test}_{run.seed}.log"
    code, seconds = run_tests.execute(expand(template, values), log, root, timeout)
    if code is None:
        return "timeout", f"timed out after {timeout} s", seconds
    status, reason, _ = run_tests.judge(run, code, log.read_text(errors="replace"))
    if status == "pass" and not data.is_file():
        return "fail", f"no coverage data in {data}", seconds
    return status, reason, seconds


# SCHEDULING
# The top-level models are built first and the unit models follow, two
# compile jobs a model and no more compile jobs than jobs in all, because a
# compile of a top-level build with the FP partition takes about 2 GB. Each
# model's runs start as soon as it is ready.
def run_all(runs, templates, root, out, jobs, timeout, build_timeout, report):
    groups = {}
    for run in runs:
        groups.setdefault(run.group, []).append(run)

    groups = dict(sorted(groups.items(), key=lambda item: item[1][0].is_unit))

    verdicts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=min(len(groups), max(1, jobs // 2))) as builders, \
            concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as runners:
        pending = {}
        for key, members in groups.items():
            future = builders.submit(build, members[0], templates, root, out, 2, build_timeout)
            pending[future] = ("build", key)

        while pending:
            done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                step, item = pending.pop(future)
                if step == "run":
                    verdicts[item] = future.result()
                    report(item, verdicts[item])
                    continue
                error, seconds = future.result()
                label = f"{item[0]} {item[1]}" if groups[item][0].is_unit else item[0]
                print(f"{'BUILT' if not error else 'BUILD-ERROR':<12} {label:<40} {seconds:7.1f} s"
                      + (f"  {error}" if error else ""), flush=True)
                for run in groups[item]:
                    if error:
                        verdicts[run] = ("build error", error, 0.0)
                    else:
                        later = runners.submit(simulate, run, templates, root, out, timeout)
                        pending[later] = ("run", run)
    return verdicts


def main():
    parser = argparse.ArgumentParser(description="Measure line and branch coverage of the RTL.")
    parser.add_argument("--root", default=".", type=Path)
    parser.add_argument("--out", default="build/coverage", type=Path)
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=float, default=600.0, help="seconds per run")
    parser.add_argument("--build-timeout", type=float, default=2400.0, help="seconds per model build")
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and branches")
    for name in TEMPLATES:
        parser.add_argument("--" + name.replace("_", "-"), required=True)
    args = parser.parse_args()

    root = args.root.resolve()
    out = args.out if args.out.is_absolute() else root / args.out
    lists = root / "dv" / "tests"
    exclusions_path = root / "dv" / "coverage" / "exclusions"
    # Coverage takes the runs of make test and leaves out the further seeds of
    # dv/tests/regresslist. Those draw more stress runs from the same
    # generators as the three seeds a build kept here, and they are the
    # longest runs of the list. The unit rows named for another build are
    # left out too, because each needs a model of its own and the min build
    # of the whole cluster already runs that logic.
    try:
        tests, units, known = run_tests.read_lists(lists)
        exclusions = summary.read_exclusions(exclusions_path)
    except (ListError, summary.DataError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 2

    units = [run for run in units if run.build == run_tests.UNIT_BUILD]
    runs = list(dict.fromkeys(units + tests))
    if not runs:
        print("error: the test lists hold no run", file=sys.stderr)
        return 2
    templates = {name: getattr(args, name) for name in TEMPLATES}

    def report(run, verdict):
        status, reason, seconds = verdict
        tag = status.upper()
        if run in known:
            tag = "KNOWN-PASS" if status == "pass" else "KNOWN-FAIL"
        detail = f"  {reason}" if reason else ""
        print(f"{tag:<12} {run.label():<40} {seconds:7.1f} s{detail}", flush=True)

    start = time.monotonic()
    out.mkdir(parents=True, exist_ok=True)
    (out / "summary.txt").unlink(missing_ok=True)
    print(f"{len(runs)} runs on {args.jobs} jobs, output in {out}", flush=True)
    verdicts = run_all(runs, templates, root, out, args.jobs, args.timeout, args.build_timeout, report)

    failed = [run for run in runs if verdicts[run][0] != "pass" and run not in known]
    known_failed = [run for run in runs if verdicts[run][0] != "pass" and run in known]
    passed = [run for run in runs if verdicts[run][0] == "pass"]

    # MERGE AND ANNOTATE
    # Only passing runs count, so a known failure adds nothing to the figures.
    merged = out / "merged.dat"
    merged.unlink(missing_ok=True)
    data_files = [str(data_path(out, run)) for run in passed]
    if data_files:
        words = expand(templates["merge"], {"merged": merged}) + data_files
        code, _ = run_tests.execute(words, out / "logs" / "merge.log", root, args.timeout)
        if code != 0 or not merged.is_file():
            print(f"error: merging the coverage data failed ({out / 'logs' / 'merge.log'})",
                  file=sys.stderr)
            return 1
        annotated = out / "annotated"
        words = expand(templates["annotate"], {"merged": merged, "dir": annotated})
        code, _ = run_tests.execute(words, out / "logs" / "annotate.log", root, args.timeout)
        if code != 0:
            print(f"error: annotating the sources failed ({out / 'logs' / 'annotate.log'})",
                  file=sys.stderr)
            return 1

    notes = []
    for run in failed:
        notes.append(f"failed: {run.label()}  {verdicts[run][0]}: {verdicts[run][1]}")
    for run in known_failed:
        notes.append(f"known issue, not counted: {run.label()}  {verdicts[run][0]}: "
                     f"{verdicts[run][1]}  listed as: {known[run]}")

    status = 0 if not failed else 1
    if data_files:
        try:
            result = summary.summarize(merged, exclusions, args.target, root)
        except summary.DataError as error:
            print(f"error: {error}", file=sys.stderr)
            return 1
        elapsed = time.monotonic() - start
        header = [
            f"Runs: {len(passed)} passed and counted, {len(failed)} failed, "
            f"{len(known_failed)} known issues not counted, in {elapsed / 60:.1f} minutes "
            f"on {args.jobs} jobs.",
        ] + notes
        (out / "summary.txt").write_text(summary.render(result, header))
        print()
        print((out / "summary.txt").read_text(), end="")
        if result.errors:
            status = 1
    else:
        print("error: no run passed, so there is no coverage data", file=sys.stderr)
        status = 1

    print()
    for note in notes:
        print(note)
    return status


if __name__ == "__main__":
    sys.exit(main())
