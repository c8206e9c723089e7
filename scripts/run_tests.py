#!/usr/bin/env python3
"""Build and run one unit test, run the model tests, and sum up the results."""

import argparse
import os
import pathlib
import re
import shlex
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree

PASS_LINE = re.compile(r"^PASS\b")
FAIL_LINE = re.compile(r"^(FAIL\b|%Error|%Fatal|%Warning)")
MODEL_TEST_GLOBS = ("test_*.py", "*_test.py")


def write_result(out_dir, passed, reason):
    (out_dir / "result").write_text(("PASS" if passed else "FAIL") + " " + reason + "\n")


def run_logged(command, log_path, timeout):
    """Run a command with its output in a log. Returns the exit code, or None on a time-out."""
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            code = None
        # The whole group goes, so that no compiler or sub-make outlives its
        # step and keeps holding a jobserver slot
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
        process.wait()
        return code


def source_arguments(files):
    arguments = []
    for name in files:
        if not pathlib.Path(name).is_file():
            raise FileNotFoundError(name)
        arguments += ["-f", name] if name.endswith(".f") else [name]
    return arguments


def run_unit(args):
    out_dir = pathlib.Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    for stale in ("result", "build.log", "run.log", "coverage.dat"):
        (out_dir / stale).unlink(missing_ok=True)
    start = time.monotonic()

    def finish(passed, reason):
        write_result(out_dir, passed, reason)
        seconds = time.monotonic() - start
        print(f"{'PASS' if passed else 'FAIL'} {args.name} ({seconds:.0f} s){'' if passed else ': ' + reason}",
              flush=True)

    if not args.top:
        return finish(False, "no top module given in its test.mk")
    try:
        sources = source_arguments(args.files)
    except FileNotFoundError as missing:
        return finish(False, f"missing source {missing}")
    if not sources:
        return finish(False, "no source files given in its test.mk")

    # Build. Every generated file is compiled on its own instead of in one
    # concatenated file, so that a mutant's copy of the tree, which changes
    # one module, finds the other files in ccache. The fast-path files are
    # compiled at -O1, as in the top-level builds: against Verilator's -Os it
    # cut the spad_traffic build from 308 to 216 CPU seconds and its run from
    # 32 to 19.
    build = [args.verilator, "--binary", "--timing", "--assert", "--x-initial", "unique",
             "--build-jobs", "1", "--output-groups", "0", "--Mdir", str(out_dir / "obj"),
             "--top-module", args.top, "-MAKEFLAGS", "OPT_FAST=-O1"]
    if args.coverage:
        build.append("--coverage-line")
    build += sources + shlex.split(args.extra)
    code = run_logged(build, out_dir / "build.log", args.build_timeout)
    if code != 0:
        why = "timed out" if code is None else f"exited {code}"
        return finish(False, f"build {why}, see {out_dir / 'build.log'}")

    # Run
    binary = out_dir / "obj" / f"V{args.top}"
    run = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{args.seed}"]
    if args.coverage:
        run.append(f"+verilator+coverage+file+{out_dir / 'coverage.dat'}")
    run += shlex.split(args.plusargs)
    code = run_logged(run, out_dir / "run.log", args.timeout)
    lines = (out_dir / "run.log").read_text(errors="replace").splitlines()[1:]
    if code is None:
        return finish(False, f"timed out after {args.timeout} s, see {out_dir / 'run.log'}")
    if code != 0:
        return finish(False, f"exited {code}, see {out_dir / 'run.log'}")
    if any(FAIL_LINE.match(line) for line in lines):
        return finish(False, f"reported a failure, see {out_dir / 'run.log'}")
    if not any(PASS_LINE.match(line) for line in lines):
        return finish(False, f"no closing PASS line, see {out_dir / 'run.log'}")
    return finish(True, "")


def model_tests(directory):
    root = pathlib.Path(directory)
    if not root.is_dir():
        return []
    return sorted({path for pattern in MODEL_TEST_GLOBS for path in root.rglob(pattern)})


def run_pytest(args):
    out_dir = pathlib.Path(args.out)
    out_dir.mkdir(parents=True, exist_ok=True)
    for stale in ("result", "junit.xml", "pytest.log"):
        (out_dir / stale).unlink(missing_ok=True)
    if not model_tests(args.dir):
        write_result(out_dir, True, "none")
        return
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", args.dir,
               f"--junitxml={out_dir / 'junit.xml'}"]
    code = run_logged(command, out_dir / "pytest.log", args.timeout)
    if code is None:
        write_result(out_dir, False, f"pytest timed out, see {out_dir / 'pytest.log'}")
    elif code not in (0, 1):
        # 1 only means that some tests failed; they are counted from the report
        write_result(out_dir, False, f"pytest exited {code}, see {out_dir / 'pytest.log'}")
    elif not (out_dir / "junit.xml").is_file():
        write_result(out_dir, False, f"pytest wrote no report, see {out_dir / 'pytest.log'}")
    else:
        write_result(out_dir, True, "ran")
    print(f"pytest on {args.dir}: {'done' if code in (0, 1) else 'could not run'}", flush=True)


def read_known_failures(path):
    """Returns ({name: reason}, [problems])."""
    known = {}
    problems = []
    file = pathlib.Path(path)
    if not file.is_file():
        return known, problems
    for number, raw in enumerate(file.read_text().splitlines(), start=1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        match = re.match(r"^(\S+?):?\s+(\S.*)$", line)
        if not match:
            problems.append(f"{path} line {number} has no reason: {line}")
            continue
        known[match.group(1)] = match.group(2).strip()
    return known, problems


def pytest_outcomes(out_dir):
    """Returns ([(name, passed, detail)], problem or None)."""
    result_file = out_dir / "result"
    if not result_file.is_file():
        return [], "pytest result missing"
    status, _, reason = result_file.read_text().strip().partition(" ")
    if status != "PASS":
        return [], reason
    if reason == "none":
        return [], None
    try:
        tree = ElementTree.parse(out_dir / "junit.xml")
    except (ElementTree.ParseError, OSError) as error:
        return [], f"unreadable pytest report: {error}"
    outcomes = []
    for case in tree.iter("testcase"):
        path = case.get("classname", "").replace(".", "/")
        name = f"{path}.py::{case.get('name')}" if path else case.get("name", "?")
        bad = [child.tag for child in case if child.tag in ("failure", "error", "skipped")]
        # A skipped test did not run, so it does not pass
        outcomes.append((name, not bad, ", ".join(bad)))
    if not outcomes:
        return [], f"pytest ran no test, see {out_dir / 'pytest.log'}"
    return outcomes, None


def summary(args):
    build = pathlib.Path(args.build)
    known, problems = read_known_failures(args.known)
    outcomes = []

    for name in args.units:
        result_file = build / "unit" / name / "result"
        if not result_file.is_file():
            outcomes.append((name, False, "no result recorded"))
            continue
        status, _, reason = result_file.read_text().strip().partition(" ")
        outcomes.append((name, status == "PASS", reason))

    model_outcomes, model_problem = pytest_outcomes(build / "pytest")
    outcomes += model_outcomes
    if model_problem:
        problems.append(f"model tests: {model_problem}")

    passed = failed = 0
    known_lines = []
    for name, ok, reason in outcomes:
        entry = known.get(name) or next((why for key, why in known.items()
                                         if name.startswith(key + "::")), None)
        if entry is not None:
            known_lines.append(f"known issue: {name}: {entry}")
            if ok:
                print(f"note: {name} is listed as a known failure but passed")
            continue
        if ok:
            passed += 1
        else:
            failed += 1
            print(f"FAIL {name}: {reason}")

    for problem in problems:
        failed += 1
        print(f"FAIL {problem}")
    for line in known_lines:
        print(line)
    if passed + failed == 0:
        print("no test ran")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or passed == 0 else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    unit = commands.add_parser("unit", help="build and run one Verilator unit test")
    unit.add_argument("--name", required=True)
    unit.add_argument("--top", default="")
    unit.add_argument("--out", required=True)
    unit.add_argument("--seed", default="1")
    unit.add_argument("--timeout", type=int, default=300)
    unit.add_argument("--build-timeout", type=int, default=1200)
    unit.add_argument("--verilator", default="verilator")
    unit.add_argument("--files", nargs="*", default=[])
    unit.add_argument("--extra", default="", help="further Verilator arguments, one string")
    unit.add_argument("--plusargs", default="", help="run-time arguments, one string")
    unit.add_argument("--coverage", action="store_true", help="build with line and branch coverage")

    model = commands.add_parser("pytest", help="run the model tests if there are any")
    model.add_argument("--dir", required=True)
    model.add_argument("--out", required=True)
    model.add_argument("--timeout", type=int, default=1200)

    has_model = commands.add_parser("has-model-tests", help="exit 0 if the folder holds tests")
    has_model.add_argument("dir")

    total = commands.add_parser("summary", help="count results and print the closing line")
    total.add_argument("--build", required=True)
    total.add_argument("--known", required=True)
    total.add_argument("units", nargs="*")

    args = parser.parse_args()
    if args.command == "unit":
        # make test COVERAGE=1 passes the switch to every recipe, including a
        # test's own recipe, through the environment
        args.coverage = args.coverage or os.environ.get("RZF_COVERAGE") == "1"
        run_unit(args)
        return 0
    if args.command == "pytest":
        run_pytest(args)
        return 0
    if args.command == "has-model-tests":
        return 0 if model_tests(args.dir) else 1
    return summary(args)


if __name__ == "__main__":
    sys.exit(main())
