#!/usr/bin/env python3
"""Choose the CI set of top-level cases from a full coverage run and mark it in the case files."""

import argparse
import collections
import fnmatch
import json
import math
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "scripts"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))
sys.path.insert(0, str(ROOT / "dv" / "model"))

import coverage  # noqa: E402
import run_top  # noqa: E402

COVER_POINTS = coverage.read_cover_points(ROOT / "dv" / "coverage" / "cover_points.txt")
TIMES = re.compile(r"\bsim\s+([\d.]+) s\s+model\s+([\d.]+) s")
# Start-up of the driver and the simulator, on top of the times a case prints
CASE_OVERHEAD = 3.0
NOTE = ("The cases marked \"ci\": true form the CI set that make test runs. make ci-select "
        "(scripts/ci_select.py) writes the marks from the data of make test-full COVERAGE=1, "
        "and make test-full runs every case.")


# ----------------------------------------------------------------------------
# What a case must keep in the CI set


def injection_keys(entry):
    """One key per injection kind of a case: the injection register's target and unit, the
    testbench's force command and signal, a misdirected write, or a flip plusarg."""
    keys = set()
    for step in entry.get("safety", {}).get("inject", []):
        parts = []
        for field, value in step.items():
            if field.startswith("after") or field in ("delay", "mask"):
                continue
            if field == "tb":
                # The force command and the unit and copy of the flipped
                # signal (ls_flip seq_main_issue_tag: ls_flip seq_main)
                words = str(value).split()
                value = words[0] + (" " + "_".join(words[1].split("_")[:2]) if words[0] == "ls_flip" else "")
            parts.append(f"{field}={value}")
        keys.add("inject " + " ".join(parts))
    for field, value in entry.get("plusargs", {}).items():
        if not field.endswith(("_pct", "_delay", "_bit")):
            keys.add(f"plusarg {field}={value}")
    return keys


def rule_keys(name, entry, specs):
    """Features, safety mechanisms, error and reset paths that a case runs. The CI set keeps at
    least one case for each key; a lean-build key is kept on the lean build."""
    config = entry.get("config", "full")
    keys = {f"flow={entry.get('flow', 'job')}"}
    if config == run_top.COVERAGE_CONFIG:
        points = coverage.safety_points(name, entry).union(*[coverage.job_points(spec) for spec in specs])
        keys |= {f"cover point {point}" for point, pattern, _ in COVER_POINTS
                 if any(fnmatch.fnmatchcase(found, pattern) for found in points)}
    if "error" in entry:
        keys.add(f"error side={entry['error'].get('side')}")
    if "reset" in entry:
        keys.add(f"reset={entry['reset']}")
    for spec in specs:
        keys |= coverage.job_points(spec)
    for job in entry.get("jobs", []):
        if "data" in job:
            keys.add(f"data={job['data']}")
        for poke in job.get("pokes", []):
            if isinstance(poke[-1], str):
                keys.add(f"poke {poke[0]}={poke[-1]}")
    safety = entry.get("safety", {})
    if safety:
        keys |= {point for point in coverage.safety_points(name, entry) if not point.startswith("case=")}
        keys |= injection_keys(entry)
        for field in ("ecc_addr", "watchdog", "selftest", "corrected", "flip"):
            if field in safety:
                keys.add(f"safety {field}")
        for landing in safety.get("landing", []):
            keys.add(f"landing={landing}")
        if "status" in safety:
            keys.add(f"status={safety['status']}")
    if "selftest_reg" in entry:
        keys.add("selftest register")
    if "after_done" in entry:
        keys.add("after done")
    return {f"{config}: {key}" for key in keys}


def job_specs(entry, config):
    import top_jobs

    specs = []
    for values in entry.get("jobs", []):
        fields = {key: value for key, value in values.items() if key not in ("role", "random")}
        spec = top_jobs.random_spec(values["random"], config) if "random" in values else top_jobs.JobSpec()
        for key, value in fields.items():
            setattr(spec, key, value)
        specs.append(spec)
    return specs


# ----------------------------------------------------------------------------
# Coverage data


def hit_points(path, rules):
    """The lines and branches of rtl/ that one coverage file hit, and every one it holds."""
    points = {}
    coverage.read_points(path, points)
    hit, every = set(), set()
    for key, (count, lines) in points.items():
        name = key[0]
        found = {("line", name, number) for number in lines if not coverage.excluded(rules, name, number)}
        if key[3] == "branch" and not coverage.excluded(rules, name, key[1]):
            found.add(("branch",) + key)
        every |= found
        if count:
            hit |= found
    return hit, every


def figures(hit, every):
    result = []
    for kind in ("line", "branch"):
        total = sum(1 for point in every if point[0] == kind)
        done = sum(1 for point in hit if point[0] == kind)
        result.append((done, total, 100.0 * done / total if total else 0.0))
    return result


def case_cost(build, name):
    """Seconds of one case: simulation and model from its summary line, and the start-up."""
    log = build / "unit" / f"top_{name}" / "run.log"
    if not log.is_file():
        return None
    found = TIMES.search(log.read_text(errors="replace"))
    if not found:
        return None
    return float(found.group(1)) + float(found.group(2)) + CASE_OVERHEAD


def size_fit(samples):
    """A straight line from the size of a case's jobs to its seconds, by least squares."""
    if len(samples) < 2:
        return lambda size: math.inf
    count = len(samples)
    mean_size = sum(size for size, _ in samples) / count
    mean_cost = sum(cost for _, cost in samples) / count
    spread = sum((size - mean_size) ** 2 for size, _ in samples)
    slope = sum((size - mean_size) * (cost - mean_cost) for size, cost in samples) / spread if spread else 0.0
    slope = max(slope, 0.0)
    return lambda size: max(mean_cost + slope * (size - mean_size), CASE_OVERHEAD)


def passed(build, name):
    result = build / "unit" / name / "result"
    return result.is_file() and result.read_text().startswith("PASS")


# ----------------------------------------------------------------------------
# Selection


def greedy(candidates, need, costs, chosen):
    """Adds to chosen, one at a time, the case that brings the most of need per second, until no
    case brings any. need maps a case to its set of items."""
    covered = set().union(*(need.get(name, set()) for name in chosen))
    while True:
        best, best_score = None, 0.0
        for name in sorted(candidates):
            if name in chosen:
                continue
            gain = len(need.get(name, set()) - covered)
            if gain == 0:
                continue
            score = gain / costs[name]
            if score > best_score:
                best, best_score = name, score
        if best is None:
            return covered
        chosen.append(best)
        covered |= need[best]


def mark_file(path, names):
    """Sets "ci": true on the named cases of one case file and takes it off the others, leaving the
    rest of the text as it is."""
    text = path.read_text()
    for entry in json.loads(text)["cases"]:
        name = entry["name"]
        pattern = re.compile(r'"name": "' + re.escape(name) + r'"(, "ci": true)?(?=[,}\s])')
        if len(pattern.findall(text)) != 1:
            raise ValueError(f"{path.name}: case {name} is not named exactly once")
        text = pattern.sub(f'"name": "{name}"' + (', "ci": true' if name in names else ""), text)
    note = "  \"selection\": " + json.dumps(NOTE) + ",\n"
    if '"selection":' in text:
        text = re.sub(r'  "selection": .*\n', lambda _: note, text, count=1)
    else:
        text = text.replace("{\n", "{\n" + note, 1)
    json.loads(text)
    path.write_text(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build"))
    parser.add_argument("--units", nargs="*", default=[], help="the unit tests that run in CI")
    parser.add_argument("--dry-run", action="store_true", help="report the choice, write no case file")
    parser.add_argument("--partial", action="store_true",
                        help="choose from a run that has not ended: a case without a result gets a cost "
                             "from the size of its jobs and adds no line or branch")
    args = parser.parse_args()
    build = pathlib.Path(args.build).resolve()
    rules = coverage.read_exclusions(ROOT / "dv" / "coverage" / "exclusions.txt")
    problems, notes = [], []

    # Cases, their files, costs and rule keys
    files = collections.OrderedDict()
    for path in run_top.suite_files("full"):
        files[path] = [entry["name"] for entry in json.loads(path.read_text())["cases"]]
    entries = {entry["name"]: entry for entry in run_top.load_cases("full")}
    costs, keys, sizes = {}, {}, {}
    missing = []
    for name, entry in entries.items():
        config = entry.get("config", "full")
        specs = job_specs(entry, config)
        sizes[name] = sum(spec.len_q * spec.len_k * spec.d * spec.group * spec.kv_heads for spec in specs)
        keys[name] = rule_keys(name, entry, specs)
        cost = case_cost(build, name)
        if cost is None:
            missing.append(name)
            if not args.partial:
                problems.append(f"top_{name}: no summary line with its times in the run's log")
            continue
        costs[name] = cost
        # Only a passed case counts towards the cover points
        if not passed(build, f"top_{name}"):
            keys[name] = {key for key in keys[name] if "cover point" not in key}
    if missing:
        notes.append(f"{len(missing)} cases have no result; their costs come from the size of their jobs")
        estimate = size_fit([(sizes[name], costs[name]) for name in costs])
        for name in missing:
            costs[name] = estimate(sizes[name]) if args.partial else math.inf

    # The short throughput cases, then every feature, mechanism, error and
    # reset path and every cover point of the test plan at least once
    # (the cases of the short throughput file itself, which carry the
    # targets and the bias runs; the other sizes run in make test-full). A
    # case listed as a known failure proves nothing in CI and is left to
    # make test-full.
    short_perf = {name for path, names in files.items() if path.name == "top_perf_ci.json" for name in names}
    forced = [name for name in entries if entries[name].get("flow") == "perf" and name in short_perf]
    known = set()
    for line in (ROOT / "dv" / "known_failures.txt").read_text().splitlines():
        if line.strip() and not line.startswith("#") and line.startswith("top_"):
            known.add(line.split(":", 1)[0][len("top_"):])
    candidates = {name: entry for name, entry in entries.items() if name not in known or name in forced}
    chosen = list(forced)
    covered_keys = greedy(candidates, keys, costs, chosen)
    after_rules = len(chosen)

    # Lines and branches: the CI unit tests, then cases until none adds a point
    every = set()
    unit_hit = set()
    each_unit = {}
    for name in args.units:
        path = build / "unit" / name / "coverage.dat"
        if not passed(build, name) or not path.is_file():
            notes.append(f"{name} left no coverage data of a passed run")
            continue
        hit, seen = hit_points(path, rules)
        each_unit[name] = hit
        unit_hit |= hit
        every |= seen
    case_hit = {}
    for name in entries:
        path = build / "toptb" / "cases" / name / "coverage.dat"
        if entries[name].get("config", "full") != run_top.COVERAGE_CONFIG:
            continue
        if name in missing:
            continue
        if not passed(build, f"top_{name}"):
            notes.append(f"top_{name} did not pass, so its coverage is left out")
            continue
        if not path.is_file():
            problems.append(f"top_{name}: passed but left no coverage data")
            continue
        hit, seen = hit_points(path, rules)
        case_hit[name] = hit - unit_hit
        every |= seen
    need = dict(case_hit)
    start = set().union(*(case_hit.get(name, set()) for name in chosen))
    greedy([name for name in case_hit if math.isfinite(costs[name]) and name not in known], need, costs, chosen)

    # Report
    full_hit = unit_hit.union(*case_hit.values()) if case_hit else set(unit_hit)
    ci_hit = unit_hit.union(*(case_hit.get(name, set()) for name in chosen))
    all_keys = set().union(*keys.values())
    ci_seconds = sum(costs[name] for name in chosen)
    full_seconds = sum(costs.values())
    print(f"ci-select: {len(chosen)} of {len(entries)} cases: {len(forced)} throughput cases, "
          f"{after_rules - len(forced)} for the features, mechanisms, error and reset paths and the "
          f"cover points, {len(chosen) - after_rules} for lines and branches")
    print(f"ci-select: {len(covered_keys)} of {len(all_keys)} feature, mechanism and cover point keys "
          f"({len(start)} points from the cases kept for them)")
    print(f"ci-select: case seconds {ci_seconds:.0f} in CI, {full_seconds:.0f} in the full run")
    for label, hit in (("units alone", unit_hit), ("CI set", ci_hit), ("full run", full_hit)):
        (lines, line_total, line_pct), (branches, branch_total, branch_pct) = figures(hit, every)
        print(f"ci-select: {label}: lines {lines}/{line_total} = {line_pct:.1f}%, "
              f"branches {branches}/{branch_total} = {branch_pct:.1f}%")
    sources = collections.Counter()
    for hit in list(each_unit.values()) + [case_hit[name] for name in chosen if name in case_hit]:
        sources.update(hit)
    alone = [name for name, hit in sorted(each_unit.items()) if not any(sources[point] == 1 for point in hit)]
    print(f"ci-select: unit tests that hit no line or branch that the rest of the CI set misses: "
          f"{' '.join(alone) or 'none'}")
    for note in notes:
        print(f"ci-select: note: {note}")
    for problem in problems:
        print(f"ci-select: {problem}")
    if problems:
        print("ci-select FAILED: the coverage data is incomplete, so no case file was written")
        return 1
    if args.dry_run:
        for name in chosen:
            print(f"ci-select: {name} {costs[name]:.0f} s{' (estimated)' if name in missing else ''}")
        return 0
    for path in files:
        mark_file(path, set(chosen))
    print(f"ci-select: marked {len(chosen)} cases in {len(files)} case files")
    return 0


if __name__ == "__main__":
    sys.exit(main())
