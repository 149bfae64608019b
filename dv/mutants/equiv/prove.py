#!/usr/bin/env python3
import argparse
import os
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent.parent
sys.path.insert(0, str(HERE.parent))

from draw import read_table  # noqa: E402
from run import apply  # noqa: E402

BUILDS = {"default": "RN_CFG_DEFAULT", "min": "RN_CFG_MIN", "max": "RN_CFG_MAX", "pnr": "RN_CFG_PNR"}
PASS_LINE = "Successfully proved designs equivalent"


def prepare(row, work):
    gold = work / "gold"
    gate = work / "gate"
    for folder in (gold, gate):
        if folder.exists():
            shutil.rmtree(folder)
        shutil.copytree(ROOT / "rtl", folder / "rtl")
    problem = apply(row, gate)
    if problem:
        sys.exit(f"error: {row['id']}: {problem}")
    if (gold / row["file"]).read_text() == (gate / row["file"]).read_text():
        sys.exit(f"error: {row['id']}: the mutant leaves the file unchanged")
    return gold, gate


# Every build is proved, since a mutant that only one build hides is a live fault in the others.
def prove(ident, setup, gold, gate, work, builds, jobs):
    failed = []
    for build in builds:
        define = BUILDS[build]
        text = setup.read_text().replace("@GOLD@", str(gold)).replace("@GATE@", str(gate))
        text = text.replace("@SETUP@", str(setup.parent))
        config = work / f"{build}.eqy"
        config.write_text(text.replace("@DEFINE@", define))
        log = work / f"{build}.log"
        with open(log, "w") as handle:
            code = subprocess.run(["eqy", "-f", "-j", str(jobs), "-d", str(work / build), str(config)], cwd=work,
                                  stdin=subprocess.DEVNULL, stdout=handle, stderr=subprocess.STDOUT).returncode
        proved = code == 0 and PASS_LINE in log.read_text(errors="replace")
        print(f"{ident} {build:<8} {'proved' if proved else 'NOT PROVED'}  ({log})")
        if not proved:
            failed.append(build)
    return failed


def main():
    parser = argparse.ArgumentParser(description="Prove a mutant equivalent to the design with eqy.")
    parser.add_argument("ids", nargs="*", help="mutant ids; every folder beside this script by default")
    parser.add_argument("--build", action="append", choices=sorted(BUILDS), help="prove only this build")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--out", type=Path, default=Path("build/mutants/equiv"),
                        help="work folder, relative to the repository root unless absolute")
    args = parser.parse_args()
    out = args.out if args.out.is_absolute() else ROOT / args.out

    rows = {row["id"]: row for row in read_table(HERE.parent / "table.tsv")}
    ids = args.ids or sorted(path.name for path in HERE.iterdir() if path.is_dir())
    if not ids:
        sys.exit("error: no equivalence setup found")

    failed = []
    for ident in ids:
        setup = HERE / ident / f"{ident}.eqy"
        if ident not in rows:
            sys.exit(f"error: {ident} is not in the mutant table")
        if not setup.is_file():
            sys.exit(f"error: {setup} is missing")
        work = out / ident
        work.mkdir(parents=True, exist_ok=True)
        gold, gate = prepare(rows[ident], work)
        failed += [f"{ident} {build}" for build in prove(ident, setup, gold, gate, work, args.build or list(BUILDS), args.jobs)]

    for entry in failed:
        print(f"not proved: {entry}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
