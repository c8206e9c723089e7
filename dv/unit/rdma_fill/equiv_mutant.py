#!/usr/bin/env python3
"""Prove with Yosys that a mutant row of the planner pair is equivalent to the committed RTL."""

import argparse
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "ci"]
TOP = "rzf_rdma_plan_pair"
SOURCES = [
    "rtl/rdma/rzf_rdma_plan.v",
    "rtl/rdma/rzf_rdma_mul.v",
    "rtl/lockstep/rzf_ls_delay.v",
    "rtl/lockstep/rzf_ls_cmp.v",
    "rtl/prim/rzf_reset_sync.v",
    "rtl/lockstep/rzf_rdma_plan_pair.v",
]


def find_row(row_id):
    for line in TABLE.read_text().splitlines()[1:]:
        row = dict(zip(COLUMNS, line.split("\t")))
        if row.get("id") == row_id:
            return row
    raise SystemExit(f"no row {row_id} in {TABLE}")


def mutant_copy(row, out):
    """The row's file with the fault applied and the top renamed, as scripts/mutants.py applies it."""
    if row["file"] != f"rtl/lockstep/{TOP}.v":
        raise SystemExit(f"row {row['id']} is in {row['file']}, not in {TOP}")
    lines = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(lines) or lines[number].split("//")[0].strip() != row["old"]:
        raise SystemExit(f"row {row['id']}: line {row['line']} no longer reads '{row['old']}'")
    lines[number] = lines[number].replace(row["old"], row["new"], 1)
    text = "".join(lines).replace(f"module {TOP} ", f"module {TOP}_mutant ", 1)
    path = out / f"{TOP}_mutant.v"
    path.write_text(text)
    return path


def script(mutant, blacklist, q_stream):
    # Both copies are flattened and cleaned before matching, so logic whose
    # outputs go nowhere is gone from both. The blacklist names the mutated
    # wire itself, which differs by construction.
    files = " ".join(SOURCES + [str(mutant)])
    return "\n".join([
        f"read_verilog -I rtl/include {files}",
        f"chparam -set Q_STREAM {q_stream} {TOP} {TOP}_mutant",
        "hierarchy -check",
        "proc",
        "memory",
        f"flatten {TOP} {TOP}_mutant",
        "opt_clean",
        f"equiv_make -blacklist {blacklist} {TOP} {TOP}_mutant equiv",
        "hierarchy -top equiv",
        "async2sync",
        "equiv_simple -seq 2",
        "equiv_induct -seq 2",
        "equiv_status -assert",
        "",
    ])


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--id", required=True, help="mutant row")
    parser.add_argument("--ignore", action="append", default=[], help="mutated wire, hierarchical name")
    parser.add_argument("--out", required=True)
    parser.add_argument("--yosys", default="yosys")
    args = parser.parse_args()

    out = pathlib.Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)
    result = out / "result"
    result.unlink(missing_ok=True)
    row = find_row(args.id)
    mutant = mutant_copy(row, out)
    blacklist = out / "blacklist.txt"
    blacklist.write_text("".join(name + "\n" for name in args.ignore))

    failures = []
    for q_stream in (0, 1):
        ys = out / f"equiv_q{q_stream}.ys"
        log = out / f"equiv_q{q_stream}.log"
        ys.write_text(script(mutant, blacklist, q_stream))
        code = subprocess.run([args.yosys, "-q", "-l", str(log), str(ys)], cwd=ROOT,
                              stdout=subprocess.DEVNULL, stderr=subprocess.STDOUT).returncode
        proved = code == 0 and "Equivalence successfully proven!" in log.read_text(errors="replace")
        print(f"mutant {args.id}, Q_STREAM={q_stream}: {'equivalent' if proved else 'not proven'}")
        if not proved:
            failures.append(f"Q_STREAM={q_stream} not proven, see {log}")

    if failures:
        result.write_text("FAIL " + "; ".join(failures) + "\n")
        print(f"FAIL mutant {args.id}: " + "; ".join(failures))
        return 1
    result.write_text(f"PASS mutant {args.id} equivalent for Q_STREAM 0 and 1\n")
    print(f"PASS mutant {args.id} equivalent for Q_STREAM 0 and 1")
    return 0


if __name__ == "__main__":
    sys.exit(main())
