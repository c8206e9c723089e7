#!/usr/bin/env python3
"""Table of the layout results of syn/pnr/run.sh, one row per unit folder."""

import re
import sys
from pathlib import Path


def read_unit(folder: Path) -> dict:
    row = {"unit": folder.name}
    corners = folder / "corners.log"
    text = corners.read_text() if corners.exists() else ""
    found = re.findall(r"^rzf_corner (\S+) setup (\S+) hold (\S+)$", text, re.M)
    if not found:
        raise ValueError(f"{folder.name}: no corner slack in {corners}")
    for corner, setup, hold in found:
        row[f"setup {corner}"] = float(setup)
        row[f"hold {corner}"] = float(hold)
    drc_reports = list(folder.glob("reports/asap7/*/base/5_route_drc.rpt"))
    if not drc_reports:
        raise ValueError(f"{folder.name}: no detailed-route DRC report")
    row["drc"] = sum(1 for line in drc_reports[0].read_text().splitlines()
                     if line.startswith("violation type"))
    logs = list(folder.glob("logs/asap7/*/base/5_2_route.log"))
    if not logs or "Design has unrouted nets" in logs[0].read_text():
        raise ValueError(f"{folder.name}: routing log missing or nets unrouted")
    final = list(folder.glob("logs/asap7/*/base/6_report.log"))
    if not final:
        raise ValueError(f"{folder.name}: no final report log")
    cells = re.search(r"^Cell type report:.*?^\s*Total\s+(\d+)", final[0].read_text(), re.M | re.S)
    if not cells:
        raise ValueError(f"{folder.name}: no cell count in the final report")
    row["cells"] = int(cells.group(1))
    return row


def main() -> int:
    root = Path(sys.argv[1])
    units = sys.argv[2:]
    failed = False
    header = ["unit", "cells", "drc", "setup WC", "hold WC", "setup BC", "hold BC"]
    print(" | ".join(header))
    for unit in units:
        try:
            row = read_unit(root / unit)
        except (ValueError, OSError) as error:
            print(f"{unit} | FAILED: {error}")
            failed = True
            continue
        print(" | ".join(str(row.get(key, "?")) for key in header))
        if row["drc"] or any(row[key] < 0 for key in header[3:]):
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
