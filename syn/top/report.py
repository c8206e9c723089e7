#!/usr/bin/env python3
"""Synthesis report from the Yosys, OpenSTA and time outputs."""

import argparse
import json
import re
import sys


class ReportError(Exception):
    pass


# Step measurements from /usr/bin/time -v
STEPS = ("elab", "dedup", "synth", "split", "sta")
TIME_WALL = re.compile(r"^\s*Elapsed \(wall clock\) time \(h:mm:ss or m:ss\): (\S+)$")
TIME_RSS = re.compile(r"^\s*Maximum resident set size \(kbytes\): (\d+)$")
TIME_EXIT = re.compile(r"^\s*Exit status: (\d+)$")


def seconds_of(text):
    value = 0.0
    for part in text.split(":"):
        value = value * 60 + float(part)
    return value


def read_step(path):
    wall = rss = status = None
    with open(path) as handle:
        for line in handle:
            if match := TIME_WALL.match(line):
                wall = seconds_of(match.group(1))
            elif match := TIME_RSS.match(line):
                rss = int(match.group(1))
            elif match := TIME_EXIT.match(line):
                status = int(match.group(1))
    if wall is None or rss is None or status is None:
        raise ReportError(f"{path}: no wall time, peak memory or exit status")
    if status != 0:
        raise ReportError(f"{path}: step exited with {status}")
    return wall, rss


# Module merge summary
def read_dedup(path):
    elaborated = unique = None
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if line.startswith("elaborated modules ") and len(words) == 3:
                elaborated = int(words[2])
            elif line.startswith("unique modules ") and len(words) == 3:
                unique = int(words[2])
            elif line.startswith("definition ") and len(words) == 3:
                int(words[2])
            else:
                raise ReportError(f"{path}: unparsed line: {line.rstrip()}")
    if elaborated is None or unique is None:
        raise ReportError(f"{path}: module counts missing")
    return elaborated, unique


# Flattened cell counts by type from a hierarchical stat, before mapping
def read_design_counts(path):
    with open(path) as handle:
        text = handle.read()
    if "=== design hierarchy ===" not in text:
        raise ReportError(f"{path}: no design hierarchy section")
    counts = {}
    in_cells = False
    for line in text.split("=== design hierarchy ===", 1)[1].splitlines():
        if re.match(r"^\s+\d+\s+(\S+\s+)?cells$", line):
            in_cells = True
        elif in_cells and (match := re.match(r"^\s+(\d+)\s+(?:\S+\s+)?(\$\S+|\S+)$", line)):
            if match.group(2) in ("submodules",):
                in_cells = False
            else:
                counts[match.group(2)] = int(match.group(1))
        elif in_cells:
            in_cells = False
    if not counts:
        raise ReportError(f"{path}: no cell counts in the design hierarchy section")
    return counts


# Flop and latch cells of the library, by their ff or latch group
def read_seq_cells(path):
    flops = set()
    latches = set()
    current = None
    with open(path) as handle:
        for line in handle:
            if match := re.match(r"\s*cell\s*\(\s*\"?(\w+)\"?\s*\)", line):
                current = match.group(1)
            elif current and re.match(r"\s*(ff|ff_bank)\s*\(", line):
                flops.add(current)
            elif current and re.match(r"\s*(latch|latch_bank)\s*\(", line):
                latches.add(current)
    if not flops or not latches:
        raise ReportError(f"{path}: no flop or latch cells found")
    return flops, latches


# Hierarchical cell statistics
class Design:
    def __init__(self, path, seq_cells, macros):
        with open(path) as handle:
            data = json.load(handle)
        if "modules" not in data or "design" not in data:
            raise ReportError(f"{path}: modules or design section missing")
        self.modules = {}
        for name, entry in data["modules"].items():
            for key in ("num_cells", "area", "num_cells_by_type"):
                if key not in entry:
                    raise ReportError(f"{path}: {name} has no {key}")
            self.modules[name.lstrip("\\")] = entry
        self.flop_cells, self.latch_cells = seq_cells
        self.macros = macros
        self.totals = {}
        self.design_area = float(data["design"]["area"])

    def total(self, name):
        """Leaf cells, flops and macros of one module with its submodules."""
        if name in self.totals:
            return self.totals[name]
        entry = self.modules[name]
        cells = flops = latches = 0
        macros = dict.fromkeys(self.macros, 0)
        for cell_type, count in entry["num_cells_by_type"].items():
            cell_type = cell_type.lstrip("\\")
            if cell_type in self.modules:
                child = self.total(cell_type)
                cells += count * child["cells"]
                flops += count * child["flops"]
                latches += count * child["latches"]
                for macro in macros:
                    macros[macro] += count * child["macros"][macro]
            else:
                cells += count
                if cell_type in self.flop_cells:
                    flops += count
                if cell_type in self.latch_cells:
                    latches += count
                if cell_type in macros:
                    macros[cell_type] += count
                elif cell_type.startswith("fakeram"):
                    raise ReportError(f"macro {cell_type} is not one of {' '.join(self.macros)}")
        result = {"cells": cells, "flops": flops, "latches": latches, "macros": macros, "area": float(entry["area"])}
        self.totals[name] = result
        return result

    def children(self, name):
        return {
            cell_type.lstrip("\\"): count
            for cell_type, count in self.modules[name]["num_cells_by_type"].items()
            if cell_type.lstrip("\\") in self.modules
        }


# Instances of the top module, from the netlist
def read_top_instances(path, top, modules):
    instances = []
    inside = False
    with open(path) as handle:
        for line in handle:
            if line.startswith(f"module {top}("):
                inside = True
            elif inside and line.startswith("endmodule"):
                break
            elif inside:
                match = re.match(r"^  (\\?\S+) (\\?\S+) +\($", line)
                if match and match.group(1).lstrip("\\") in modules:
                    instances.append((match.group(2).lstrip("\\"), match.group(1).lstrip("\\")))
    if not instances:
        raise ReportError(f"{path}: no submodule instances found in {top}")
    return instances


# OpenSTA output
PATH_START = re.compile(r"^Startpoint: (\S+)(?: \((.+)\))?$")
PATH_END = re.compile(r"^Endpoint: (\S+)(?: \((.+)\))?$")
PATH_GROUP = re.compile(r"^Path (Group|Type): \S+$")
PATH_HEADER = re.compile(r"^\s*(Fanout\s+)?Delay\s+Time\s+Description$")
PATH_RULE = re.compile(r"^-+$")
PATH_PIN = re.compile(r"^\s*(?:(\d+)\s+)?(?:-?\d+\.\d+\s+){1,2}[\^v] (\S+) \((\S+)\)$")
PATH_EVENT = re.compile(
    r"^(?:\s*-?\d+\.\d+){1,2}\s+(?:[\^v] )?("
    r"clock \S+ \((rise|fall) edge\)|clock network delay \((ideal|propagated)\)|"
    r"input external delay|output external delay|library setup time|"
    r"clock reconvergence pessimism|data arrival time|data required time)$"
)
PATH_SLACK = re.compile(r"^\s*(-?\d+\.\d+)\s+slack \((MET|VIOLATED)\)$")
SUMMARY_VALUE = re.compile(r"^(wns|tns|worst slack)(?: max)? (-?\d+\.?\d*)$")
TOOL_NOTE = re.compile(r"^(Warning|Error)(?: \d+)?: (.+)$")
LIBRARY_NOTE = re.compile(r"^Warning \d+: lib/\S+ line \d+, timing group from output port\.$")
NO_PATHS = re.compile(r"^No paths found\.$")
# A long start or end point puts its description on the next line
POINT_NOTE = re.compile(r"^\s+\([^()]+\)$")


def read_timing(path):
    """Paths and summaries of every module block in the gathered STA output."""
    blocks = {}
    warnings = []
    library_notes = 0
    module = None
    section = None
    current = None
    previous_point = False
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.rstrip("\n")
            where = f"{path}:{number}"
            if line.startswith("== module "):
                name = line[len("== module "):]
                if name in blocks:
                    raise ReportError(f"{where}: module {name} timed twice")
                module = {"paths": [], "summary": {}, "sections": set()}
                blocks[name] = module
                section = None
                current = None
                continue
            if line in ("== worst paths", "== summary", "== end"):
                if module is None:
                    raise ReportError(f"{where}: section outside a module block")
                section = line[3:]
                module["sections"].add(section)
                continue
            if not line.strip():
                continue
            # The ASAP7 libraries give timing groups on some output pins,
            # which OpenSTA reports and ignores
            if LIBRARY_NOTE.match(line):
                library_notes += 1
                continue
            if match := TOOL_NOTE.match(line):
                if match.group(1) == "Error" or re.search(r"not found|undefined|unknown|black box", line, re.I):
                    raise ReportError(f"{where}: {line}")
                warnings.append(line)
                continue
            if module is None:
                raise ReportError(f"{where}: unparsed line outside a module block: {line}")
            if section == "worst paths":
                after_point = previous_point
                previous_point = False
                if match := PATH_START.match(line):
                    current = {"start": match.group(1), "end": None, "slack": None, "cells": 0, "fanout": 0}
                    module["paths"].append(current)
                    previous_point = True
                elif after_point and POINT_NOTE.match(line):
                    pass
                elif current is None:
                    if not NO_PATHS.match(line):
                        raise ReportError(f"{where}: unparsed line: {line}")
                elif match := PATH_END.match(line):
                    current["end"] = match.group(1)
                    previous_point = True
                elif PATH_GROUP.match(line) or PATH_HEADER.match(line) or PATH_RULE.match(line):
                    pass
                elif match := PATH_SLACK.match(line):
                    current["slack"] = float(match.group(1))
                elif match := PATH_PIN.match(line):
                    if match.group(1):
                        current["cells"] += 1
                        current["fanout"] = max(current["fanout"], int(match.group(1)))
                elif PATH_EVENT.match(line):
                    pass
                else:
                    raise ReportError(f"{where}: unparsed line: {line}")
            elif section == "summary":
                match = SUMMARY_VALUE.match(line)
                if not match:
                    raise ReportError(f"{where}: unparsed line: {line}")
                module["summary"][match.group(1)] = float(match.group(2))
            else:
                raise ReportError(f"{where}: unparsed line outside a section: {line}")
    for name, module in blocks.items():
        for section in ("worst paths", "summary", "end"):
            if section not in module["sections"]:
                raise ReportError(f"{path}: section '{section}' missing for {name}")
        for key in ("wns", "tns", "worst slack"):
            if key not in module["summary"]:
                raise ReportError(f"{path}: {key} missing from the summary of {name}")
        for entry in module["paths"]:
            if entry["end"] is None or entry["slack"] is None:
                raise ReportError(f"{path}: path from {entry['start']} in {name} has no endpoint or slack")
    return blocks, warnings, library_notes


# Timed modules with their instance counts, and the ports that stand for
# cut-off submodules
def read_modules(path):
    counts = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) != 2 or not words[1].isdigit():
                raise ReportError(f"{path}: unparsed line: {line.rstrip()}")
            counts[words[0]] = int(words[1])
    if not counts:
        raise ReportError(f"{path}: no modules")
    return counts


def read_cuts(path):
    cuts = {}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) != 4:
                raise ReportError(f"{path}: unparsed line: {line.rstrip()}")
            cuts[(words[0], words[1])] = f"{words[2]}/{words[3]}"
    return cuts


def pin_name(module, pin, cuts):
    """A cut port as the submodule pin it stands for."""
    port, _, bit = pin.partition("[")
    if (module, port) in cuts:
        return cuts[(module, port)] + ("[" + bit if bit else "")
    return pin


# Register names of flop cells, from the net on their output pin
AUTO_CELL = re.compile(r"^_\d+_$")


def register_names(path, cells):
    names = {}
    current = None
    with open(path) as handle:
        for line in handle:
            if line.startswith("  ") and not line.startswith("   ") and line.rstrip().endswith("("):
                words = line.split()
                current = words[1] if len(words) >= 3 and words[1] in cells else None
            elif current and (match := re.match(r"^    \.QN?\((.+)\),?$", line)):
                names[current] = match.group(1).replace("\\", "").replace(" ", "")
                current = None
    return names


def read_sta_peaks(build, modules):
    peaks = {}
    for name in modules:
        peaks[name] = read_step(f"{build}/sta/{name}.time")[1]
    return peaks


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--seq-lib", required=True)
    parser.add_argument("--macros", nargs="+", required=True)
    parser.add_argument("--paths", type=int, required=True)
    parser.add_argument("--period", type=float, required=True)
    parser.add_argument("--port-budget", type=float, required=True)
    parser.add_argument("--output", required=True)
    parser.add_argument("--top", default="rzf_top")
    parser.add_argument("--arrays", nargs="+", default=["rzf_score_array:rzf_score_pe", "rzf_out_array:rzf_out_pe"])
    args = parser.parse_args()
    build = args.build

    steps = {step: read_step(f"{build}/{step}.time") for step in STEPS}
    elaborated, unique = read_dedup(f"{build}/dedup.txt")
    elab_counts = read_design_counts(f"{build}/elab_stat.txt")
    dedup_counts = read_design_counts(f"{build}/dedup_stat.txt")
    if elab_counts != dedup_counts:
        differing = sorted(k for k in set(elab_counts) | set(dedup_counts) if elab_counts.get(k) != dedup_counts.get(k))
        raise ReportError(f"merged design differs from the elaborated one in {' '.join(differing[:8])}")
    design = Design(f"{build}/stat.json", read_seq_cells(f"{build}/{args.seq_lib}"), args.macros)
    if args.top not in design.modules:
        raise ReportError(f"stat.json: no module {args.top}")
    instances = read_top_instances(f"{build}/netlist.v", args.top, design.modules)
    timed = read_modules(f"{build}/modules/modules.txt")
    cuts = read_cuts(f"{build}/modules/cuts.txt")
    blocks, warnings, library_notes = read_timing(f"{build}/timing.txt")
    missing = sorted(set(timed) - set(blocks))
    extra = sorted(set(blocks) - set(timed))
    if missing or extra:
        raise ReportError(f"timing.txt: modules missing {' '.join(missing[:8])}, not expected {' '.join(extra[:8])}")
    peaks = read_sta_peaks(build, timed)
    paths = []
    for name, block in blocks.items():
        for entry in block["paths"]:
            paths.append(dict(entry, module=name))
    paths.sort(key=lambda entry: entry["slack"])
    if len(paths) < args.paths:
        raise ReportError(f"timing.txt: {len(paths)} paths, expected {args.paths}")
    arrays = dict(item.split(":") for item in args.arrays)

    out = []
    out.append(f"Synthesis of {args.top}, default build, ASAP7 RVT slow corner, {args.period:.0f} ps")
    out.append("")
    out.append("== Steps")
    out.append(f"{'step':<8} {'wall s':>9} {'peak MB':>9}")
    for step in STEPS:
        wall, rss = steps[step]
        out.append(f"{step:<8} {wall:>9.1f} {rss / 1024:>9.0f}")
    out.append(f"modules after elaboration {elaborated}, unique after merging {unique}")
    largest = max(peaks, key=peaks.get)
    out.append(f"sta per module: largest peak {peaks[largest] / 1024:.0f} MB ({largest})")
    out.append(f"cells before mapping {sum(elab_counts.values())} in {len(elab_counts)} types, "
               "equal by type before and after merging")

    # Units, with the PE grids apart from the rest of their arrays
    out.append("")
    out.append("== Units")
    columns = f"{'instance':<24} {'module':<22} {'cells':>9} {'area um2':>11} {'flops':>7} {'latches':>7} {'macros':>6}"
    out.append(columns)
    top = design.total(args.top)
    listed_cells = 0
    listed_area = 0.0
    rows = []
    for instance, module in instances:
        total = design.total(module)
        definition = re.sub(r"_v\d+$", "", module)
        if definition in arrays:
            pe_module = arrays[definition]
            count = design.children(module).get(pe_module, 0)
            if count == 0:
                raise ReportError(f"{module} holds no {pe_module}")
            pe = design.total(pe_module)
            pe_cells = count * pe["cells"]
            pe_area = count * pe["area"]
            pe_flops = count * pe["flops"]
            rows.append((f"{instance} PEs", f"{count} x {pe_module}", pe_cells, pe_area, pe_flops, count * pe["latches"], 0))
            rows.append(
                (
                    f"{instance} rest",
                    module,
                    total["cells"] - pe_cells,
                    total["area"] - pe_area,
                    total["flops"] - pe_flops,
                    total["latches"] - count * pe["latches"],
                    sum(total["macros"].values()),
                )
            )
        else:
            rows.append(
                (
                    instance,
                    module,
                    total["cells"],
                    total["area"],
                    total["flops"],
                    total["latches"],
                    sum(total["macros"].values()),
                )
            )
        listed_cells += total["cells"]
        listed_area += total["area"]
    glue_cells = top["cells"] - listed_cells
    glue_area = top["area"] - listed_area
    rows.append(("(top glue)", args.top, glue_cells, glue_area, 0, 0, 0))
    for row in rows:
        out.append(f"{row[0]:<24} {row[1]:<22} {row[2]:>9} {row[3]:>11.1f} {row[4]:>7} {row[5]:>7} {row[6]:>6}")
    out.append(f"{'total':<24} {args.top:<22} {top['cells']:>9} {top['area']:>11.1f} {top['flops']:>7} "
               f"{top['latches']:>7} {sum(top['macros'].values()):>6}")
    if abs(top["area"] - design.design_area) > 1e-3 * max(1.0, design.design_area):
        raise ReportError(f"area of {args.top} {top['area']} differs from the design total {design.design_area}")

    out.append("")
    out.append("== Totals")
    out.append(f"cells {top['cells']}")
    out.append(f"area um2 {top['area']:.1f}")
    out.append(f"flops {top['flops']}")
    out.append(f"latches {top['latches']}")
    for macro in args.macros:
        out.append(f"macro {macro} {top['macros'][macro]}")

    # Each module alone, its ports and its cut-off submodules at the budget
    wns = min(block["summary"]["wns"] for block in blocks.values())
    worst = min(block["summary"]["worst slack"] for block in blocks.values())
    tns_unique = sum(block["summary"]["tns"] for block in blocks.values())
    tns = sum(block["summary"]["tns"] * timed[name] for name, block in blocks.items())
    out.append("")
    out.append("== Timing")
    out.append(f"modules timed alone {len(blocks)}, port budget {args.port_budget * args.period:.1f} ps "
               f"({args.port_budget:.0%} of the period) on inputs and outputs")
    out.append(f"WNS ps {wns:.1f}")
    out.append(f"TNS ps {tns:.1f}")
    out.append(f"TNS of unique modules ps {tns_unique:.1f}")
    out.append(f"worst slack ps {worst:.1f}")
    out.append(f"library notes (timing group from output port) {library_notes}")
    out.append(f"tool warnings {len(warnings)}")
    for warning in warnings:
        out.append(f"  {warning}")

    failing = sorted((block["summary"]["worst slack"], name) for name, block in blocks.items()
                     if block["summary"]["worst slack"] < 0)
    out.append("")
    out.append("== Failing modules")
    out.append(f"{'module':<24} {'instances':>9} {'worst ps':>9} {'TNS ps':>12}")
    for slack, name in failing:
        out.append(f"{name:<24} {timed[name]:>9} {slack:>9.1f} {blocks[name]['summary']['tns']:>12.1f}")
    if not failing:
        out.append("none")

    worst_paths = paths[: args.paths]
    flops = {}
    for module in {entry["module"] for entry in worst_paths}:
        cells = {entry[key] for entry in worst_paths if entry["module"] == module
                 for key in ("start", "end") if AUTO_CELL.match(entry[key])}
        names = register_names(f"{build}/modules/{module}.v", cells) if cells else {}
        for cell, name in names.items():
            flops[(module, cell)] = name

    def point(module, pin):
        if (module, pin) in flops:
            return f"{pin} ({flops[(module, pin)]})"
        return pin_name(module, pin, cuts)

    out.append("")
    out.append(f"== Worst {args.paths} paths")
    out.append(f"{'#':>2} {'slack ps':>9} {'stages':>6} {'fanout':>6} {'module':<24} startpoint -> endpoint")
    for rank, entry in enumerate(worst_paths, 1):
        module = entry["module"]
        out.append(
            f"{rank:>2} {entry['slack']:>9.1f} {entry['cells']:>6} {entry['fanout']:>6} {module:<24} "
            f"{point(module, entry['start'])} -> {point(module, entry['end'])}"
        )

    text = "\n".join(out) + "\n"
    with open(f"{build}/{args.output}", "w") as handle:
        handle.write(text)


if __name__ == "__main__":
    try:
        main()
    except (ReportError, OSError, ValueError, KeyError, json.JSONDecodeError) as error:
        print(f"synth report FAILED: {error}", file=sys.stderr)
        sys.exit(1)
