#!/usr/bin/env python3
"""Draw one-line RTL mutants into the mutant table, and run them.

  mutants.py draw [--control N] [--data N] UNIT TEST GLOB [GLOB ...]
                    add UNIT's share of rows to the table
                    (GLOB:FIRST-LAST draws from those lines only)
  mutants.py run [--all] [--id ID ...] [--jobs N]   run the rows marked for CI (or all)
  mutants.py check [--renumber]   fail when a row's line no longer holds its old
                    text; --renumber moves such a row to the line that git
                    history carries its old line to

Lines are drawn with shuf from a fixed random source, by default one control
line and one datapath line per unit, and each line's fault is picked from
OPERATORS. A row is run by copying the tree, applying the fault and running
the row's unit test from the copy, which is removed afterwards. A failing test kills
the mutant; a build error, a wall-clock time-out or an error of the copy (a full disk, for
example) does not, and counts as a failed row.
"""

import argparse
import concurrent.futures
import difflib
import fnmatch
import hashlib
import pathlib
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "ci", "note"]
SEED = "ruzizi-fa-mutants"

# Fixed operator list: (pattern, replacement), tried in this order
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" >= ", " < "),
    (" > ", " <= "),
    (" < ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " ~^ "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("~", ""),
    ("!", ""),
]

SKIP = re.compile(r"^\s*(//|`|module\b|endmodule|localparam\b|parameter\b|input\b|output\b|"
                  r"inout\b|function\b|endfunction|task\b|endtask|end\b|begin\b|else\b|"
                  r"case\b|endcase|default\b|generate\b|endgenerate|genvar\b|initial\b|for\b)")
CONTROL = re.compile(r"(state|valid|ready|busy|done|idle|count|cnt|ptr|req|gnt|grant|full|"
                     r"empty|stall|release|commit|epoch|tag|abort|start|first|last|issue|"
                     r"pending|credit|enable|_en\b|error|err|rst_n)", re.IGNORECASE)


def read_table():
    if not TABLE.is_file():
        return []
    rows = []
    for line in TABLE.read_text().splitlines()[1:]:
        if line.strip():
            row = dict(zip(COLUMNS, line.split("\t")))
            row.setdefault("note", "")
            rows.append(row)
    return rows


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    lines = ["\t".join(COLUMNS)]
    lines += ["\t".join(row[column] for column in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(lines) + "\n")


def candidates(globs):
    ranges = []
    for pattern in globs:
        name, _, span = pattern.partition(":")
        first, _, last = span.partition("-")
        ranges.append((name, int(first) if first else 1, int(last) if last else 1 << 30))
    found = []
    for path in sorted(ROOT.glob("rtl/**/*.v")):
        relative = str(path.relative_to(ROOT))
        spans = [(first, last) for name, first, last in ranges if fnmatch.fnmatch(relative, name)]
        if not spans:
            continue
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if not any(first <= number <= last for first, last in spans):
                continue
            code = text.split("//")[0]
            if not code.strip() or SKIP.match(code):
                continue
            if any(locate(code, pattern) >= 0 for pattern, _ in OPERATORS):
                found.append((relative, number, code.rstrip()))
    return found


def shuffled(lines, salt):
    """Order lines with shuf, fed by a random source fixed by the seed and the unit."""
    with tempfile.NamedTemporaryFile() as source, tempfile.NamedTemporaryFile("w") as items:
        block = hashlib.sha256((SEED + salt).encode()).digest()
        for _ in range(4096):
            source.write(block)
            block = hashlib.sha256(block).digest()
        source.flush()
        items.write("\n".join(str(index) for index in range(len(lines))) + "\n")
        items.flush()
        order = subprocess.run(["shuf", f"--random-source={source.name}", items.name],
                               check=True, capture_output=True, text=True).stdout.split()
    return [lines[int(index)] for index in order]


def locate(code, pattern):
    """First place of the operator in the line. A "!" that starts "!=" is no
    logical not, and taking it away would leave an assignment in an expression."""
    index = code.find(pattern)
    while pattern == "!" and index >= 0 and code[index + 1:index + 2] == "=":
        index = code.find(pattern, index + 1)
    return index


def pick_operator(code, salt):
    usable = [(pattern, replacement) for pattern, replacement in OPERATORS if locate(code, pattern) >= 0]
    choice = int(hashlib.sha256((SEED + salt + code).encode()).hexdigest(), 16) % len(usable)
    return usable[choice]


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    lines = [line for line in candidates(args.globs) if (line[0], str(line[1])) not in taken]
    if not lines:
        print(f"no candidate lines for {args.unit}")
        return 1
    wanted = {"control": args.control, "data": args.data}
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for relative, number, code in shuffled(lines, args.unit):
        kind = "control" if CONTROL.search(code) else "data"
        if wanted[kind] == 0:
            continue
        pattern, replacement = pick_operator(code, args.unit)
        old = code.strip()
        index = locate(old, pattern)
        new = old[:index] + replacement + old[index + len(pattern):]
        rows.append({"id": str(next_id), "unit": args.unit, "file": relative, "line": str(number),
                     "kind": kind, "old": old, "new": new, "test": args.test, "ci": "no", "note": ""})
        print(f"{next_id}\t{args.unit}\t{relative}:{number}\t{kind}\t{old}  ->  {new}")
        next_id += 1
        wanted[kind] -= 1
        if not any(wanted.values()):
            break
    for kind, missing in wanted.items():
        if missing:
            print(f"{args.unit}: no {kind} line to draw")
    write_table(rows)
    return 0


def line_code(text):
    return text.split("//")[0].strip()


def git_lines(commit, relative):
    shown = subprocess.run(["git", "-C", str(ROOT), "show", f"{commit}:{relative}"],
                           capture_output=True, text=True, check=False)
    return shown.stdout.splitlines() if shown.returncode == 0 else []


def followed_line(row, lines):
    """Line of the working file that the row's line maps to, from the newest commit in
    which that line still held the old text; None when git cannot tell."""
    number = int(row["line"])
    log = subprocess.run(["git", "-C", str(ROOT), "log", "--format=%H", "--", row["file"]],
                         capture_output=True, text=True, check=False).stdout.split()
    for commit in log:
        before = git_lines(commit, row["file"])
        if number <= len(before) and line_code(before[number - 1]) == row["old"]:
            break
    else:
        return None
    matcher = difflib.SequenceMatcher(None, before, lines, autojunk=False)
    for tag, first, last, new_first, _ in matcher.get_opcodes():
        if tag == "equal" and first <= number - 1 < last:
            mapped = new_first + number - first
            return mapped if line_code(lines[mapped - 1]) == row["old"] else None
    return None


def check(args):
    rows = read_table()
    if not rows:
        print("the mutant table is empty")
        return 1
    failed = moved = 0
    for row in rows:
        path = ROOT / row["file"]
        if not path.is_file():
            print(f"row {row['id']}: {row['file']} is gone")
            failed += 1
            continue
        lines = path.read_text().splitlines()
        number = int(row["line"])
        if number <= len(lines) and line_code(lines[number - 1]) == row["old"]:
            if row["new"] == row["old"] or row["old"] not in lines[number - 1]:
                print(f"row {row['id']}: its new text changes nothing")
                failed += 1
            continue
        found = [index for index, text in enumerate(lines, start=1) if line_code(text) == row["old"]]
        where = (f"the text is now on line {found[0]}" if len(found) == 1 else
                 f"the text is on lines {', '.join(map(str, found))}" if found else "the text is gone")
        mapped = followed_line(row, lines)
        if mapped:
            where += f", and git history carries the line to {mapped}"
        print(f"row {row['id']}: {row['file']}:{row['line']} no longer holds its old text; {where}")
        if args.renumber and mapped:
            row["line"] = str(mapped)
            moved += 1
        else:
            failed += 1
    if moved:
        write_table(rows)
        print(f"{moved} rows renumbered; rerun them, because their surroundings changed")
    print(f"mutant lines: {len(rows) - failed - moved} hold their old text, {moved} renumbered, "
          f"{failed} do not")
    return 0 if failed == 0 else 1


def run_one(row, work):
    """Outcome of one row. The copy of the tree is removed once its result is read, so
    that a run of the whole table holds at most one copy per job on the disk."""
    tree = work / f"mutant{row['id']}"
    try:
        return mutant_outcome(row, tree)
    except OSError as error:
        return f"error ({error.__class__.__name__}: {error})"
    finally:
        shutil.rmtree(tree, ignore_errors=True)


def mutant_outcome(row, tree):
    shutil.rmtree(tree, ignore_errors=True)
    shutil.copytree(ROOT, tree, ignore=shutil.ignore_patterns(".git", "build", "__pycache__"))
    target = tree / row["file"]
    text = target.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    if number >= len(text) or line_code(text[number]) != row["old"]:
        return "line gone"
    text[number] = text[number].replace(row["old"], row["new"], 1)
    target.write_text("".join(text))
    command = ["make", "-C", str(tree), f"build/unit/{row['test']}/result"]
    subprocess.run(command, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL, check=False)
    result = tree / "build" / "unit" / row["test"] / "result"
    if not result.is_file():
        return "no result"
    status, _, reason = result.read_text().strip().partition(" ")
    if status == "PASS":
        return "survived"
    if reason.startswith("build"):
        return "build error"
    if reason.startswith("timed out"):
        return "timed out"
    return "killed" + (f" ({reason})" if reason else "")


def run(args):
    rows = read_table()
    if not rows:
        print("the mutant table is empty")
        return 1
    chosen = [row for row in rows
              if (args.id and row["id"] in args.id) or (not args.id and (args.all or row["ci"] == "yes"))]
    if not chosen:
        print("no mutant is marked for CI yet")
        print("0 passed, 0 failed")
        return 0
    work = ROOT / "build" / "mutants"
    work.mkdir(parents=True, exist_ok=True)
    killed = others = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: run_one(row, work), chosen))
    for row, outcome in zip(chosen, outcomes):
        print(f"mutant {row['id']} ({row['unit']}, {row['file']}:{row['line']}, {row['test']}): {outcome}",
              flush=True)
        if outcome.startswith("killed"):
            killed += 1
        else:
            others += 1
    print(f"mutants: {killed} passed, {others} failed")
    return 0 if others == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    verbs = parser.add_subparsers(dest="verb", required=True)
    drawing = verbs.add_parser("draw")
    drawing.add_argument("--control", type=int, default=1, help="control rows to draw")
    drawing.add_argument("--data", type=int, default=1, help="datapath rows to draw")
    drawing.add_argument("unit")
    drawing.add_argument("test")
    drawing.add_argument("globs", nargs="+")
    running = verbs.add_parser("run")
    running.add_argument("--all", action="store_true")
    running.add_argument("--id", action="append")
    running.add_argument("--jobs", type=int, default=4)
    checking = verbs.add_parser("check")
    checking.add_argument("--renumber", action="store_true")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "check": check}[args.verb](args)


if __name__ == "__main__":
    sys.exit(main())
