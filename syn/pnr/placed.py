#!/usr/bin/env python3

import sys
from pathlib import Path

CORNERS = ("WC", "BC")
KEYS = ["cells", "setup_failing_endpoints"] + [
    f"{kind}_{corner}" for corner in CORNERS for kind in ("setup_wns_data", "setup_wns", "setup_tns")
]


def main():
    work = Path(sys.argv[1])
    reports = sorted(work.glob("reports/asap7/*/base/placed.txt"))
    if len(reports) != 1:
        sys.exit(f"place: expected one placed.txt under {work}/reports, found {len(reports)}")

    figures = {}
    for line in reports[0].read_text().splitlines():
        words = line.split()
        if len(words) != 2:
            sys.exit(f"place: unparsed line in {reports[0]}: {line!r}")
        try:
            figures[words[0]] = float(words[1])
        except ValueError:
            sys.exit(f"place: unparsed value in {reports[0]}: {line!r}")
    missing = [key for key in KEYS if key not in figures]
    if missing:
        sys.exit(f"place: {reports[0]} lacks {', '.join(missing)}")

    print(f"RN_FIGURE place_cells {figures['cells']:.0f} cells")
    print(f"RN_FIGURE place_setup_failing_endpoints {figures['setup_failing_endpoints']:.0f} endpoints")
    for corner in CORNERS:
        for kind in ("setup_wns_data", "setup_wns", "setup_tns"):
            print(f"RN_FIGURE place_{kind}_{corner.lower()}_ps {figures[f'{kind}_{corner}']:.1f} ps")

    negative = [corner for corner in CORNERS if figures[f"setup_wns_{corner}"] < 0]
    if negative:
        sys.exit("place: negative setup slack after placement at " + ", ".join(negative))
    print("place: setup met after placement")


if __name__ == "__main__":
    main()
