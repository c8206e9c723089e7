#!/usr/bin/env python3
"""Table of the layout results of syn/pnr/run.sh, one row per unit folder."""

import re
import sys
from pathlib import Path

KINDS = ("setup WC", "hold WC", "setup BC", "hold BC")


def read_slack(folder: Path) -> dict:
    corners = folder / "corners.log"
    if not corners.exists():
        raise ValueError(f"no {corners}")
    slack = {}
    current = None
    for line in corners.read_text().splitlines():
        heading = re.match(r"^rzf_corner (\S+) (setup|hold)$", line)
        if heading:
            current = f"{heading.group(2)} {heading.group(1)}"
            continue
        value = re.match(r"^(\S+)\s+(-?\d+(?:\.\d+)?)$", line)
        if current and value:
            slack[current] = min(slack.get(current, float("inf")), float(value.group(2)))
    missing = [kind for kind in KINDS if kind not in slack]
    if missing:
        raise ValueError(f"no slack for {', '.join(missing)} in {corners}")
    return slack


def read_unit(folder: Path) -> dict:
    row = {"unit": folder.name}
    row.update(read_slack(folder))
    logs = list(folder.glob("logs/asap7/*/base"))
    if len(logs) != 1:
        raise ValueError("no flow logs")
    route = logs[0] / "5_2_route.log"
    text = route.read_text() if route.exists() else ""
    counts = re.findall(r"Number of violations = (\d+)", text)
    if not counts or "Complete detail routing" not in text or "unrouted" in text:
        raise ValueError("detailed routing did not complete")
    row["drc"] = int(counts[-1])
    final = logs[0] / "6_report.log"
    cells = re.search(r"^\s*Total\s+(\d+)\s+[\d.]+$", final.read_text() if final.exists() else "", re.M)
    if not cells:
        raise ValueError("no cell count in the final report")
    row["cells"] = int(cells.group(1))
    return row


def main() -> int:
    root = Path(sys.argv[1])
    failed = False
    header = ("unit", "cells", "drc") + KINDS
    print(" | ".join(header))
    for unit in sys.argv[2:]:
        try:
            row = read_unit(root / unit)
        except (ValueError, OSError) as error:
            print(f"{unit} | FAILED: {error}")
            failed = True
            continue
        print(" | ".join(str(row[key]) for key in header))
        if row["drc"] or any(row[kind] < 0 for kind in KINDS):
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
