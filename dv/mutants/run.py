#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import shutil
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path.insert(0, str(ROOT / "dv"))

import run_tests  # noqa: E402
from draw import read_table  # noqa: E402

MAX_WAIVED = 2


def read_names(path):
    if not path.is_file():
        sys.exit(f"error: {path}: file is missing")
    names = []
    for text in path.read_text().splitlines():
        text = text.strip()
        if text and not text.startswith("#"):
            names.append(text)
    return names


def read_waivers(path):
    waivers = {}
    if path.is_file():
        for text in path.read_text().splitlines():
            if text.strip() and not text.startswith("#"):
                ident, _, reason = text.strip().partition(" ")
                if not reason.strip():
                    sys.exit(f"error: {path}: waiver of {ident} has no reason")
                waivers[ident] = reason.strip()
    if len(waivers) > MAX_WAIVED:
        sys.exit(f"error: {path}: {len(waivers)} waivers, at most {MAX_WAIVED} are allowed")
    return waivers


def to_run(test):
    name, seed, build = test.split()
    return run_tests.Run(name, int(seed), build)


# COPIES
def copy_tree(destination):
    if destination.exists():
        shutil.rmtree(destination)

    def skip(folder, names):
        return {"build", ".git"} & set(names) if Path(folder) == ROOT else set()

    shutil.copytree(ROOT, destination, ignore=skip)


# A row's line is found with its spaces collapsed, so that the formatter's
# alignment of a statement does not lose it.
def spacing(text):
    return " ".join(text.split())


def apply(row, destination):
    path = destination / row["file"]
    if not path.is_file():
        return "line gone: file is missing"
    lines = path.read_text().split("\n")
    number = int(row["line"])
    old = spacing(row["old"])
    if number <= len(lines) and spacing(lines[number - 1]) == old:
        index = number - 1
    else:
        found = [i for i, text in enumerate(lines) if spacing(text) == old]
        if not found:
            return "line gone"
        if len(found) > 1:
            return f"line moved and found {len(found)} times"
        index = found[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))
    return ""


def check(run, destination, templates, timeout):
    out = destination / "build" / "test"
    failed = run_tests.build_check(run, templates, destination, out, timeout)
    if failed:
        return failed
    return run_tests.simulate(run, templates, destination, out, timeout)


def mutant(row, work, templates, timeout):
    destination = work / row["id"]
    copy_tree(destination)
    problem = apply(row, destination)
    if problem:
        return "not applied", problem
    verdict = check(to_run(row["test"]), destination, templates, timeout)
    if verdict.status == "build error":
        return "build error", verdict.reason
    if verdict.status == "timeout":
        return "timeout", verdict.reason
    if verdict.status == "fail":
        return "killed", verdict.reason
    return "survived", ""


def main():
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy and run its test.")
    run_tests.add_template_options(parser)
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--timeout", type=float, default=600.0)
    parser.add_argument("--id", action="append", default=[], help="run this row whatever its unit")
    parser.add_argument("--out", type=Path, default=Path("build/mutants"),
                        help="work folder, relative to the repository root unless absolute")
    args = parser.parse_args()

    templates = {name: getattr(args, name) for name in run_tests.TEMPLATES}
    table = HERE / "table.tsv"
    if not table.is_file():
        sys.exit(f"error: {table}: file is missing")
    rows = read_table(table)
    waivers = read_waivers(HERE / "waived")
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    else:
        joined = set(read_names(HERE / "joined"))
        rows = [row for row in rows if row["unit"] in joined]
    if not rows:
        print("error: no mutant selected", file=sys.stderr)
        print("0 passed, 0 failed")
        return 1

    work = args.out if args.out.is_absolute() else ROOT / args.out
    work.mkdir(parents=True, exist_ok=True)
    shutil.copyfile(table, work / "table.tsv")

    # Every test must pass on the unchanged design first, or its kills mean nothing.
    baseline = work / "baseline"
    copy_tree(baseline)
    tests = sorted({row["test"] for row in rows})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = dict(zip(tests, pool.map(
            lambda test: check(to_run(test), baseline, templates, args.timeout), tests)))
    broken = {test for test, verdict in verdicts.items() if verdict.status != "pass"}
    for test in sorted(broken):
        print(f"baseline fails: {test}  {verdicts[test].status}: {verdicts[test].reason}")

    runnable = [row for row in rows if row["test"] not in broken]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = dict(zip((row["id"] for row in runnable), pool.map(
            lambda row: mutant(row, work, templates, args.timeout), runnable)))
    for row in rows:
        if row["test"] in broken:
            outcomes[row["id"]] = ("baseline fails", row["test"])

    counts = {}
    passed = failed = 0
    lines = []
    for row in rows:
        status, detail = outcomes[row["id"]]
        counts[status] = counts.get(status, 0) + 1
        if status == "killed":
            passed += 1
        elif status == "survived" and row["id"] in waivers:
            passed += 1
            detail = f"waived: {waivers[row['id']]}"
        else:
            failed += 1
        print(f"{row['id']}  {status:<14} {row['unit']:<12} {row['kind']:<7} {row['test']:<28} {detail}")
        lines.append("\t".join((row["id"], status, row["unit"], row["kind"], row["test"], detail)))
    (work / "results.tsv").write_text("".join(line + "\n" for line in lines))

    print()
    print("mutants: " + ", ".join(f"{count} {status}" for status, count in sorted(counts.items())))
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
