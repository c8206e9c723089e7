#!/usr/bin/env python3
"""Build the top-level testbench, run end-to-end cases against the reference model, and report."""

import argparse
import fcntl
import fnmatch
import json
import os
import pathlib
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
CASE_DIR = ROOT / "dv" / "tests" / "cases"
SUITES = {
    "ci": ["top_directed.json", "top_safety.json", "top_perf_ci.json"],
    "full": ["top_directed.json", "top_safety.json", "top_perf_ci.json"],
    "directed": ["top_directed.json"],
    "safety": ["top_safety.json"],
    "inject": ["top_inject.json"],
    "perf": ["top_perf_ci.json"],
    "perf-full": ["top_perf_full.json"],
}
TB_FILES = ["dv/tb/tb_axi_mem.sv", "dv/tb/tb_fc_mon.sv", "dv/tb/tb_rzf_top.sv"]
TB_TOP = "tb_rzf_top"
PROBE_FILES = ["dv/tb/tb_perf_probe.sv"]  # bound into rzf_top, so not in stub builds


def suite_files(suite):
    """A suite's case files: each named file, and beside it every file named <stem>_<part>.json."""
    files = []
    for name in SUITES[suite]:
        stem = name[: -len(".json")]
        files += [CASE_DIR / name] + sorted(CASE_DIR.glob(f"{stem}_*.json"))
    return files


def load_cases(suite):
    """The cases of a suite; the ci suite is the full suite's cases marked "ci"."""
    cases = []
    for path in suite_files(suite):
        with open(path) as handle:
            cases += json.load(handle)["cases"]
    if suite == "ci":
        cases = [case for case in cases if case.get("ci")]
    names = [case["name"] for case in cases]
    duplicates = {name for name in names if names.count(name) > 1}
    if duplicates:
        raise ValueError(f"duplicate case names: {sorted(duplicates)}")
    return cases


# ----------------------------------------------------------------------------
# Build


def rtl_arguments():
    """The design's file list, every RTL folder as a library and include path, and the bound checkers."""
    dirs = sorted({path.parent for path in (ROOT / "rtl").glob("*/*.v")} - {ROOT / "rtl" / "include"})
    arguments = ["-f", "rtl/rzf.f"] if (ROOT / "rtl" / "rzf.f").is_file() else []
    arguments += ["+incdir+rtl/include"] + [f"+incdir+{path.relative_to(ROOT)}" for path in dirs]
    for path in dirs:
        arguments += ["-y", str(path.relative_to(ROOT))]
    checkers = sorted(str(path.relative_to(ROOT)) for path in (ROOT / "dv" / "checkers").glob("*.sv"))
    return arguments, dirs, checkers


# The default build, which the coverage build replaces
COVERAGE_CONFIG = "full"

# Compile jobs of one testbench build (RZF_BUILD_JOBS overrides). The
# generated C++ is compiled file by file whatever the job count, so that no
# concatenated unit of tens of megabytes holds up the build on one core, and
# no function is left with tens of thousands of statements (the coverage
# build's point declarations), which GCC takes minutes over even at -O0. The
# model's fast-path files are compiled with -O1 instead of Verilator's -Os,
# which takes over ten times longer on the large evaluation functions.
BUILD_JOBS = 3
OUTPUT_GROUPS = 24
OUTPUT_SPLIT = 10000
OUTPUT_SPLIT_CFUNCS = 1000
OPT_FAST = "-O1"


def build_jobs():
    return int(os.environ.get("RZF_BUILD_JOBS") or BUILD_JOBS)


def compile_options():
    """Verilator options that shape the C++ of a testbench build, but not the model it simulates."""
    return ["--output-groups", str(OUTPUT_GROUPS), "--output-split", str(OUTPUT_SPLIT),
            "--output-split-cfuncs", str(OUTPUT_SPLIT_CFUNCS), "-MAKEFLAGS", f"OPT_FAST={OPT_FAST}"]


def build_is_fresh(binary, stamp, command, inputs):
    return (binary.is_file() and stamp.is_file() and stamp.read_text() == command
            and all(path.stat().st_mtime < binary.stat().st_mtime for path in inputs))


def earlier_failure(failed, command, inputs):
    """True when the last build with this command failed and no input has changed since, so that the
    cases of a broken build fail at once instead of each building again."""
    return (failed.is_file() and failed.read_text() == command
            and all(path.stat().st_mtime < failed.stat().st_mtime for path in inputs))


def build(config, build_dir, dut_files, verilator, log, coverage=False, retry_failed=True):
    """Compile the testbench for one configuration once; later calls reuse it. Returns the binary.
    Without retry_failed, a build that failed with the same command and inputs is not tried again."""
    import top_jobs

    flags = top_jobs.CONFIGS[config]
    coverage = coverage and config == COVERAGE_CONFIG and not dut_files
    out = build_dir / (config + ("-stub" if dut_files else "") + ("-cov" if coverage else ""))
    out.mkdir(parents=True, exist_ok=True)
    binary = out / "obj" / f"V{TB_TOP}"

    if dut_files:
        sources = [str(pathlib.Path(name).resolve()) for name in dut_files]
        arguments = ["+incdir+rtl/include"]
        inputs = [pathlib.Path(name) for name in sources]
    else:
        arguments, dirs, checkers = rtl_arguments()
        if not any((ROOT / "rtl").glob("*/rzf_top.v")):
            raise RuntimeError("no rtl/*/rzf_top.v to build against")
        sources = checkers
        inputs = [path for folder in dirs for path in folder.glob("*.v*")] + [ROOT / name for name in checkers]
        inputs += list((ROOT / "rtl" / "include").glob("*.vh")) + list((ROOT / "rtl").glob("*.f"))
    tb_files = TB_FILES + ([] if dut_files else PROBE_FILES)
    inputs += [ROOT / name for name in tb_files]

    if flags.get("flip"):
        arguments += ["+define+RZF_TB_FLIP", "+incdir+dv/tb"]
        inputs.append(ROOT / "dv" / "tb" / "tb_flip_list.svh")
    elif not dut_files:
        arguments += ["--hierarchical", "dv/tb/tb_hier.vlt"]
        inputs.append(ROOT / "dv" / "tb" / "tb_hier.vlt")
    command = [
        verilator, "--binary", "--timing", "--assert", "--x-initial", "unique", "--timescale", "1ns/1ps",
        "--Mdir", str(out / "obj"), "--top-module", TB_TOP,
        f"-GRZF_HAS_FP8={flags['fp8']}", f"-GRZF_HAS_BIAS={flags['bias']}",
        f"-GRZF_HAS_SAFETY={flags['safety']}",
    ] + compile_options() + (["--coverage-line"] if coverage else []) + arguments + sources + tb_files
    # The job count leaves the model as it is, so it is not part of the stamp
    key = " ".join(command)
    command[1:1] = ["--build-jobs", str(build_jobs())]

    with open(out / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp, failed = out / "command", out / "failed"
        if build_is_fresh(binary, stamp, key, inputs):
            return binary
        if not retry_failed and earlier_failure(failed, key, inputs):
            raise RuntimeError(f"testbench build for {config} failed, see {out / 'build.log'}")
        stamp.unlink(missing_ok=True)
        failed.unlink(missing_ok=True)
        start = time.monotonic()
        with open(out / "build.log", "w") as build_log:
            build_log.write("$ " + " ".join(shlex.quote(part) for part in command) + "\n")
            build_log.flush()
            code = subprocess.run(command, cwd=ROOT, stdout=build_log, stderr=subprocess.STDOUT).returncode
        if code != 0 or not binary.is_file():
            failed.write_text(key)
            raise RuntimeError(f"testbench build for {config} failed, see {out / 'build.log'}")
        stamp.write_text(key)
        log(f"built {config}{' (stub)' if dut_files else ''} in {time.monotonic() - start:.0f} s")
    return binary


# ----------------------------------------------------------------------------
# Runs


def flip_burst_window(case, kind):
    """The address window of one input tensor of the flip's job, for a flip that waits for a burst of
    that tensor (+flip_burst_lo, +flip_burst_hi); no line of another tensor may lie inside it."""
    import top_flows

    if kind == "descriptor":
        low = case.ring_base
        return {"flip_burst_lo": f"{low:x}", "flip_burst_hi": f"{low + (top_flows.DESC_BYTES << case.ring_log2):x}"}
    lines = top_flows.tensor_lines(case.jobs[case.safety.victim].desc)
    if not lines.get(kind):
        raise ValueError(f"the flip's job reads no {kind} lines")
    low, high = min(lines[kind]), max(lines[kind]) + top_flows.BEAT
    inside = [line for other, found in lines.items() if other != kind for line in found if low <= line < high]
    if inside:
        raise ValueError(f"a line of another tensor lies inside the {kind} window, at {inside[0]:x}")
    return {"flip_burst_lo": f"{low:x}", "flip_burst_hi": f"{high:x}"}


def run_case(entry, binary, work, args):
    import top_flows

    start = time.monotonic()
    case = top_flows.make_case(entry)
    case_dir = work / case.name
    case_dir.mkdir(parents=True, exist_ok=True)
    paths = {kind: case_dir / f"{kind}.txt" for kind in ("script", "image", "dump", "trace", "log")}
    top_flows.write_inputs(case, paths)
    model_seconds = time.monotonic() - start

    plusargs = dict(case.plusargs)
    if "flip_burst" in plusargs:
        plusargs.update(flip_burst_window(case, plusargs.pop("flip_burst")))
    if args.dut:
        # A stand-in top replays the model's writes, which exercises the checks end to end
        import rzf_model

        with open(case_dir / "stub_expect.txt", "w") as handle:
            for job in case.jobs:
                if job.expected is not None:
                    handle.write("J\n" + "\n".join(rzf_model.expected_lines(job.expected)) + "\n")
        plusargs["stub_expect"] = case_dir / "stub_expect.txt"
    if case.perf:
        plusargs.update({"ar_ready_pct": 100, "r_valid_pct": 100, "aw_ready_pct": 100, "w_ready_pct": 100,
                         "b_valid_pct": 100, "perf_probe": 1})
    command = [
        str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{case.seed % 1000000 + 1}",
        f"+script={paths['script']}", f"+mem_image={paths['image']}", f"+mem_dump={paths['dump']}",
        f"+mem_trace={paths['trace']}", f"+max_cycles={case.max_cycles}",
    ] + [f"+{key}={value}" for key, value in plusargs.items()]
    if binary.parent.parent.name.endswith("-cov"):
        command.append(f"+verilator+coverage+file+{case_dir / 'coverage.dat'}")
    (case_dir / "command").write_text(" ".join(command) + "\n")
    for stale in ("dump", "trace"):
        paths[stale].unlink(missing_ok=True)
    (case_dir / "coverage.dat").unlink(missing_ok=True)

    sim_start = time.monotonic()
    try:
        with open(paths["log"], "w") as log:
            proc = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                  timeout=args.timeout)
        code = proc.returncode
    except subprocess.TimeoutExpired:
        code = None
    sim_seconds = time.monotonic() - sim_start

    outcome = top_flows.check_case(case, paths, code)
    outcome.model_seconds = model_seconds
    outcome.sim_seconds = sim_seconds
    return case, outcome


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="*", help="case names or shell patterns (default: the whole suite)")
    parser.add_argument("--suite", default="ci", choices=sorted(SUITES))
    parser.add_argument("--list", action="store_true", help="print the case names of the suite and stop")
    parser.add_argument("--config", help="only the cases on this build configuration")
    parser.add_argument("--build-only", action="store_true",
                        help="build the configurations of the chosen cases and stop")
    parser.add_argument("--after-build", action="store_true",
                        help="do not build again a configuration whose build has just failed (make hook)")
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "toptb"))
    parser.add_argument("--dut", action="append", default=[], help="a file that stands in for rzf_top (stub runs)")
    parser.add_argument("--verilator", default=os.environ.get("VERILATOR", "verilator"))
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per simulation")
    parser.add_argument("--result", help="write PASS or FAIL with a reason to this file (make hook)")
    parser.add_argument("--coverage", action="store_true",
                        help="build the default configuration with line and branch coverage")
    args = parser.parse_args()

    entries = load_cases(args.suite)
    if args.config:
        entries = [entry for entry in entries if entry.get("config", "full") == args.config]
    if args.list:
        print(" ".join(entry["name"] for entry in entries))
        return 0

    if args.cases:
        chosen = [entry for entry in entries if any(fnmatch.fnmatchcase(entry["name"], pattern) for pattern in args.cases)]
        if not chosen:
            print(f"no case matches {' '.join(args.cases)}")
            print("0 passed, 1 failed")
            return 1
        entries = chosen

    sys.path.insert(0, str(ROOT / "dv" / "model"))
    sys.path.insert(0, str(ROOT / "dv" / "tests"))
    build_dir = pathlib.Path(args.build_dir).resolve()
    work = build_dir / "cases"

    coverage = args.coverage or os.environ.get("RZF_COVERAGE") == "1"
    if args.build_only:
        configs = sorted({entry.get("config", "full") for entry in entries})
        try:
            for config in configs:
                build(config, build_dir, args.dut, args.verilator, print, coverage=coverage)
        except RuntimeError as error:
            print(f"FAIL {error}")
            return 1
        print(f"built {' '.join(configs)}")
        return 0

    passed = failed = 0
    binaries = {}
    for entry in entries:
        config = entry.get("config", "full")
        name = entry["name"]
        try:
            if config not in binaries:
                try:
                    binaries[config] = build(config, build_dir, args.dut, args.verilator, print,
                                             coverage=coverage, retry_failed=not args.after_build)
                except RuntimeError as error:
                    binaries[config] = error
            if isinstance(binaries[config], Exception):
                raise binaries[config]
            case, outcome = run_case(entry, binaries[config], work, args)
        except Exception as error:  # a case that cannot run fails
            print(f"FAIL {name}: could not run: {type(error).__name__}: {error}", flush=True)
            failed += 1
            if args.result:
                pathlib.Path(args.result).write_text(f"FAIL could not run: {error}\n")
            continue
        line = outcome.summary_line(case)
        print(line, flush=True)
        for detail in outcome.details[:12]:
            print(f"    {detail}")
        for text in outcome.breakdown:
            print(f"    {text}")
        if outcome.passed:
            passed += 1
        else:
            failed += 1
        if args.result:
            reason = "" if outcome.passed else outcome.details[0] if outcome.details else "failed"
            pathlib.Path(args.result).write_text(("PASS " if outcome.passed else "FAIL ") + reason + "\n")

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
