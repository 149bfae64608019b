#!/usr/bin/env python3

import sys
from pathlib import Path

CORNERS = ("WC", "BC")
KEYS = ["cells", "unrouted_nets", "drc_violations"] + [
    f"{kind}_wns_{corner}" for corner in CORNERS for kind in ("setup", "hold")
]


def main():
    work = Path(sys.argv[1])
    reports = sorted(work.glob("reports/asap7/*/base/signoff.txt"))
    if len(reports) != 1:
        sys.exit(f"pnr: expected one signoff.txt under {work}/reports, found {len(reports)}")

    figures = {}
    for line in reports[0].read_text().splitlines():
        words = line.split()
        if len(words) != 2:
            sys.exit(f"pnr: unparsed line in {reports[0]}: {line!r}")
        figures[words[0]] = float(words[1])
    missing = [key for key in KEYS if key not in figures]
    if missing:
        sys.exit(f"pnr: {reports[0]} lacks {', '.join(missing)}")

    print(f"RN_FIGURE pnr_cells {figures['cells']:.0f} cells")
    print(f"RN_FIGURE pnr_unrouted_nets {figures['unrouted_nets']:.0f} nets")
    print(f"RN_FIGURE pnr_drc {figures['drc_violations']:.0f} violations")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            print(f"RN_FIGURE pnr_{kind}_wns_{corner.lower()}_ps {figures[f'{kind}_wns_{corner}']:.1f} ps")

    failures = []
    if figures["unrouted_nets"] > 0:
        failures.append("unrouted nets")
    if figures["drc_violations"] > 0:
        failures.append("router DRC violations")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if figures[f"{kind}_wns_{corner}"] < 0:
                failures.append(f"negative {kind} slack at {corner}")
    if failures:
        sys.exit("pnr: sign-off not met: " + ", ".join(failures))
    print("pnr: sign-off met")


if __name__ == "__main__":
    main()
