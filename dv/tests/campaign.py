#!/usr/bin/env python3
"""Fault-injection campaign at the top level: random flop flips and scratchpad flips, classified per run."""

import argparse
import concurrent.futures
import hashlib
import json
import os
import pathlib
import re
import shlex
import subprocess
import sys
import time

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import rzf_model as rm  # noqa: E402
import run_top  # noqa: E402
import top_flows as tf  # noqa: E402
import top_jobs as tj  # noqa: E402

CASE_FILE = ROOT / "dv" / "tests" / "cases" / "campaign_jobs.json"
FLIP_LIST_GENERATOR = ROOT / "dv" / "tb" / "gen_flip_list.py"
HIER_CONFIG = ROOT / "dv" / "tb" / "tb_hier.vlt"
CONFIG = "full_flip"

# Requirements, Safety targets
LOST_CYCLE_LIMIT = 1200
TILE_LIMIT = 2

# Registers the campaign programs beyond those of the host flows (Interface, Faults and safety)
WATCHDOG_LIMIT = 0x118
WATCHDOG_UNIT = 1024
INJ_TARGET_SPAD = 1
INJ_DELAY_MAX = 0xFFFF
INJ_ARM = 1

# Scratchpad regions and word layouts (Scratchpad, word address table)
REGION_Q, REGION_KV, REGION_O, REGION_RS = 0, 1, 2, 3
REGION_NAMES = {REGION_Q: "Q", REGION_KV: "K/V", REGION_O: "O", REGION_RS: "RS"}
BANK_WORD_BITS = 288
RS_WORD_BITS = 72
GROUP_BITS = 32
KV_SLOTS = 4
KV_V_FIRST = 128
KV_KSUM_FIRST, KV_KABS_FIRST, KV_VSUM_FIRST, KV_VABS_FIRST, KV_FLAG_WORD = 384, 400, 416, 418, 420
KV_VSUM_WORDS = 2
Q_BANKS = 4
Q_BUFFERS = 2
O_BANKS = 3
O_ECC_BANKS = 8
FP32_PER_WORD = 8
COLUMNS_PER_O_WORD = 4
ROWS = 16
CHUNK = 16
BLOCK_ROWS = 128

# Outcome classes; the last four fail the campaign. A draw not injected is replaced by a reserve draw.
MASKED, WITHIN_BOUND, RECOVERED, CORRECTED = "masked", "silent within bound", "recovered", "corrected"
FATAL, ERROR_STATUS, NOT_INJECTED = "fatal or uncorrectable", "other error status", "not injected"
SDC, CORRUPT_AFTER_EVENT = "silent corruption past the bound", "corrupt after event"
HANG, UNCLASSIFIED = "hang", "unclassified"
CLASSES = [MASKED, WITHIN_BOUND, CORRECTED, RECOVERED, FATAL, ERROR_STATUS, NOT_INJECTED, SDC, CORRUPT_AFTER_EVENT,
           HANG, UNCLASSIFIED]
FAILING = {SDC, CORRUPT_AFTER_EVENT, HANG, UNCLASSIFIED}
FATAL_STATUSES = {rm.ST_FATAL, rm.ST_UNCORRECTABLE}

# Hang limits: the design's job watchdog first, then the testbench's poll and cycle watchdog
CAMPAIGN_WATCHDOG_LIMIT = 8
HANG_FACTOR = 4
HANG_MARGIN = 20000

# A scratchpad injection lands on the next write of its word after the arm, which may never come;
# such an attempt is replaced by the next one drawn for the same region
SRAM_ATTEMPTS = 8

# Reserve draws per kind, taken in order for draws that could not be injected
FLOP_RESERVE_SHARE, FLOP_RESERVE_MIN = 50, 2
SRAM_RESERVE_SHARE, SRAM_RESERVE_MIN = 2, 4


def log(text):
    print(text, flush=True)


# ----------------------------------------------------------------------------
# Flop list and draws


def hier_modules():
    """Modules that the hierarchical build verilates on their own, from its configuration file."""
    modules = re.findall(r'^\s*hier_block\s+-module\s+"([^"]+)"', HIER_CONFIG.read_text(), re.MULTILINE)
    if not modules:
        raise ValueError(f"{HIER_CONFIG} names no hierarchical block")
    return modules


def flop_list(build_dir):
    """Every flop bit of the full build with its width (array elements one by one), and every instance with
    its module, regenerated when an RTL file or the generator is newer than the lists."""
    path, cells_path = build_dir / "all_flops.txt", build_dir / "all_cells.txt"
    sources = [file for file in (ROOT / "rtl").rglob("*") if file.suffix in (".v", ".vh", ".f")]
    sources += [FLIP_LIST_GENERATOR]
    stale = not path.is_file() or not cells_path.is_file()
    if stale or any(file.stat().st_mtime > min(path.stat().st_mtime, cells_path.stat().st_mtime) for file in sources):
        command = [sys.executable, str(FLIP_LIST_GENERATOR), "--all", str(path), "--cells", str(cells_path),
                   "--out", str(build_dir / "picks_unused.svh")]
        subprocess.run(command, cwd=ROOT, check=True, stdout=subprocess.DEVNULL)
    flops = []
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 2:
            raise ValueError(f"unparsed flop list line: {line}")
        flops.append((fields[0], int(fields[1])))
    if not flops:
        raise ValueError(f"{path} lists no flop")
    cells = {}
    for line in cells_path.read_text().splitlines():
        fields = line.split()
        if len(fields) != 2:
            raise ValueError(f"unparsed instance list line: {line}")
        cells[fields[0]] = fields[1].split("__")[0]
    return flops, cells


def instance_chain(name, cells):
    """Modules of the instances that hold a flop, outermost first."""
    parts = name.split(".")
    chain = []
    for end in range(1, len(parts)):
        module = cells.get(".".join(parts[:end]))
        if module is not None:
            chain.append(module)
    return chain


def hier_config(drawn, cells, path):
    """The hierarchical build's configuration for a draw: a block that holds a drawn flop is flattened, and
    its submodules that hold none become blocks of their own, so that a force reaches every drawn flop
    while the PEs that hold none stay verilated once."""
    on_path = set()
    for name, _ in drawn:
        on_path.update(instance_chain(name, cells))
    children = {}
    for where, module in cells.items():
        if "." in where:
            parent = cells.get(where.rsplit(".", 1)[0])
            if parent is not None:
                children.setdefault(parent, set()).add(module)
    # A submodule becomes a block only when every instance of it lies inside a block of the configuration,
    # so that the rest of the design is verilated as in the flattened build
    original = set(hier_modules())

    def inside_blocks(module):
        paths = [where for where, found in cells.items() if found == module]
        return all(any(cells.get(".".join(where.split(".")[:end])) in original
                       for end in range(1, where.count(".") + 1)) for where in paths)

    blocks, pending = set(), sorted(original)
    while pending:
        module = pending.pop()
        if module not in on_path:
            blocks.add(module)
        else:
            pending += sorted(child for child in children.get(module, set()) - blocks if inside_blocks(child))
    lines = ["`verilator_config",
             "// Generated by dv/tests/campaign.py from dv/tb/tb_hier.vlt and the drawn flops; do not edit"]
    lines += [f'hier_block -module "{module}"' for module in sorted(blocks)]
    text = "\n".join(lines) + "\n"
    if not path.is_file() or path.read_text() != text:
        path.write_text(text)
    return sorted(blocks), sorted(on_path & set(hier_modules()))


def draw_flops(flops, count, seed, reserve=False, taken=()):
    """Flop bits drawn uniformly over every stored bit of the design, without repeats, each with the
    fraction of the job after which it is flipped. The reserve comes from a stream of its own on the
    same seed and skips the bits of the main draw (taken)."""
    rng = np.random.default_rng([seed, 2 if reserve else 0])
    widths = np.array([width for _, width in flops], dtype=np.int64)
    ends = np.cumsum(widths)
    taken = {(draw["flop"], draw["bit"]) for draw in taken}
    picks = rng.choice(int(ends[-1]), size=min(count + len(taken), int(ends[-1])), replace=False)
    fractions = rng.random(len(picks))
    draws = []
    for bit_number, fraction in zip(picks, fractions):
        index = int(np.searchsorted(ends, bit_number, side="right"))
        first = int(ends[index] - widths[index])
        name, width = flops[index]
        if (name, int(bit_number) - first) in taken or len(draws) == count:
            continue
        draw = {"kind": "flop", "id": f"{'FR' if reserve else 'F'}{len(draws):04d}", "flop": name, "width": width,
                "bit": int(bit_number) - first, "fraction": float(fraction)}
        if reserve:
            draw["reserve"] = True
        draws.append(dict(draw, signature=signature(draw)))
    return draws


def reserve_count(count, share, least):
    return max(least, -(-count // share)) if count else 0


def job_words(desc):
    """Scratchpad words the job writes, per region, from the word layouts of the Architecture chapter.
    Query block b is taken to use Q buffer b mod 2, O bank and row-state copy b mod 3."""
    chunks = desc.d // CHUNK
    blocks = [min(BLOCK_ROWS, desc.len_q - start) for start in range(0, desc.len_q, BLOCK_ROWS)]
    words = {REGION_Q: set(), REGION_KV: set(), REGION_O: set(), REGION_RS: set()}
    for block, rows in enumerate(blocks):
        buffer, bank = block % Q_BUFFERS, block % O_BANKS
        for row in range(rows):
            for chunk in range(chunks):
                words[REGION_Q].add(buffer << 10 | (row + chunk) % Q_BANKS << 8 | 8 * (row // 4) + chunk)
        sub_blocks = -(-rows // ROWS)
        for sub_block in range(sub_blocks):
            for group in range(desc.d // COLUMNS_PER_O_WORD):
                for ecc_bank in range(O_ECC_BANKS):
                    words[REGION_O].add(bank << 11 | ecc_bank << 8 | 32 * sub_block + group)
        for row in range(sub_blocks * ROWS):
            for half in range(2):
                words[REGION_RS].add(bank << 8 | row << 1 | half)
    kv_words = [8 * key + chunk for key in range(ROWS) for chunk in range(chunks)]
    kv_words += [KV_V_FIRST + word for word in kv_words]
    kv_words += [first + word for first in (KV_KSUM_FIRST, KV_KABS_FIRST) for word in range(desc.d // FP32_PER_WORD)]
    kv_words += [first + word for first in (KV_VSUM_FIRST, KV_VABS_FIRST) for word in range(KV_VSUM_WORDS)]
    kv_words.append(KV_FLAG_WORD)
    tiles = -(-desc.len_k // ROWS)
    for slot in range(min(KV_SLOTS, tiles * len(blocks))):
        words[REGION_KV] |= {slot << 9 | word for word in kv_words}
    return {region: sorted(found) for region, found in words.items()}


def draw_srams(desc, count, seed, reserve=False):
    """Single-bit scratchpad flips: a region, then for each of its attempts a word that the job writes,
    one stored bit of it and the fraction of the job after which the injection is armed. The reserve
    comes from a stream of its own on the same seed."""
    rng = np.random.default_rng([seed, 3 if reserve else 1])
    words = job_words(desc)
    regions = [region for region in (REGION_Q, REGION_KV, REGION_O, REGION_RS) if words[region]]
    draws = []
    for number in range(count):
        region = regions[int(rng.integers(len(regions)))]
        attempts = []
        for _ in range(SRAM_ATTEMPTS):
            word = int(words[region][int(rng.integers(len(words[region])))])
            bit = int(rng.integers(RS_WORD_BITS if region == REGION_RS else BANK_WORD_BITS))
            attempts.append({"word": word, "group": bit // GROUP_BITS, "mask": 1 << bit % GROUP_BITS,
                             "fraction": float(rng.random())})
        draw = dict(attempts[0], kind="sram", id=f"{'SR' if reserve else 'S'}{number:04d}", region=region,
                    attempts=attempts)
        if reserve:
            draw["reserve"] = True
        draws.append(dict(draw, signature=signature(draw)))
    return draws


# ----------------------------------------------------------------------------
# Flip build


# Flops per sample and force process of the generated flip list
FLIP_PART = 32


def write_flip_list(flops, path):
    """The testbench's flip list for the drawn flops, in the format of the flip list generator."""
    lines = [
        "// Generated by dv/tests/campaign.py from the drawn flops; do not edit",
        f"localparam int FLIP_FLOPS = {len(flops)};",
        "",
        "function automatic string flip_name(int index);",
        "  case (index)",
    ]
    lines += [f'    {index}: return "{name}";' for index, (name, _) in enumerate(flops)]
    lines += ['    default: return "";', "  endcase", "endfunction", "",
              "function automatic int flip_width(int index);", "  case (index)"]
    lines += [f"    {index}: return {width};" for index, (_, width) in enumerate(flops)]
    lines += ["    default: return 0;", "  endcase", "endfunction", ""]
    lines += [f"localparam int FLIP_SAMPLE_BITS = {max(width for _, width in flops)};", "",
              "int flip_sample_index;", f"logic [FLIP_SAMPLE_BITS-1:0] flip_sample_value;",
              "event flip_sample_go;", "event flip_sample_done;"]
    for first in range(0, len(flops), FLIP_PART):
        lines += ["", "always begin", "  @(flip_sample_go);",
                  f"  if (flip_sample_index >= {first} && flip_sample_index < {first + FLIP_PART}) begin",
                  "    case (flip_sample_index)"]
        lines += [f"      {index}: flip_sample_value = FLIP_SAMPLE_BITS'(u_dut.{name});"
                  for index, (name, _) in enumerate(flops[first:first + FLIP_PART], start=first)]
        lines += ["      default: ;", "    endcase", "    -> flip_sample_done;", "  end", "end"]
    lines += ["", "task automatic flip_read(int index, int element, output logic [FLIP_SAMPLE_BITS-1:0] value);",
              "  if (index < 0 || index >= FLIP_FLOPS) fail($sformatf(\"no flop %0d in the flip list\", index));",
              "  flip_sample_index = index;", "  -> flip_sample_go;", "  @(flip_sample_done);",
              "  value = flip_sample_value;", "endtask", ""]
    lines += [f"logic [{width - 1}:0] flip_value_{index};" for index, (_, width) in enumerate(flops)]

    # The force and release of each part of FLIP_PART flops run in a process
    # of their own, woken by flip_force_go, and so does the sample. A task or
    # function with an arm for every flop
    # is inlined into the caller's coroutine, which GCC takes hours over with
    # a thousand flops or more, and a task that is not inlined cannot reach
    # the design's flops.
    lines += ["", "int flip_force_index;", "int flip_force_bit;", "event flip_force_go;", "event flip_force_done;"]
    for first in range(0, len(flops), FLIP_PART):
        lines += ["", "always begin", "  @(flip_force_go);",
                  f"  if (flip_force_index >= {first} && flip_force_index < {first + FLIP_PART}) begin",
                  "    case (flip_force_index)"]
        for index, (name, width) in enumerate(flops[first:first + FLIP_PART], start=first):
            target = f"u_dut.{name}"
            lines += [f"      {index}: begin",
                      f"        flip_value_{index} = {target} ^ ({width}'(1) << flip_force_bit);",
                      f"        force {target} = flip_value_{index};",
                      "        #(2 * HALF_PERIOD - 2 * DRIVE_SKEW);",
                      f"        release {target};",
                      "      end",
                      ]
        lines += ["      default: ;", "    endcase", "    -> flip_force_done;", "  end", "end"]
    lines += ["", "task automatic flip_force(int index, int bit_index);",
              "  if (index < 0 || index >= FLIP_FLOPS) fail($sformatf(\"no flop %0d in the flip list\", index));",
              "  flip_force_index = index;", "  flip_force_bit = bit_index;", "  -> flip_force_go;",
              "  @(flip_force_done);", "endtask", ""]
    text = "\n".join(lines) + "\n"
    if not path.is_file() or path.read_text() != text:
        path.write_text(text)


def build(build_dir, flops, verilator, cells=None):
    """The flip build of the full configuration, with the drawn flops as its flip list: flattened, or
    hierarchical as the CI build when cells is given, with the blocks that hold a drawn flop flattened.
    The bound checkers stay out: a flip legitimately breaks the invariants they assert."""
    hierarchical = cells is not None
    key = hashlib.sha1("\n".join(f"{name} {width}" for name, width in flops).encode()).hexdigest()[:12]
    out = build_dir / f"flip_{'hier_' if hierarchical else ''}{key}"
    out.mkdir(parents=True, exist_ok=True)
    write_flip_list(flops, out / "tb_flip_list.svh")
    config = out / "tb_hier.vlt"
    if hierarchical:
        blocks, flattened = hier_config(flops, cells, config)
        log(f"hierarchical blocks: {', '.join(blocks)}" + (f"; flattened for the draw: {', '.join(flattened)}"
                                                           if flattened else ""))
    arguments, dirs, _ = run_top.rtl_arguments()
    flags = tj.CONFIGS[CONFIG]
    command = [
        verilator, "--binary", "--timing", "--assert", "--x-initial", "unique", "--timescale", "1ns/1ps",
        "--Mdir", str(out / "obj"), "--top-module", run_top.TB_TOP,
        f"-GRZF_HAS_FP8={flags['fp8']}", f"-GRZF_HAS_BIAS={flags['bias']}", f"-GRZF_HAS_SAFETY={flags['safety']}",
        "+define+RZF_TB_FLIP", f"+incdir+{out}",
    ] + run_top.compile_options() + (["--hierarchical", str(config)] if hierarchical else []) + arguments \
        + run_top.TB_FILES
    key = " ".join(command)
    command[1:1] = ["--build-jobs", str(run_top.build_jobs())]
    inputs = [path for folder in dirs for path in folder.glob("*.v*")] + list((ROOT / "rtl" / "include").glob("*.vh"))
    inputs += list((ROOT / "rtl").glob("*.f"))
    inputs += [ROOT / name for name in run_top.TB_FILES] + [out / "tb_flip_list.svh"]
    if hierarchical:
        inputs.append(config)
    return compile_testbench(out, command, inputs, f"the {'hierarchical' if hierarchical else 'flattened'} flip "
                             f"testbench for {len(flops)} flops in {out} "
                             f"({'about 5' if hierarchical else 'about 15 to 30'} minutes)", key)


def compile_testbench(out, command, inputs, what, key=None):
    """Run a Verilator build into out/obj unless its binary is newer than every input and was made by the
    same command (key, the command without its job count when given). Returns the binary."""
    key = key if key is not None else " ".join(command)
    binary = out / "obj" / f"V{run_top.TB_TOP}"
    stamp = out / "command"
    if run_top.build_is_fresh(binary, stamp, key, inputs):
        return binary
    stamp.unlink(missing_ok=True)
    log(f"building {what}")
    start = time.monotonic()
    with open(out / "build.log", "w") as build_log:
        build_log.write("$ " + " ".join(shlex.quote(part) for part in command) + "\n")
        build_log.flush()
        code = subprocess.run(command, cwd=ROOT, stdout=build_log, stderr=subprocess.STDOUT).returncode
    if code != 0 or not binary.is_file():
        raise RuntimeError(f"flip testbench build failed, see {out / 'build.log'}")
    stamp.write_text(key)
    log(f"built in {time.monotonic() - start:.0f} s")
    return binary


def borrowed_build(folder, flop_draws):
    """The binary and flip list of an existing flattened flip build whose list holds every drawn flop:
    the folder itself, or the newest such flip_* folder in it. Its design files must be older than
    its binary; the testbench is taken as built."""
    candidates = [folder] if (folder / "tb_flip_list.svh").is_file() else sorted(
        (path for path in folder.glob("flip_*") if not path.name.startswith("flip_hier_")),
        key=lambda path: path.stat().st_mtime, reverse=True)
    wanted = {draw["flop"] for draw in flop_draws}
    sources = [file for file in (ROOT / "rtl").rglob("*") if file.suffix in (".v", ".vh", ".f")]
    for candidate in candidates:
        binary = candidate / "obj" / f"V{run_top.TB_TOP}"
        names = re.findall(r'^\s+\d+: return "([^"]+)";', (candidate / "tb_flip_list.svh").read_text(),
                           re.MULTILINE)
        widths = [int(value) for value in re.findall(r"^\s+\d+: return (\d+);",
                                                     (candidate / "tb_flip_list.svh").read_text(), re.MULTILINE)]
        if not binary.is_file() or not wanted <= set(names) or len(widths) != len(names):
            continue
        stale = [file for file in sources if file.stat().st_mtime > binary.stat().st_mtime]
        if stale:
            raise RuntimeError(f"the flip build in {candidate} is older than {stale[0].relative_to(ROOT)}")
        return binary, list(zip(names, widths))
    raise RuntimeError(f"no flip build in {folder} lists every drawn flop")


# ----------------------------------------------------------------------------
# Chosen flip cases on a hierarchical flip build


CASE_SUITES = ("inject", "safety")
PICK_LIST = ROOT / "dv" / "tb" / "tb_flip_list.svh"


def hier_pick_list(cells, path):
    """The testbench's flip list of chosen flops with every reference into a hierarchical block taken out:
    such a flop reads as 0 and its flip fails the run. Indices and labels stay as they are."""
    blocks = set(hier_modules())
    inside = {}

    def in_block(name):
        if name not in inside:
            inside[name] = bool(set(instance_chain(re.sub(r"(\[\d+\])+$", "", name), cells)) & blocks)
        return inside[name]

    lines, dropped = [], set()
    for line in PICK_LIST.read_text().splitlines():
        match = re.search(r"u_dut\.([\w\[\].]+)", line)
        if match is None or not in_block(match.group(1)):
            lines.append(line)
            continue
        dropped.add(match.group(1))
        indent = line[: len(line) - len(line.lstrip())]
        if "return FLIP_SAMPLE_BITS'" in line:
            lines.append(re.sub(r"FLIP_SAMPLE_BITS'\(u_dut\.[^;]*\);", "'0;", line))
        elif re.match(r"\s*flip_value_\d+ = ", line):
            lines.append(re.sub(r"= .*;", "= '0;", line))
        elif line.lstrip().startswith("force "):
            lines.append(f'{indent}fail("flop {match.group(1)} lies in a hierarchical block of this build");')
        elif line.lstrip().startswith("release "):
            lines.append(f"{indent};")
        else:
            raise ValueError(f"unparsed flip list line: {line}")
    text = "// Made by dv/tests/campaign.py from dv/tb/tb_flip_list.svh for a hierarchical build; do not edit\n"
    text += "\n".join(lines) + "\n"
    if not path.is_file() or path.read_text() != text:
        path.write_text(text)
    return sorted(dropped)


def case_build(build_dir, cells, verilator):
    """The full configuration with the flip injector, the bound checkers and the perf probe, built with the
    hierarchical blocks of the CI build of the testbench. The C++ is compiled without optimization to
    shorten the build, because a chosen case is one short job."""
    out = build_dir / "cases_hier"
    out.mkdir(parents=True, exist_ok=True)
    dropped = hier_pick_list(cells, out / "tb_flip_list.svh")
    if dropped:
        log(f"flops left out, inside hierarchical blocks: {', '.join(dropped)}")
    arguments, dirs, checkers = run_top.rtl_arguments()
    flags = tj.CONFIGS[CONFIG]
    tb_files = run_top.TB_FILES + run_top.PROBE_FILES
    command = [
        verilator, "--binary", "--timing", "--assert", "--x-initial", "unique", "--timescale", "1ns/1ps",
        "--build-jobs", str(run_top.build_jobs()), "--Mdir", str(out / "obj"), "--top-module", run_top.TB_TOP,
        f"-GRZF_HAS_FP8={flags['fp8']}", f"-GRZF_HAS_BIAS={flags['bias']}", f"-GRZF_HAS_SAFETY={flags['safety']}",
        "+define+RZF_TB_FLIP", f"+incdir+{out}", "--hierarchical", str(HIER_CONFIG),
        "-MAKEFLAGS", "OPT_FAST=-O0",
    ] + arguments + checkers + tb_files
    inputs = [path for folder in dirs for path in folder.glob("*.v*")] + list((ROOT / "rtl" / "include").glob("*.vh"))
    inputs += list((ROOT / "rtl").glob("*.f")) + [ROOT / name for name in checkers + tb_files]
    inputs += [out / "tb_flip_list.svh", HIER_CONFIG]
    return compile_testbench(out, command, inputs, f"the hierarchical flip testbench for the chosen flips in {out}")


def run_cases(arguments, build_dir):
    """Top-level cases of the inject and safety suites, chosen by name pattern, on the hierarchical flip
    build, checked as run_top.py checks them. Returns the exit code."""
    import fnmatch
    import types

    entries = [entry for suite in CASE_SUITES for entry in run_top.load_cases(suite)]
    chosen = [entry for entry in entries
              if any(fnmatch.fnmatchcase(entry["name"], pattern) for pattern in arguments.cases)]
    if not chosen:
        log(f"no case matches {' '.join(arguments.cases)}")
        log("0 passed, 1 failed")
        return 1
    try:
        _, cells = flop_list(build_dir)
        binary = case_build(build_dir, cells, arguments.verilator)
    except (RuntimeError, ValueError, OSError, subprocess.CalledProcessError) as error:
        log(f"cases could not run: {type(error).__name__}: {error}")
        log(f"0 passed, {len(chosen)} failed")
        return 1
    work = build_dir / "cases_hier" / "cases"
    options = types.SimpleNamespace(dut=[], timeout=900)
    passed = failed = 0

    def one(entry):
        try:
            return entry, run_top.run_case(entry, binary, work, options)
        except Exception as error:  # a case that cannot run fails
            return entry, error

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(arguments.jobs, 1)) as pool:
        for entry, result in pool.map(one, chosen):
            if isinstance(result, Exception):
                log(f"FAIL {entry['name']}: could not run: {type(result).__name__}: {result}")
                failed += 1
                continue
            case, outcome = result
            log(outcome.summary_line(case))
            for detail in outcome.details[:12]:
                log(f"    {detail}")
            passed += outcome.passed
            failed += not outcome.passed
    log(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 and passed > 0 else 1


# ----------------------------------------------------------------------------
# Jobs and scripts


def flow_campaign(case, entry):
    """One job on a one-job ring; the per-run script is made by run_script."""
    job = case.jobs[0]
    tf.place_descriptor(case, job, 0)
    tf.expect_jobs(case, [(job, 0)])
    case.max_cycles = tf.budget(case, [job])


tf.FLOWS["campaign"] = flow_campaign


def load_templates():
    with open(CASE_FILE) as handle:
        entries = {entry["name"]: entry for entry in json.load(handle)["cases"]}
    templates = {}
    for kind in ("flop", "sram"):
        entry = entries[f"campaign_{kind}"]
        case = tf.make_case(entry)
        if len(case.jobs) != 1:
            raise ValueError(f"{case.name}: a campaign case runs exactly one job")
        templates[kind] = case
    return templates


def run_script(case, poll_timeout, injection=None, faults=True, armed=True):
    script = tf.Script()
    tf.ring_setup(script, case)
    if faults:
        script.add("faults 1")
    script.write(WATCHDOG_LIMIT, CAMPAIGN_WATCHDOG_LIMIT)
    if injection is not None:
        script.write(tf.INJ_MASK, injection["mask"])
        script.write(tf.INJ_ADDR, injection["word"] | injection["region"] << 16 | injection["group"] << 24)
        control = tf.inj_ctrl(INJ_TARGET_SPAD, 0, injection["delay"])
        script.write(tf.INJ_CTRL, control if armed else control & ~INJ_ARM)
    script.add("doorbell 1")
    script.poll(tf.RING_HEAD, 0x1FFF, 1, poll_timeout)
    for addr in (tf.LAST_STATUS, tf.STATUS, tf.IRQ_STATUS, tf.JOBS_DONE):
        script.read(addr)
    tf.safety_reads(script)
    script.add("bus_idle")
    script.add("finish")
    return script.lines


# ----------------------------------------------------------------------------
# Runs


class Simulator:
    def __init__(self, binary, work, wall_timeout):
        self.binary = binary
        self.work = work
        self.wall_timeout = wall_timeout

    def run(self, case, name, lines, plusargs, max_cycles):
        folder = self.work / name
        folder.mkdir(parents=True, exist_ok=True)
        paths = {kind: folder / f"{kind}.txt" for kind in ("script", "dump", "trace", "log")}
        paths["image"] = self.work / f"{case.name}.image.txt"
        paths["script"].write_text(f"# {name}\n" + "\n".join(lines) + "\n")
        for stale in ("dump", "trace"):
            paths[stale].unlink(missing_ok=True)
        arguments = dict(tf_memory_plusargs())
        arguments.update(plusargs)
        command = [
            str(self.binary), "+verilator+rand+reset+2", f"+verilator+seed+{case.seed % 1000000 + 1}",
            f"+script={paths['script']}", f"+mem_image={paths['image']}", f"+mem_dump={paths['dump']}",
            f"+mem_trace={paths['trace']}", f"+max_cycles={max_cycles}",
        ] + [f"+{key}={value}" for key, value in arguments.items()]
        (folder / "command").write_text(" ".join(command) + "\n")
        start = time.monotonic()
        try:
            with open(paths["log"], "w") as handle:
                code = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                      timeout=self.wall_timeout).returncode
        except subprocess.TimeoutExpired:
            code = None
        seconds = time.monotonic() - start
        return tf.parse_run(paths, code), paths, seconds


def tf_memory_plusargs():
    # Memory without backpressure, so that a run and its fault-free run differ only by the fault
    return {"ar_ready_pct": 100, "r_valid_pct": 100, "aw_ready_pct": 100, "w_ready_pct": 100, "b_valid_pct": 100}


def element_at(job, addr):
    """Label, first byte and width of the output element or record word holding a byte."""
    desc = job.desc
    width = 4 if desc.out_fp32 else 2
    for head in range(desc.kv_heads * desc.group):
        offset = addr - (desc.o_base + head * desc.o_head_stride)
        if offset < 0:
            continue
        row, within = divmod(offset, desc.o_row_stride)
        if row < desc.len_q and within < desc.d * width:
            return f"O head {head} row {row} element {within // width}", addr - within % width, width
    if desc.lse:
        for head in range(desc.kv_heads * desc.group):
            offset = addr - (desc.lse_base + head * desc.lse_head_stride)
            if 0 <= offset < 4 * desc.len_q:
                return f"LSE head {head} row {offset // 4}", addr - offset % 4, 4
    record = job.expected.completion_addr
    if record <= addr < record + tf.BEAT:
        word = (addr - record) // 4
        name = tf.RECORD_NAMES[word] if word < len(tf.RECORD_NAMES) else f"word {word}"
        return f"completion {name}", record + 4 * word, 4
    return "outside every output", addr, 1


def value_hex(image, start, width):
    data = [image.get(start + byte) for byte in range(width)]
    if any(byte is None for byte in data):
        return "unwritten"
    return f"{int.from_bytes(bytes(data), 'little'):0{2 * width}x}"


def expected_bytes(job):
    """The model's final image of the job's outputs and completion record, with the record bytes that
    a fault may change legitimately (CYCLES, RECOVERIES and the recovery bits) as masks."""
    values, conflicts = rm.write_image(job.expected.writes)
    values = {addr: value for addr, value in values.items() if addr not in conflicts}
    masks = {}
    record = job.expected.completion_addr
    for offset, value in enumerate(job.expected.completion):
        values[record + offset] = value
    for word in (tf.CYCLES_WORD, rm.CPL_RECOVERIES_WORD):
        for byte in range(4):
            masks[record + 4 * word + byte] = 0
    masks[record + 1] = ~(tf.RECOVERY_BITS >> 8) & 0xFF
    return values, masks


def compare_outputs(job, run):
    """Addresses of every output and record byte that is wrong or missing, and of bytes written
    outside the job's outputs."""
    values, masks = expected_bytes(job)
    differ = []
    for addr in sorted(values):
        mask = masks.get(addr, 0xFF)
        got = run.image.get(addr)
        if got is None and mask or got is not None and (got ^ values[addr]) & mask:
            differ.append(addr)
    stray = sorted(addr for addr in run.image if addr not in job.possible)
    return differ, stray, values


def flip_cycle(run):
    if not run.flips:
        return None
    match = re.search(r"cycle=(\d+)", run.flips[0])
    return int(match.group(1)) if match else None


def classify(draw, case, run, baseline):
    """Class of one run and the facts behind it."""
    job = case.jobs[0]
    result = {"class": None, "events": [fault_class for _, fault_class in run.events], "lost": None,
              "tiles": None, "detail": ""}
    record = tf.read_record(job, run)
    status = record[0] & 0xFF if record is not None else None
    result["status"] = status
    if record is not None:
        result["lost"] = record[tf.CYCLES_WORD] - baseline["cycles"]
    result["flip_cycle"] = flip_cycle(run) if draw["kind"] == "flop" else None

    reads = tf.last_reads(run)
    hang_lines = [line for line in run.errors if "watchdog" in line or "timed out" in line]
    alarm_lines = [line for line in run.errors if "not complementary" in line or "after the fatal indication" in line]
    other_lines = [line for line in run.errors if line not in hang_lines and line not in alarm_lines]
    fatal = run.fatal_cycle is not None or rm.FC_FATAL in result["events"] or status in FATAL_STATUSES
    fatal = fatal or rm.FC_UNCORRECTABLE in result["events"] or bool(alarm_lines)

    unforced = [line for line in run.errors if "lies in a hierarchical block" in line]
    if draw["kind"] == "flop" and unforced:
        result["class"] = NOT_INJECTED
        result["detail"] = "the build cannot force the flop"
        return result
    if run.code is None or hang_lines or run.result is None and run.code == 0:
        result["class"] = HANG
        result["detail"] = hang_lines[0] if hang_lines else "no finish within the wall-clock limit"
        return result
    if run.result is None or other_lines and not fatal:
        result["class"] = UNCLASSIFIED
        result["detail"] = (other_lines or [f"simulation exited {run.code} without a result"])[0]
        return result
    if draw["kind"] == "flop" and result["flip_cycle"] is None:
        # The job and the script ended before the flip's cycle came, which a run ended early by a
        # fault cannot do because the flip is then already made
        if status == job.expected.status and not run.events and run.code == 0:
            result["class"] = NOT_INJECTED
            result["detail"] = "the job ended before the flip's cycle"
        else:
            result["class"] = UNCLASSIFIED
            result["detail"] = "the flip was never made"
        return result
    if fatal:
        result["class"] = FATAL
        result["detail"] = (f"status {status:02x}" if status is not None else "no record") + (
            f", fatal indication at cycle {run.fatal_cycle}" if run.fatal_cycle is not None else "") + (
            f", {alarm_lines[0]}" if alarm_lines else "")
        return result
    if status is not None and status != rm.ST_OK and status != job.expected.status:
        result["class"] = ERROR_STATUS
        result["detail"] = f"status {status:02x}, events {result['events']}"
        return result

    injected = draw["kind"] == "flop" or (tf.INJ_CTRL in reads and not reads[tf.INJ_CTRL] & INJ_ARM)
    differ, stray, expected_image = compare_outputs(job, run)
    if differ or stray:
        addr = differ[0] if differ else stray[0]
        label, start, width = element_at(job, addr)
        result["first_wrong"] = {"where": label, "addr": start, "got": value_hex(run.image, start, width),
                                 "expected": value_hex(expected_image, start, width)}
        result["detail"] = (f"{len(differ)} bytes differ, first {label} at {start:010x}: "
                            f"{result['first_wrong']['got']}, expected {result['first_wrong']['expected']}")
        if stray:
            result["detail"] += f"; {len(stray)} bytes written outside the outputs, first at {stray[0]:010x}"
        probe = tf.Outcome()
        tf.check_accuracy(case, job, run, probe)
        if probe.worst_ratio is not None:
            result["bound_ratio"] = probe.worst_ratio
            result["detail"] += f"; worst output {probe.worst_ratio:.3f} of the accuracy bound"
        if probe.lse_ratio is not None:
            result["lse_bound_ratio"] = probe.lse_ratio
            result["detail"] += f", worst LSE {probe.lse_ratio:.3f} of its bound"
        # O elements and LSE values have bounds (Numerics); a record byte, a missing or a stray byte, or
        # any byte of a job whose bounds cannot be measured is past them
        within = probe.worst_ratio is not None and probe.worst_ratio <= 1.0 and (
            probe.lse_ratio is None or probe.lse_ratio <= 1.0)
        bounded = (not stray and within and all(element_at(job, addr)[0].startswith(("O head", "LSE head"))
                                                and addr in run.image for addr in differ))
        if result["events"]:
            result["class"] = CORRUPT_AFTER_EVENT
        else:
            result["class"] = WITHIN_BOUND if bounded else SDC
        return result
    if not result["events"]:
        result["class"] = MASKED if injected else NOT_INJECTED
    elif all(fault_class == rm.FC_CORRECTED for fault_class in result["events"]):
        result["class"] = CORRECTED
    else:
        result["class"] = RECOVERED
    if result["events"] and result["lost"] is not None:
        span = result["lost"]
        first_event = run.events[0][0]
        if result["flip_cycle"] is not None:
            span += max(first_event - result["flip_cycle"], 0)
        result["tiles"] = span / baseline["tile_cycles"]
    return result


def baseline_run(simulator, case, kind):
    """The job without a fault on the same build: its CYCLES, its span from doorbell to record and the
    cycles per key tile."""
    job = case.jobs[0]
    # The scratchpad job's baseline writes the injection registers unarmed, so that its doorbell comes at
    # the same cycle as in an injected run; the job's CYCLES depend on it
    idle = {"mask": 0, "word": 0, "region": REGION_Q, "group": 0, "delay": 0} if kind == "sram" else None
    lines = run_script(case, case.max_cycles, injection=idle, faults=False, armed=False)
    run, paths, seconds = simulator.run(case, f"{case.name}.baseline", lines, {}, case.max_cycles + HANG_MARGIN)
    outcome = tf.Outcome()
    tf.check_exact(case, job, run, outcome)
    differ, stray, _ = compare_outputs(job, run)
    problems = list(run.errors) + outcome.details
    if run.result is None or "PASS" not in run.result or run.code != 0:
        problems.append(run.result or f"simulation exited {run.code}")
    if run.events or differ or stray:
        problems.append(f"{len(run.events)} fault-collector events, {len(differ)} differing bytes and "
                        f"{len(stray)} bytes outside the outputs")
    record = tf.read_record(job, run)
    record_aw = [cycle for cycle, _, addr, _, _, _ in run.aw if addr == job.expected.completion_addr]
    if problems or record is None or not record_aw or not run.doorbells:
        raise RuntimeError(f"fault-free run of {case.name} failed, see {paths['log']}: "
                           f"{problems[0] if problems else 'no record'}")
    desc = job.desc
    blocks = -(-desc.len_q // (BLOCK_ROWS // desc.group))
    tiles = desc.kv_heads * blocks * -(-desc.len_k // ROWS)
    return {"cycles": record[tf.CYCLES_WORD], "span": record_aw[-1] - run.doorbells[0], "total": run.cycles,
            "tile_cycles": record[tf.CYCLES_WORD] / tiles, "tiles": tiles, "seconds": seconds}


def run_one(simulator, draw, case, baseline, flip_index, name):
    poll_timeout = HANG_FACTOR * baseline["span"] + 2 * CAMPAIGN_WATCHDOG_LIMIT * WATCHDOG_UNIT
    max_cycles = baseline["total"] + poll_timeout + HANG_MARGIN
    delay = int(draw["fraction"] * baseline["span"])
    if draw["kind"] == "flop":
        draw["delay"] = delay
        plusargs = {"flip_index": flip_index, "flip_bit": draw["bit"], "flip_delay": delay}
        lines = run_script(case, poll_timeout)
    else:
        draw["delay"] = min(delay, INJ_DELAY_MAX)
        plusargs = {}
        lines = run_script(case, poll_timeout, injection=draw)
    try:
        run, paths, seconds = simulator.run(case, name, lines, plusargs, max_cycles)
        result = classify(draw, case, run, baseline)
    except (ValueError, IndexError, OSError) as error:
        result = {"class": UNCLASSIFIED, "events": [], "lost": None, "tiles": None,
                  "detail": f"could not parse the run: {type(error).__name__}: {error}"}
        seconds = 0.0
        paths = None
    result["seconds"] = seconds
    if paths is not None and result["class"] not in FAILING:
        for kind in ("dump", "trace"):
            paths[kind].unlink(missing_ok=True)
    return result


def run_draw(simulator, draw, case, baseline, flip_index):
    if draw["kind"] == "flop":
        return dict(run_one(simulator, draw, case, baseline, flip_index, draw["id"]), baseline_cycles=baseline["cycles"])
    seconds = 0.0
    for number, attempt in enumerate(draw["attempts"]):
        draw.update(attempt)
        result = run_one(simulator, draw, case, baseline, None, f"{draw['id']}.{number}")
        seconds += result["seconds"]
        if result["class"] != NOT_INJECTED:
            break
    result["attempts"] = number + 1
    result["seconds"] = seconds
    if result["class"] == NOT_INJECTED:
        result["detail"] = f"the word was not written after any of {len(draw['attempts'])} arm delays"
    result["baseline_cycles"] = baseline["cycles"]
    return result


def unit_of(draw):
    if draw["kind"] == "sram":
        return f"scratchpad {REGION_NAMES[draw['region']]}"
    return draw["flop"].split(".")[0] if "." in draw["flop"] else "rzf_top"


def where_of(draw):
    if draw["kind"] == "flop":
        return f"{draw['flop']}[{draw['bit']}]"
    return (f"{REGION_NAMES[draw['region']]} word {draw['word']:04x} group {draw['group']} "
            f"mask {draw['mask']:08x}")


def write_summary(path, arguments, templates, baselines, all_draws, all_results):
    pairs = [(draw, result) for draw, result in zip(all_draws, all_results) if result is not None]
    draws, results = [draw for draw, _ in pairs], [result for _, result in pairs]
    build = ("hierarchical build, the blocks holding a drawn flop flattened" if arguments.hierarchical
             else "flattened build")
    wanted = {"flop": arguments.flops, "sram": arguments.srams}
    injected = {kind: sum(1 for draw, result in pairs if draw["kind"] == kind and result["class"] != NOT_INJECTED)
                for kind in wanted}
    replaced = [(draw, result) for draw, result in pairs if result["class"] == NOT_INJECTED]
    complete = all(injected[kind] >= wanted[kind] for kind in wanted)
    lines = [f"Fault-injection campaign: seed {arguments.seed}, {arguments.flops} flop flips, "
             f"{arguments.srams} scratchpad flips, {build}",
             f"Injected: {injected['flop']} of {arguments.flops} flop flips and {injected['sram']} of "
             f"{arguments.srams} scratchpad flips in {len(pairs)} runs"
             + ("" if complete else " (incomplete, which fails the campaign)"),
             f"Draws replaced because they could not be injected: {len(replaced)}"]
    reasons = {}
    for draw, result in replaced:
        reasons[(draw["kind"], result["detail"])] = reasons.get((draw["kind"], result["detail"]), 0) + 1
    for (kind, reason), count in sorted(reasons.items()):
        lines.append(f"  {count} {kind}: {reason}")
    lines.append("")
    for kind, case in templates.items():
        spec = case.jobs[0].spec
        base = baselines.get(kind)
        if base is None:
            continue
        lines.append(f"{kind} job {case.jobs[0].name}: d {spec.d}, len_q {spec.len_q}, len_k {spec.len_k}; "
                     f"fault-free CYCLES {base['cycles']}, {base['tiles']} key tiles, "
                     f"{base['tile_cycles']:.0f} cycles per key tile")
    lines.append("")

    counts = {}
    for draw, result in zip(draws, results):
        unit = unit_of(draw)
        counts.setdefault(unit, {name: 0 for name in CLASSES})[result["class"]] += 1
    width = max([len(unit) for unit in counts] + [len("scratchpad flips")])
    header = f"{'unit':<{width}}  " + "  ".join(f"{name:>{max(len(name), 5)}}" for name in CLASSES)
    lines += ["Runs per class", header]
    for unit in sorted(counts):
        lines.append(f"{unit:<{width}}  " + "  ".join(f"{counts[unit][name]:>{max(len(name), 5)}}"
                                                       for name in CLASSES))
    for label, kind in (("flop flips", "flop"), ("scratchpad flips", "sram"), ("total", None)):
        row = {name: sum(1 for draw, result in zip(draws, results)
                         if result["class"] == name and kind in (None, draw["kind"])) for name in CLASSES}
        lines.append(f"{label:<{width}}  " + "  ".join(f"{row[name]:>{max(len(name), 5)}}" for name in CLASSES))
    lines.append("")

    detected = [(draw, result) for draw, result in zip(draws, results)
                if result["class"] in (RECOVERED, CORRECTED) and result["lost"] is not None]
    if detected:
        worst_draw, worst = max(detected, key=lambda pair: pair[1]["lost"])
        lines.append(f"Worst lost cycles: {worst['lost']} ({worst_draw['id']} {where_of(worst_draw)})")
        tiles = [(draw, result) for draw, result in detected if result["tiles"] is not None]
        if tiles:
            tile_draw, tile = max(tiles, key=lambda pair: pair[1]["tiles"])
            lines.append(f"Worst fault-to-recovery distance: {tile['tiles']:.2f} key tiles "
                         f"({tile_draw['id']} {where_of(tile_draw)})")
    else:
        lines.append("Worst lost cycles: no detected and recovered run")
    misses = [(draw, result) for draw, result in detected if result["lost"] > LOST_CYCLE_LIMIT]
    tile_misses = [(draw, result) for draw, result in detected
                   if result["tiles"] is not None and result["tiles"] > TILE_LIMIT]
    lines.append(f"Recoveries over {LOST_CYCLE_LIMIT} lost cycles: {len(misses)} of {len(detected)}")
    for draw, result in misses:
        lines.append(f"  {draw['id']} {where_of(draw)} delay {draw['delay']}: {result['lost']} cycles, "
                     f"events {result['events']}")
    lines.append(f"Recoveries beyond {TILE_LIMIT} key tiles: {len(tile_misses)} of "
                 f"{sum(1 for _, result in detected if result['tiles'] is not None)}")
    for draw, result in tile_misses:
        lines.append(f"  {draw['id']} {where_of(draw)} delay {draw['delay']}: {result['tiles']:.2f} key tiles")
    lines.append("")

    listed = [(draw, result) for draw, result in zip(draws, results) if result["class"] in FAILING]
    lines.append(f"Failing runs: {len(listed)}")
    for draw, result in listed:
        cycle = result.get("flip_cycle")
        when = f"cycle {cycle}" if cycle is not None else f"delay {draw.get('delay')}"
        lines.append(f"  {draw['id']} {result['class']}: {where_of(draw)} at {when}, job "
                     f"{templates[draw['kind']].jobs[0].name}: {result['detail']}")
    bounded = [(draw, result) for draw, result in zip(draws, results) if result["class"] == WITHIN_BOUND]
    if bounded:
        lines.append(f"Silent differences within every bound (not misses): {len(bounded)}")
        for draw, result in bounded:
            lines.append(f"  {draw['id']} {where_of(draw)} delay {draw['delay']}: {result['detail']}")
    errors = [(draw, result) for draw, result in zip(draws, results) if result["class"] == ERROR_STATUS]
    if errors:
        lines.append(f"Jobs ended with another error status: {len(errors)}")
        for draw, result in errors:
            lines.append(f"  {draw['id']} {where_of(draw)} delay {draw['delay']}: {result['detail']}")
    sram = [(draw, result) for draw, result in zip(draws, results) if draw["kind"] == "sram"]
    if sram:
        lines.append(f"Scratchpad injections: {sum(result.get('attempts', 1) for _, result in sram)} attempts for "
                     f"{len(sram)} flips, at most {SRAM_ATTEMPTS} each")
        for region in sorted({draw["region"] for draw, _ in sram}):
            chosen = [result for draw, result in sram if draw["region"] == region]
            made = sum(1 for result in chosen if result["class"] != NOT_INJECTED)
            lines.append(f"  {REGION_NAMES[region]}: {made} of {len(chosen)} flips made in "
                         f"{sum(result.get('attempts', 1) for result in chosen)} attempts")
    not_injected = [draw for draw, result in zip(draws, results) if result["class"] == NOT_INJECTED]
    if not_injected:
        lines.append(f"Draws not injected: {len(not_injected)} (for a scratchpad flip the last attempt is shown)")
        for draw in not_injected:
            stand_in = f", replaced by {draw['replaced_by']}" if "replaced_by" in draw else ", no reserve left"
            lines.append(f"  {draw['id']} {where_of(draw)} delay {draw.get('delay')}{stand_in}")
    scratch = path.with_name(path.name + ".part")
    scratch.write_text("\n".join(lines) + "\n")
    scratch.replace(path)
    return lines, len(listed)


def run_order(draws):
    """Flop and scratchpad flips interleaved in proportion, so that a campaign stopped early has both kinds."""
    totals, counts, keys = {}, {}, []
    for draw in draws:
        totals[draw["kind"]] = totals.get(draw["kind"], 0) + 1
    for number, draw in enumerate(draws):
        position = counts.get(draw["kind"], 0)
        counts[draw["kind"]] = position + 1
        keys.append(((position + 0.5) / totals[draw["kind"]], number))
    return [number for _, number in sorted(keys)]


def signature(draw):
    """A digest of a draw as drawn, before any run changes it."""
    return hashlib.sha1(json.dumps(draw, sort_keys=True).encode()).hexdigest()[:16]


def earlier_results(stream, draws, baselines):
    """Results of an earlier run of the same campaign, by draw: a line counts only when its draw is the
    same and its fault-free job took the same CYCLES, so a changed draw, job or build is run again."""
    if not stream.is_file():
        return []
    by_id = {draw["id"]: number for number, draw in enumerate(draws)}
    results = [None] * len(draws)
    for line in stream.read_text().splitlines():
        try:
            entry = json.loads(line)
        except json.JSONDecodeError:
            continue  # a line cut off when the campaign was stopped
        number = by_id.get(entry.get("id"))
        if number is None:
            continue
        draw = draws[number]
        if (entry.get("signature") == draw["signature"]
                and entry.get("baseline_cycles") == baselines[draw["kind"]]["cycles"]):
            draw.update({key: entry[key] for key in ("word", "group", "mask", "fraction", "delay") if key in entry})
            results[number] = entry
    return results


def deadline_of(text):
    """A wall-clock time HH:MM (UTC, today or tomorrow) as seconds since the epoch."""
    if not text:
        return None
    hours, minutes = (int(part) for part in text.split(":"))
    now = time.time()
    moment = now - now % 86400 + 3600 * hours + 60 * minutes
    return moment if moment > now else moment + 86400


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--flops", type=int, default=2000, help="flop flips")
    parser.add_argument("--srams", type=int, default=500, help="scratchpad flips")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2, help="simulations in parallel")
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "campaign"))
    parser.add_argument("--verilator", default=os.environ.get("VERILATOR", "verilator"))
    parser.add_argument("--only", choices=("flop", "sram"), help="run one kind of the drawn flips only")
    parser.add_argument("--hierarchical", action="store_true",
                        help="use the hierarchical build, with the blocks that hold a drawn flop flattened")
    parser.add_argument("--build-also", action="append", default=[], metavar="FLOPS:SEED",
                        help="put the flops of another draw into this campaign's flip build as well, so that the "
                             "other draw can run on it with --flip-build")
    parser.add_argument("--flip-build", help="run on the flattened flip build of another campaign (its build "
                        "folder or one flip_* folder in it), whose flip list must hold every drawn flop")
    parser.add_argument("--cases", nargs="+", metavar="PATTERN",
                        help="run these top-level cases of the inject and safety suites on a hierarchical flip "
                             "build instead of a campaign; a flop inside a hierarchical block cannot be flipped there")
    parser.add_argument("--fresh", action="store_true",
                        help="start again instead of taking the runs of an earlier results_seedN.jsonl")
    parser.add_argument("--stop-at", help="start no run after this UTC time (HH:MM); a campaign stopped so fails")
    parser.add_argument("--summary", help="summary file (default: summary.txt in the build folder)")
    parser.add_argument("--build-only", action="store_true", help="make the draw and its build, and stop")
    arguments = parser.parse_args()

    build_dir = pathlib.Path(arguments.build_dir).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    if arguments.cases:
        return run_cases(arguments, build_dir)
    summary = pathlib.Path(arguments.summary) if arguments.summary else build_dir / "summary.txt"
    summary.unlink(missing_ok=True)
    try:
        stop_at = deadline_of(arguments.stop_at)
        flops, cells = flop_list(build_dir)
        templates = load_templates()
        flop_draws = draw_flops(flops, arguments.flops, arguments.seed)
        sram_draws = draw_srams(templates["sram"].jobs[0].desc, arguments.srams, arguments.seed)
        flop_draws += draw_flops(flops, reserve_count(arguments.flops, FLOP_RESERVE_SHARE, FLOP_RESERVE_MIN), arguments.seed,
                                 reserve=True, taken=flop_draws)
        sram_draws += draw_srams(templates["sram"].jobs[0].desc, reserve_count(arguments.srams, SRAM_RESERVE_SHARE, SRAM_RESERVE_MIN),
                                 arguments.seed, reserve=True)
        listed = {(draw["flop"], draw["width"]) for draw in flop_draws}
        for text in arguments.build_also:
            count, seed = (int(part) for part in text.split(":"))
            listed |= {(draw["flop"], draw["width"]) for draw in draw_flops(flops, count, seed)}
        listed = sorted(listed)
        if arguments.flip_build:
            binary, listed = borrowed_build(pathlib.Path(arguments.flip_build).resolve(), flop_draws)
            log(f"running on the flip build in {binary.parent.parent}")
        else:
            binary = build(build_dir, listed or flops[:1], arguments.verilator,
                           cells if arguments.hierarchical else None)
        index_of = {name: index for index, (name, _) in enumerate(listed)}
        if arguments.build_only:
            log(f"built {binary}")
            return 0
        work = build_dir / f"runs_seed{arguments.seed}"
        work.mkdir(exist_ok=True)
        for case in templates.values():
            tf.write_inputs(case, {"script": work / f"{case.name}.script.txt",
                                   "image": work / f"{case.name}.image.txt"})
        simulator = Simulator(binary, work, None)
        baselines = {kind: baseline_run(simulator, case, kind) for kind, case in templates.items()}
    except (RuntimeError, ValueError, OSError, KeyError, subprocess.CalledProcessError) as error:
        log(f"campaign could not run: {type(error).__name__}: {error}")
        log("0 passed, 1 failed")
        return 1
    for kind, base in baselines.items():
        log(f"fault-free {kind} job: CYCLES {base['cycles']}, {base['total']} simulated cycles, "
            f"{base['seconds']:.1f} s")
    simulator.wall_timeout = max(HANG_FACTOR * 4 * max(base["seconds"] for base in baselines.values()), 120)

    draws = [draw for draw in flop_draws + sram_draws if arguments.only in (None, draw["kind"])]
    stream = build_dir / f"results_seed{arguments.seed}.jsonl"
    results = [] if arguments.fresh else earlier_results(stream, draws, baselines)
    results = results if len(results) == len(draws) else [None] * len(draws)
    done = sum(1 for result in results if result is not None)
    if done:
        log(f"taking {done} runs from {stream}")
    reserves = {kind: [number for number, draw in enumerate(draws) if draw["kind"] == kind and draw.get("reserve")]
                for kind in ("flop", "sram")}

    def replace(number):
        """The next reserve draw of the same kind for a draw that was not injected, or None."""
        queue = reserves[draws[number]["kind"]]
        if not queue:
            return None
        draws[number]["replaced_by"] = draws[queue[0]]["id"]
        draws[queue[0]]["stood_in"] = draws[number]["id"]
        return queue.pop(0)

    # Reserves stand in, in order, for the draws not injected so far, and again for those of their own
    main_draws = [number for number, draw in enumerate(draws) if not draw.get("reserve")]
    pending = [main_draws[position] for position in run_order([draws[number] for number in main_draws])
               if results[main_draws[position]] is None]
    chain = list(main_draws)
    while chain:
        number = chain.pop(0)
        if results[number] is not None and results[number]["class"] == NOT_INJECTED:
            stand_in = replace(number)
            if stand_in is not None:
                chain.append(stand_in)
                if results[stand_in] is None:
                    pending.insert(0, stand_in)
    before = done
    start = time.monotonic()
    with open(stream, "w") as handle, concurrent.futures.ThreadPoolExecutor(max_workers=max(arguments.jobs, 1)) as pool:
        for draw, result in zip(draws, results):
            if result is not None:
                handle.write(json.dumps(dict(draw, **result)) + "\n")
        handle.flush()
        running = {}

        def submit():
            while pending and len(running) < max(arguments.jobs, 1) and (stop_at is None or time.time() < stop_at):
                number = pending.pop(0)
                draw = draws[number]
                running[pool.submit(run_draw, simulator, draw, templates[draw["kind"]], baselines[draw["kind"]],
                                    index_of.get(draw.get("flop")))] = number

        submit()
        while running:
            finished, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                number = running.pop(future)
                try:
                    results[number] = future.result()
                except Exception as error:  # a run that cannot be made is a run that cannot be classified
                    results[number] = {"class": UNCLASSIFIED, "events": [], "lost": None, "tiles": None,
                                       "detail": f"could not run: {type(error).__name__}: {error}"}
                done += 1
                draw, result = draws[number], results[number]
                log(f"[{done}] {draw['id']} {where_of(draw)} delay {draw.get('delay', '?')}:"
                    f" {result['class']}" + (f" ({result['detail']})" if result["class"] in FAILING else "")
                    + (f" lost {result['lost']}" if result["events"] and result["lost"] is not None else ""))
                if result["class"] == NOT_INJECTED:
                    stand_in = replace(number)
                    if stand_in is not None:
                        pending.insert(0, stand_in)
                        log(f"    replaced by {draws[stand_in]['id']}: {result['detail']}")
                handle.write(json.dumps(dict(draw, **result)) + "\n")
                handle.flush()
                write_summary(summary, arguments, templates, baselines, draws, results)
            submit()
    log(f"{done} runs, the last {done - before} in {time.monotonic() - start:.0f} s")

    with open(build_dir / f"results_seed{arguments.seed}.json", "w") as handle:
        json.dump([dict(draw, **result) for draw, result in zip(draws, results) if result is not None], handle)
    lines, failing = write_summary(summary, arguments, templates, baselines, draws, results)
    print("\n".join(lines))
    log(f"summary in {summary}")
    # A draw is made when it ran and was injected or stood in for by a reserve; a reserve counts only when used
    needed = [number for number, draw in enumerate(draws) if not draw.get("reserve") or "stood_in" in draw]
    missing = sum(1 for number in needed if results[number] is None)
    missing += sum(1 for number in needed if results[number] is not None and results[number]["class"] == NOT_INJECTED
                   and "replaced_by" not in draws[number])
    if missing:
        log(f"{missing} draws not made or not injected" + (f", stopped at {arguments.stop_at}" if arguments.stop_at
                                                           else ", no reserve draw left"))
    log(f"{done - failing} passed, {failing + missing} failed")
    return 0 if failing == 0 and missing == 0 and draws else 1


if __name__ == "__main__":
    sys.exit(main())
