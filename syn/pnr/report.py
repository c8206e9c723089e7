#!/usr/bin/env python3
"""Table of the layout results of syn/pnr/run.sh, one row per unit folder."""

import re
import sys
from pathlib import Path

KINDS = ("setup WC", "hold WC", "setup BC", "hold BC")


def read_corners(folder: Path) -> dict:
    corners = folder / "corners.log"
    if not corners.exists():
        raise ValueError(f"no {corners}")
    figures = {}
    current = None
    for line in corners.read_text().splitlines():
        core = re.match(r"^rzf_core ([\d.]+) ([\d.]+)$", line)
        if core:
            figures["core"] = f"{float(core.group(1)):.1f} x {float(core.group(2)):.1f}"
            continue
        heading = re.match(r"^rzf_corner (\S+) (setup|hold)$", line)
        if heading:
            current = f"{heading.group(2)} {heading.group(1)}"
            continue
        value = re.match(r"^(\S+)\s+(-?\d+(?:\.\d+)?)$", line)
        if current and value:
            figures[current] = min(figures.get(current, float("inf")), float(value.group(2)))
    missing = [kind for kind in ("core",) + KINDS if kind not in figures]
    if missing:
        raise ValueError(f"no {', '.join(missing)} in {corners}")
    return figures


def read_unit(folder: Path) -> dict:
    row = {"unit": folder.name}
    row.update(read_corners(folder))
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
    usage = final.read_text() if final.exists() else ""
    for key, label in (("cells", "Total"), ("fill", "Fill cell"), ("tap", "Tap cell")):
        count = re.search(rf"^\s*{label}\s+(\d+)\s+[\d.]+$", usage, re.M)
        if not count:
            raise ValueError(f"no {label} count in the final report")
        row[key] = int(count.group(1))
    row["minutes"] = round(elapsed(logs[0]) / 60)
    return row


def elapsed(logs: Path) -> int:
    total = 0
    for log in sorted(logs.glob("[0-9]_*.log")):
        stamp = re.search(r"Elapsed time: ([\d:]+)(?:\.\d+)?\[h:\]min:sec", log.read_text())
        if not stamp:
            raise ValueError(f"no elapsed time in {log.name}")
        seconds = 0
        for part in stamp.group(1).split(":"):
            seconds = seconds * 60 + int(part)
        total += seconds
    return total


def main() -> int:
    root = Path(sys.argv[1])
    failed = False
    header = ("unit", "cells", "fill", "tap", "core", "drc") + KINDS + ("minutes",)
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
