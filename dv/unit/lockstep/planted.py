#!/usr/bin/env python3
"""Comparator self-test against deliberate test bugs: each bug of the table is
applied to a copy of rzf_ls_cmp.v in the build folder, the lockstep testbench
is built on that copy and run with +planted, and every comparator width of the
design must report the failure of its walk."""
import argparse
import pathlib
import subprocess
import sys

# Deliberate test bugs, never part of the product: name, what it models, the
# line of rzf_ls_cmp.v it replaces and the replacement
BUGS = [
    ("xor_stuck",
     "XOR of the middle bit stuck at 0",
     "  wire [WIDTH-1:0] cmp_diff = cmp_main_flipped ^ cmp_shadow;",
     "  wire [WIDTH-1:0] cmp_diff = (cmp_main_flipped ^ cmp_shadow) & ~({{(WIDTH - 1) {1'b0}}, 1'b1} << (WIDTH / 2));"),
    ("xor_stuck_last",
     "XOR of the last bit, in the last group, stuck at 0",
     "  wire [WIDTH-1:0] cmp_diff = cmp_main_flipped ^ cmp_shadow;",
     "  wire [WIDTH-1:0] cmp_diff = (cmp_main_flipped ^ cmp_shadow) & ~({{(WIDTH - 1) {1'b0}}, 1'b1} << (WIDTH - 1));"),
    ("group_or_stuck",
     "OR node over members 32 to 63 of the first group stuck at 0",
     "          cmp_group_next[group] = cmp_group_next[group] | cmp_diff[FANIN*group+member];",
     "          if (group != 0 || member < 32) cmp_group_next[group] = cmp_group_next[group] | cmp_diff[FANIN*group+member];"),
    ("group_out_stuck",
     "first-level OR of the last group stuck at 0",
     "      cmp_group_next[group] = cmp_group_next[group] & cmp_enable;",
     "      cmp_group_next[group] = cmp_group_next[group] & cmp_enable & (group != GROUPS - 1);"),
    ("final_or_input_stuck",
     "second-level OR input of the last group stuck at 0",
     "      ls_mismatch <= (|cmp_group_s1) | st_force_q;",
     "      ls_mismatch <= (|(cmp_group_s1 & ~({{(GROUPS - 1) {1'b0}}, 1'b1} << (GROUPS - 1)))) | st_force_q;"),
]

# The bound checker is left out, because it would flag the planted bug
# itself; the walk's report is what this run checks.
FILES = ["rtl/lockstep/rzf_ls_delay.v", None,
         "dv/unit/lockstep/tb_lockstep.sv"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--verilator", default="verilator")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    source = pathlib.Path("rtl/lockstep/rzf_ls_cmp.v").read_text()
    failed = []
    for name, what, old, new in BUGS:
        if source.count(old) != 1:
            failed.append(f"{name}: the line to replace is not in rzf_ls_cmp.v once")
            continue
        copy_dir = out / name
        copy_dir.mkdir(parents=True, exist_ok=True)
        (copy_dir / "rzf_ls_cmp.v").write_text(source.replace(old, new))
        files = [f if f else str(copy_dir / "rzf_ls_cmp.v") for f in FILES]
        command = [sys.executable, "scripts/run_tests.py", "unit", "--name", f"lockstep_planted_{name}",
                   "--top", "tb_lockstep", "--out", str(copy_dir), "--verilator", args.verilator,
                   "--extra", "+incdir+rtl/include -CFLAGS -O0", "--plusargs", "+planted", "--files"] + files
        result = subprocess.run(command, check=False)
        if result.returncode != 0 or not (copy_dir / "result").read_text().startswith("PASS"):
            failed.append(f"{name} ({what}): not reported, see {copy_dir / 'run.log'}")
    result_file = out / "result"
    if failed:
        result_file.write_text("FAIL " + "; ".join(failed) + "\n")
        print("FAIL lockstep_planted: " + "; ".join(failed))
        return 1
    result_file.write_text("PASS\n")
    print(f"PASS lockstep_planted: {len(BUGS)} planted comparator bugs reported")
    return 0


if __name__ == "__main__":
    sys.exit(main())
