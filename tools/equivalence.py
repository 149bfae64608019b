#!/usr/bin/env python3
import argparse
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

# Physical cells without logic, which the layout adds and the libraries lack
PHYSICAL_CELLS = re.compile(r"^\s*(TAPCELL|FILLER|FILLERxp5|DECAPx\d+)_ASAP7_75t_[RLS]\s")

# Findings of the reference that only name things
NAME_FINDINGS = {"wire", "memory", "module", "file", "box"}

# An x of the RTL is met with golden_x: dont_care. Anything else stops the check.
ALLOWED_FINDINGS = NAME_FINDINGS | {"x"}


def strip_physical(source, target):
    removed = 0
    skipping = False
    with open(source) as netlist, open(target, "w") as out:
        for line in netlist:
            if not skipping and PHYSICAL_CELLS.match(line):
                skipping = True
                removed += 1
            if skipping:
                if ";" in line:
                    skipping = False
                continue
            out.write(line)
    return removed


def quote_list(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--synthesis", default="gatesyn")
    parser.add_argument("--checker", default="eqcheck")
    parser.add_argument("--top", required=True)
    parser.add_argument("--file-list", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--stages", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--clock", default="clk")
    parser.add_argument("--budget", type=int, default=1800)
    parser.add_argument("--threads", type=int, default=4)
    parser.add_argument("--lib", action="append", required=True)
    args = parser.parse_args()

    # The checker refuses inputs in its own folder and paths through a link,
    # so it runs in the resolved work folder with every input one level down.
    work = Path(args.work).resolve()
    inputs = work / "in"
    shutil.rmtree(work, ignore_errors=True)
    inputs.mkdir(parents=True)
    start = time.monotonic()

    # REFERENCE
    findings = inputs / "findings.txt"
    command = [args.synthesis, "ref", "--top", args.top, "--ignore-assertions", "--findings", str(findings),
               "-o", str(inputs / "ref.v")]
    for lib in args.lib:
        command += ["--lib", lib]
    command += ["-f", args.file_list]
    if subprocess.run(command).returncode != 0:
        print("equivalence: the reference was not written", file=sys.stderr)
        return 1

    kinds = {}
    for line in findings.read_text().splitlines():
        if line.strip():
            kind = line.split()[0]
            kinds[kind] = kinds.get(kind, 0) + 1
    print("equivalence: reference findings " + ", ".join(f"{k} {n}" for k, n in sorted(kinds.items())))
    unexpected = sorted(set(kinds) - ALLOWED_FINDINGS)
    if unexpected:
        print(f"equivalence: findings of kind {', '.join(unexpected)} in {findings}", file=sys.stderr)
        return 1

    # NETLIST AND HINTS
    removed = strip_physical(args.netlist, inputs / "net.v")
    print(f"equivalence: {removed} fill, tap and decap cells left out of {args.netlist}")
    shutil.copytree(args.stages, inputs / "stages")

    # JOB
    job = work / "job.yaml"
    job.write_text("\n".join([
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quote_list(args.lib)}",
        "mode: replace",
        "golden_x: dont_care",
        "coarse_cells: true",
        f"clock: {quote_list([args.clock])}",
        "hints: ['in/stages']",
        f"budget_wall_s: {args.budget}",
        f"threads: {args.threads}",
        "report_json: 'report.json'",
        "log_file: 'eqcheck.log'",
        "",
    ]))

    # PROOF
    result = subprocess.run([args.checker, "--config", "job.yaml"], cwd=work)
    seconds = time.monotonic() - start
    if result.returncode != 0:
        print(f"equivalence: {args.netlist} not proved, exit {result.returncode}, see {work}/eqcheck.log",
              file=sys.stderr)
        return 1
    print(f"equivalence: {args.netlist} proved equal to {args.file_list} in {seconds:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
