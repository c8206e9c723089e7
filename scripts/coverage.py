#!/usr/bin/env python3
"""Line and branch coverage of rtl/ and the test plan's cover points, from a coverage test run."""

import argparse
import collections
import fnmatch
import json
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TARGET = 90.0
RECORD = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path, points):
    """Adds the rtl/ points of one coverage.dat to points: {(file, line, column, type, comment): [count, lines]}."""
    for raw in path.read_text(errors="replace").splitlines():
        if not raw.startswith("C "):
            continue
        match = RECORD.match(raw)
        if not match:
            raise ValueError(f"{path}: unparsed line: {raw[:80]}")
        fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if "\x02" in part)
        name = fields.get("f", "")
        if not name.startswith("rtl/"):
            continue
        key = (name, int(fields["l"]), int(fields.get("n", 0)), fields.get("t", ""), fields.get("o", ""))
        entry = points.setdefault(key, [0, set()])
        entry[0] += int(match.group(2))
        for span in fields.get("S", fields["l"]).split(","):
            first, _, last = span.partition("-")
            entry[1].update(range(int(first), int(last or first) + 1))


def known_failures(path):
    """Names listed in the known-failures file, one 'name: reason' per line."""
    names = set()
    for raw in path.read_text().splitlines():
        if raw.strip() and not raw.startswith("#") and ":" in raw:
            names.add(raw.split(":", 1)[0].strip())
    return names


def read_exclusions(path):
    """Returns [(file pattern, first line, last line, reason)]; a bare file pattern excludes the whole file."""
    rules = []
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = re.match(r"^(\S+?)(?::(\d+)(?:-(\d+))?)?\s+(\S.*)$", line)
        if not match:
            raise ValueError(f"{path} line {number} has no reason: {line}")
        first = int(match.group(2)) if match.group(2) else 0
        last = int(match.group(3) or match.group(2) or 0) if match.group(2) else 1 << 30
        rules.append((match.group(1), first, last, match.group(4)))
    return rules


def excluded(rules, name, line):
    return any(fnmatch.fnmatch(name, pattern) and first <= line <= last for pattern, first, last, _ in rules)


# ----------------------------------------------------------------------------
# Cover points of the test plan, read from the cases that ran on the coverage
# build and passed


def case_specs(build, plan=False):
    """Yields (case name, case entry, [job specs]) for every passed default-build case with coverage data,
    or with plan for every default-build case of the CI set."""
    sys.path.insert(0, str(ROOT / "dv" / "tests"))
    sys.path.insert(0, str(ROOT / "dv" / "model"))
    import top_jobs

    for path in sorted((ROOT / "dv" / "tests" / "cases").glob("top_*.json")):
        for entry in json.loads(path.read_text())["cases"]:
            name = entry["name"]
            if plan:
                if entry.get("config", "full") != "full" or not entry.get("ci"):
                    continue
            elif not (build / "toptb" / "cases" / name / "coverage.dat").is_file():
                continue
            if not plan:
                result = build / "unit" / f"top_{name}" / "result"
                if not result.is_file() or not result.read_text().startswith("PASS"):
                    continue
            specs = []
            for values in entry.get("jobs", []):
                fields = {key: value for key, value in values.items() if key not in ("role", "random")}
                spec = top_jobs.random_spec(values["random"], "full") if "random" in values else top_jobs.JobSpec()
                for key, value in fields.items():
                    setattr(spec, key, value)
                specs.append(spec)
            yield name, entry, specs


def job_points(spec):
    points = {f"d={spec.d}", f"G={spec.group}", f"causal={int(bool(spec.causal))}", f"bias={spec.bias}",
              f"out_fp32={int(bool(spec.out_fp32))}", f"lse={int(bool(spec.lse))}", f"layout={spec.layout}"}
    points.add("tail_q" if spec.len_q % 16 else "no_tail_q")
    points.add("tail_k" if spec.len_k % 16 else "no_tail_k")
    for tensor in ("q", "k", "v"):
        points.add(f"{tensor}_e4m3={int(bool(getattr(spec, tensor + '_e4m3')))}")
    return points


def safety_points(name, entry):
    safety = entry.get("safety", {})
    points = {f"class={event}" for event in safety.get("events", {})}
    cause = safety.get("cause")
    if isinstance(cause, dict) and "class" in cause:
        points.add(f"class={cause['class']}")
    if safety.get("refetched"):
        points.add("refetch")
    points.add(f"case={name}")
    return points


def read_cover_points(path):
    """Returns [(point, pattern, note)]; a note marks a point as known not to be hit."""
    wanted = []
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 2:
            raise ValueError(f"{path} line {number}: expected a point and a pattern: {line}")
        note = parts[2] if len(parts) > 2 else ""
        wanted.append((parts[0], parts[1], note))
    return wanted


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build"))
    parser.add_argument("--exclusions", default=str(ROOT / "dv" / "coverage" / "exclusions.txt"))
    parser.add_argument("--cover-points", default=str(ROOT / "dv" / "coverage" / "cover_points.txt"))
    parser.add_argument("--report", help="report file (default BUILD/coverage/report.txt)")
    parser.add_argument("--plan", action="store_true",
                        help="only list the cover points that no default-build case of the CI set aims at")
    args = parser.parse_args()
    if args.plan:
        seen = collections.Counter()
        for name, entry, specs in case_specs(None, plan=True):
            seen.update(safety_points(name, entry).union(*[job_points(spec) for spec in specs]))
        for point, pattern, note in read_cover_points(pathlib.Path(args.cover_points)):
            if not any(fnmatch.fnmatchcase(key, pattern) for key in seen):
                print(f"{point} ({pattern}) has no case{': ' + note if note else ''}")
        return 0
    build = pathlib.Path(args.build).resolve()
    report_path = pathlib.Path(args.report) if args.report else build / "coverage" / "report.txt"
    report_path.parent.mkdir(parents=True, exist_ok=True)
    failures = []

    unit_files = sorted((build / "unit").glob("*/coverage.dat"))
    top_files = sorted((build / "toptb" / "cases").glob("*/coverage.dat"))
    if not unit_files:
        failures.append("no unit test wrote coverage data (run make test COVERAGE=1 first)")
    if not top_files:
        failures.append("no top-level case wrote coverage data (run make test COVERAGE=1 first)")

    points = {}
    for path in unit_files + top_files:
        read_points(path, points)
    rules = read_exclusions(pathlib.Path(args.exclusions))

    # Lines: a line is hit when any point that spans it was hit
    line_hits = collections.defaultdict(int)
    for (name, line, _, _, _), (count, lines) in points.items():
        for number in lines:
            if not excluded(rules, name, number):
                line_hits[(name, number)] = max(line_hits[(name, number)], count)
    branches = {key: count for key, (count, _) in points.items()
                if key[3] == "branch" and not excluded(rules, key[0], key[1])}
    lines_hit = sum(1 for count in line_hits.values() if count)
    branches_hit = sum(1 for count in branches.values() if count)
    line_pct = 100.0 * lines_hit / len(line_hits) if line_hits else 0.0
    branch_pct = 100.0 * branches_hit / len(branches) if branches else 0.0
    rtl_files = {str(path.relative_to(ROOT)) for path in (ROOT / "rtl").glob("*/*.v")}
    unseen = sorted(name for name in rtl_files
                    if name not in {key[0] for key in points} and not excluded(rules, name, 1))

    # Cover points
    wanted = read_cover_points(pathlib.Path(args.cover_points))
    seen = collections.Counter()
    cases = 0
    if top_files:
        for name, entry, specs in case_specs(build):
            cases += 1
            found = safety_points(name, entry)
            for spec in specs:
                found |= job_points(spec)
            seen.update(found)
    missed_points = []
    for point, pattern, note in wanted:
        hits = sum(count for key, count in seen.items() if fnmatch.fnmatchcase(key, pattern))
        if not hits:
            missed_points.append((point, pattern, note))

    with open(report_path, "w") as report:
        report.write(f"coverage data: {len(unit_files)} unit tests, {len(top_files)} top-level cases\n")
        report.write(f"lines of rtl/: {lines_hit} of {len(line_hits)} hit, {line_pct:.1f}%\n")
        report.write(f"branches of rtl/: {branches_hit} of {len(branches)} hit, {branch_pct:.1f}%\n")
        report.write(f"cover points: {len(wanted) - len(missed_points)} of {len(wanted)} hit "
                     f"in {cases} passed cases\n\n")
        for pattern, first, last, reason in rules:
            where = pattern if last == 1 << 30 else f"{pattern}:{first}-{last}"
            report.write(f"excluded: {where}: {reason}\n")
        report.write("\nper file (lines hit/total, branches hit/total)\n")
        per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
        for (name, _), count in line_hits.items():
            per_file[name][0] += bool(count)
            per_file[name][1] += 1
        for key, count in branches.items():
            per_file[key[0]][2] += bool(count)
            per_file[key[0]][3] += 1
        for name in sorted(per_file):
            hit, total, bhit, btotal = per_file[name]
            report.write(f"  {name}: {hit}/{total} {bhit}/{btotal}\n")
        for name in unseen:
            report.write(f"  {name}: no coverage point reached by any test\n")
        report.write("\nlines not hit\n")
        for (name, number), count in sorted(line_hits.items()):
            if not count:
                report.write(f"  {name}:{number}\n")
        report.write("\nbranches not hit\n")
        for (name, line, column, _, comment), count in sorted(branches.items()):
            if not count:
                report.write(f"  {name}:{line}:{column} {comment}\n")
        report.write("\ncover points not hit\n")
        for point, pattern, note in missed_points:
            report.write(f"  {point} ({pattern}){': ' + note if note else ''}\n")

    print(f"coverage: {len(unit_files)} unit tests and {len(top_files)} top-level cases with data")
    print(f"coverage: lines {lines_hit}/{len(line_hits)} = {line_pct:.1f}%, "
          f"branches {branches_hit}/{len(branches)} = {branch_pct:.1f}% (target {TARGET:.0f}% each)")
    for point, pattern, note in missed_points:
        print(f"coverage: cover point not hit: {point}{' (listed: ' + note + ')' if note else ''}")
    print(f"coverage: report in {report_path}")
    # A missed figure listed in the known failures is printed as missed and
    # does not fail the target; missing data always does
    listed = known_failures(ROOT / "dv" / "known_failures.txt")
    for name, kind, pct in (("coverage_lines", "line", line_pct), ("coverage_branches", "branch", branch_pct)):
        if pct >= TARGET:
            continue
        message = f"{kind} coverage {pct:.1f}% is under {TARGET:.0f}%"
        if name in listed:
            print(f"coverage MISSED: {message} (listed as {name} in dv/known_failures.txt)")
        else:
            failures.append(message)
    unlisted = [point for point, _, note in missed_points if not note]
    if unlisted:
        failures.append(f"cover points not hit and not listed: {' '.join(unlisted)}")
    for failure in failures:
        print(f"coverage FAILED: {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
