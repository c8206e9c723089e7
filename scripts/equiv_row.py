#!/usr/bin/env python3
"""Prove with Yosys that a mutant row is equivalent to the committed RTL of the module it changes."""

import argparse
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "ci"]


def find_row(row_id):
    for line in TABLE.read_text().splitlines()[1:]:
        row = dict(zip(COLUMNS, line.split("\t")))
        if row.get("id") == row_id:
            return row
    raise SystemExit(f"no row {row_id} in {TABLE}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--id", required=True, help="mutant row")
    parser.add_argument("--out", required=True)
    parser.add_argument("--yosys", default="yosys")
    args = parser.parse_args()

    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    result = out / "result"
    result.unlink(missing_ok=True)
    row = find_row(args.id)
    top = pathlib.Path(row["file"]).stem

    # The mutant as scripts/mutants.py applies it, under a name of its own
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].split("//")[0].strip() != row["old"]:
        result.write_text(f"FAIL line {row['line']} of {row['file']} no longer reads the row's text\n")
        return 1
    lines[number] = lines[number].replace(row["old"], row["new"], 1)
    mutant = out / f"{top}_mutant.v"
    mutant.write_text("".join(lines).replace(f"module {top} ", f"module {top}_mutant ", 1))

    # Submodules are read once, with the committed module, and shared. Both
    # copies are flattened and cleaned before matching, so logic whose outputs
    # go nowhere is gone from both.
    dirs = sorted({str(path.parent.relative_to(ROOT)) for path in ROOT.glob("rtl/*/*.v")})
    search = " ".join(f"-y {folder}" for folder in dirs if not folder.endswith("include"))
    script = "\n".join([
        f"read_slang --std 1364-2005 -I rtl/include {search} --top {top} {row['file']}",
        f"read_slang --std 1364-2005 -I rtl/include {search} --top {top}_mutant {mutant}",
        "hierarchy -check",
        "proc",
        "memory",
        f"flatten {top} {top}_mutant",
        "opt_clean",
        f"equiv_make {top} {top}_mutant equiv",
        "hierarchy -top equiv",
        "async2sync",
        "equiv_simple -seq 2",
        "equiv_induct -seq 2",
        "equiv_status -assert",
        "",
    ])
    ys = out / "equiv.ys"
    log = out / "equiv.log"
    ys.write_text(script)
    code = subprocess.run([args.yosys, "-q", "-l", str(log), str(ys)], cwd=ROOT,
                          stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT).returncode
    if code != 0 or "Equivalence successfully proven!" not in log.read_text(errors="replace"):
        result.write_text(f"FAIL mutant {args.id} not proven equivalent, see {log}\n")
        print(f"FAIL mutant {args.id} not proven equivalent, see {log}")
        return 1
    result.write_text(f"PASS mutant {args.id} equivalent\n")
    print(f"PASS mutant {args.id} equivalent")
    return 0


if __name__ == "__main__":
    sys.exit(main())
