#!/usr/bin/env python3
"""Gate-level check of synthesized units: reset from X in Icarus, and top-level cases with the unit's netlist."""

import argparse
import os
import pathlib
import re
import shlex
import subprocess
import sys
import time
import types

ROOT = pathlib.Path(__file__).resolve().parents[2]
UNITS_FILE = ROOT / "syn" / "gate" / "units.txt"
WAIVERS = ROOT / "syn" / "gate" / "cells.vlt"
FLOPS = ROOT / "syn" / "gate" / "flops.v"
MACROS = ROOT / "syn" / "gate" / "fakeram.v"
INCLUDES = ROOT / "rtl" / "include"
RESET_CYCLES = 4
AFTER_RESET_CYCLES = 8
MIN_FREE_GB = 6
FREE_WAIT_S = 5400

sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))


def read_units():
    units = {}
    for line in UNITS_FILE.read_text().splitlines():
        fields = line.split()
        if not fields or fields[0].startswith("#"):
            continue
        if len(fields) != 4:
            raise ValueError(f"{UNITS_FILE.name}: expected unit, params, data and reach: {line}")
        unit, params, data, reach = fields
        units[unit] = types.SimpleNamespace(
            name=unit,
            params=[] if params == "-" else params.split(","),
            data={} if data == "-" else dict((item.split(":") + [None])[:2] for item in data.split(",")),
            reach=[] if reach == "-" else reach.split(","),
        )
    return units


def cell_models():
    flow = os.environ.get("FLOW_HOME")
    if not flow:
        raise RuntimeError("FLOW_HOME is not set")
    folder = pathlib.Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell"
    files = sorted(folder.glob("*RVT*.v")) + [folder / "empty.v"]
    if len(files) < 6 or not all(path.is_file() for path in files):
        raise RuntimeError(f"ASAP7 cell models missing under {folder}")
    return [str(path) for path in files]


def verilator_cells(cells, gates):
    """The cell models for Verilator: the vendor's, with the sequential file replaced by the functional
    flop models of flops.v. A netlist that uses a sequential cell without such a model is refused."""
    sequential = [path for path in cells if "_SEQ_" in pathlib.Path(path).name]
    if len(sequential) != 1:
        raise RuntimeError(f"expected one sequential cell file, found {len(sequential)}")
    vendor = set(re.findall(r"^module (\w+)", pathlib.Path(sequential[0]).read_text(), re.M))
    modelled = set(re.findall(r"^module (\w+)", FLOPS.read_text(), re.M))
    for gate in gates:
        used = set(re.findall(r"^\s*(\w+_ASAP7_75t_R)\s", gate.read_text(), re.M))
        missing = sorted((used & vendor) - modelled)
        if missing:
            raise RuntimeError(f"{gate.name} uses {', '.join(missing)}, which flops.v does not model")
    return [path for path in cells if path not in sequential] + [str(FLOPS)]


def macro_models(gates):
    """The fakeram7 models, where a netlist places a macro."""
    used = any(re.search(r"^\s*fakeram7_\w+\s", gate.read_text(), re.M) for gate in gates)
    return [str(MACROS)] if used else []


def rtl_file(unit):
    found = sorted((ROOT / "rtl").glob(f"*/{unit}.v"))
    if len(found) != 1:
        raise RuntimeError(f"expected one RTL file for {unit}, found {len(found)}")
    return found[0]


def log_run(command, log, **kwargs):
    with open(log, "w") as handle:
        handle.write("$ " + " ".join(shlex.quote(str(part)) for part in command) + "\n")
        handle.flush()
        return subprocess.run([str(part) for part in command], stdout=handle, stderr=subprocess.STDOUT,
                              stdin=subprocess.DEVNULL, **kwargs).returncode


# ----------------------------------------------------------------------------
# Synthesis


def rtl_stamp():
    files = list((ROOT / "rtl").glob("*/*.v")) + list((ROOT / "rtl").glob("include/*.vh"))
    files += list((ROOT / "syn" / "top").glob("*"))
    return max(path.stat().st_mtime for path in files)


def synthesize(unit, out):
    """The project's synthesis flow with the unit as its top. Reuses a netlist newer than the RTL."""
    folder = out / "syn"
    netlist = folder / "netlist.v"
    stamp = folder / "params"
    wanted = " ".join(unit.params)
    if netlist.is_file() and stamp.is_file() and stamp.read_text() == wanted \
            and netlist.stat().st_mtime > rtl_stamp():
        return netlist
    env = dict(os.environ, SYN_TOP=unit.name)
    env.pop("SYN_PARAMS", None)
    if unit.params:
        env["SYN_PARAMS"] = wanted
    stamp.unlink(missing_ok=True)
    code = log_run([ROOT / "syn" / "top" / "run.sh", folder], out / "synth.log", cwd=ROOT, env=env)
    if code != 0 or not netlist.is_file():
        raise RuntimeError(f"synthesis failed, see {out / 'synth.log'}")
    stamp.write_text(wanted)
    return netlist


# ----------------------------------------------------------------------------
# Netlist for simulation

MODULE = re.compile(r"^module (\\\S+ |[A-Za-z_][\w$]*)\s*\(", re.M)


def rtl_parameters(unit):
    """The unit's parameters as (declaration without default, name, default)."""
    text = rtl_file(unit.name).read_text()
    header = re.search(rf"module\s+{unit.name}\s*#\s*\((.*?)\)\s*\(", text, re.S)
    if not header:
        return []
    found = []
    for match in re.finditer(r"parameter\s+((?:\[[^\]]*\]\s*)?)(\w+)\s*=\s*([^,]+?)\s*(?:,|$)", header.group(1)):
        kind, name, default = match.groups()
        found.append((f"parameter {kind}{name}".replace("  ", " "), name, default.strip()))
    return found


def rtl_includes(unit):
    """The localparam files the unit's RTL includes."""
    return re.findall(r'^\s*`include\s+"([\w.]+)"', rtl_file(unit.name).read_text(), re.M)


def include_names(unit):
    names = set()
    for name in rtl_includes(unit):
        names |= set(re.findall(r"^\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)", (INCLUDES / name).read_text(), re.M))
    return names


def prepare_netlist(unit, netlist, out):
    """Rename the netlist's submodules so that they cannot clash with the RTL, and give its top the
    unit's parameters and localparam files, with a check that every instance uses the values it was
    synthesized for."""
    text = netlist.read_text()
    names = MODULE.findall(text)
    if unit.name not in names:
        raise RuntimeError(f"netlist has no module {unit.name}")
    prefix = f"rzf_gate_{unit.name}__"
    renamed = {}
    for name in names:
        if name == unit.name:
            continue
        if name.startswith("\\"):
            renamed[name.strip()] = "\\" + prefix + name.strip()[1:] + " "
        else:
            renamed[name] = prefix + name
    start = re.compile(r"^(\s*)(\\\S+ |[A-Za-z_][\w$]*)(?=[\s(])")
    lines = []
    for line in text.splitlines():
        head = line.startswith("module ")
        match = start.match(line[len("module "):] if head else line)
        if match and match.group(2).strip() in renamed:
            new = renamed[match.group(2).strip()]
            if head:
                line = "module " + new + line[len("module ") + match.end():]
            else:
                line = match.group(1) + new + line[match.end():]
        lines.append(line)

    synthesized = dict(param.split("=", 1) for param in unit.params)
    parameters = rtl_parameters(unit)
    unknown = set(synthesized) - {name for _, name, _ in parameters}
    if unknown:
        raise RuntimeError(f"{unit.name} has no parameter {', '.join(sorted(unknown))}")
    # The RTL's localparam files, for the checkers bound into the unit
    body = [f'  `include "{name}"' for name in rtl_includes(unit)]
    if parameters:
        for declaration, name, default in parameters:
            body.append(f"  {declaration} = {default};")
        mismatch = " || ".join(f"{name} !== {synthesized.get(name, default)}" for _, name, default in parameters)
        values = " ".join(f"{name}={synthesized.get(name, default)}" for _, name, default in parameters)
        body += [
            "  initial begin",
            f"    if ({mismatch})",
            f'      $fatal(1, "GATE {unit.name}: the netlist was synthesized for {values}");',
            "  end",
        ]
    top = next(index for index, line in enumerate(lines) if line.startswith(f"module {unit.name}("))
    end = next(index for index in range(top, len(lines)) if lines[index].rstrip().endswith(");"))
    lines[end + 1:end + 1] = body
    gate = out / f"{unit.name}_gate.v"
    text = "// Generated by syn/gate/gate.py from the synthesized netlist\n" + "\n".join(lines) + "\n"
    # Left untouched when unchanged, so that the gate build of the top level is reused
    if not gate.is_file() or gate.read_text() != text:
        gate.write_text(text)
    return gate


def top_ports(unit, gate):
    """(direction, width, name) of every port of the netlist's top."""
    text = gate.read_text()
    begin = text.index(f"module {unit.name}(")
    body = text[begin:text.index("endmodule", begin)]
    ports = []
    for match in re.finditer(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s*)?(\w+);", body, re.M):
        direction, high, low, name = match.groups()
        width = int(high) - int(low) + 1 if high is not None else 1
        ports.append((direction, width, name))
    if not ports:
        raise RuntimeError(f"no ports found on {unit.name}")
    return ports


# ----------------------------------------------------------------------------
# Reset from X in Icarus


def xcheck(unit, gate, cells, out):
    """Every flop starts at X; reset is held with the other inputs at 0, then released. Returns
    (passed, lines) with every output that still has X or Z bits after reset."""
    ports = top_ports(unit, gate)
    names = {name for _, _, name in ports}
    if not {"clk", "rst_n"} <= names:
        raise RuntimeError(f"{unit.name} has no clk and rst_n ports")
    inputs = [(width, name) for direction, width, name in ports if direction == "input" and name not in ("clk", "rst_n")]
    outputs = [(width, name) for direction, width, name in ports if direction == "output"]
    missing = (set(unit.data) | set(filter(None, unit.data.values()))) - {name for _, name in outputs}
    if missing:
        raise RuntimeError(f"data outputs {sorted(missing)} are not ports of {unit.name}")

    tb = ["`timescale 1ns/1ps", "module xcheck_tb;", "  reg clk = 1'b0;", "  reg rst_n = 1'b0;"]
    tb += [f"  reg [{width - 1}:0] {name} = {{{width}{{1'b0}}}};" for width, name in inputs]
    tb += [f"  wire [{width - 1}:0] {name};" for width, name in outputs]
    overrides = ", ".join(f".{name}({value})" for name, value in (param.split("=", 1) for param in unit.params))
    tb += [f"  {unit.name} #({overrides}) u_dut (" if overrides else f"  {unit.name} u_dut ("]
    tb += [f"      .{name}({name})," for _, _, name in ports]
    tb[-1] = tb[-1].rstrip(",")
    tb += ["  );", "", "  always #1 clk = ~clk;", "", "  task report(input [8*8-1:0] phase);", "    begin"]
    for width, name in outputs:
        tb.append(f'      $display("XCHECK %0s {name} {width} %b", phase, {name});')
    tb += [
        "    end",
        "  endtask",
        "",
        "  initial begin",
        f"    repeat ({RESET_CYCLES}) @(posedge clk);",
        "    #0.5 report(\"reset\");",
        "    @(negedge clk) rst_n = 1'b1;",
        f"    repeat ({AFTER_RESET_CYCLES}) @(posedge clk);",
        "    #0.5 report(\"after\");",
        "    $finish;",
        "  end",
        "endmodule",
    ]
    bench = out / "xcheck_tb.v"
    bench.write_text("// Generated by syn/gate/gate.py\n" + "\n".join(tb) + "\n")
    image = out / "xcheck.vvp"
    if log_run(["iverilog", "-g2012", "-I", INCLUDES, "-o", image, "-s", "xcheck_tb", bench, gate] + cells
               + macro_models([gate]),
               out / "xcheck_build.log") != 0:
        raise RuntimeError(f"Icarus could not compile, see {out / 'xcheck_build.log'}")
    if log_run(["vvp", "-n", image], out / "xcheck.log", timeout=600) != 0:
        raise RuntimeError(f"Icarus run failed, see {out / 'xcheck.log'}")

    seen = {}
    for line in (out / "xcheck.log").read_text().splitlines():
        if line.startswith("XCHECK "):
            _, phase, name, width, value = line.split()
            seen[(phase, name)] = value
    passed = True
    lines = []
    for width, name in outputs:
        for phase in ("reset", "after"):
            if (phase, name) not in seen:
                raise RuntimeError(f"no {phase} value of {name} in {out / 'xcheck.log'}")
        unknown = sum(bit in "xXzZ" for bit in seen[("after", name)])
        unknown_reset = sum(bit in "xXzZ" for bit in seen[("reset", name)])
        qualifier = unit.data.get(name)
        if name in unit.data and qualifier and seen[("after", qualifier)] != "0":
            passed = False
            lines.append(f"{name} [{width}] data: its qualifier {qualifier} is {seen[('after', qualifier)]} after reset")
        if unknown:
            kind = "data" if name in unit.data else "control"
            passed = passed and kind == "data"
            note = f", qualified by {qualifier} = 0" if qualifier else ""
            lines.append(f"{name} [{width}] {kind}: {unknown} bits X after reset, {unknown_reset} in reset{note}")
        elif unknown_reset:
            lines.append(f"{name} [{width}]: {unknown_reset} bits X in reset, known after release")
    flops = len(re.findall(r"^\s*DFF\w+ ", gate.read_text(), re.M))
    plain = len(re.findall(r"^\s*DFFH\w+ ", gate.read_text(), re.M))
    lines.append(f"{len(outputs)} outputs; flop cells, each module counted once: {flops}, {plain} without reset")
    return passed, lines


# ----------------------------------------------------------------------------
# Top-level case with the netlist in place of the RTL


def wait_for_memory(log):
    waited = 0
    while True:
        with open("/proc/meminfo") as handle:
            info = dict(line.split(":", 1) for line in handle)
        free_gb = int(info["MemAvailable"].split()[0]) / 2**20
        if free_gb >= MIN_FREE_GB:
            return
        if waited >= FREE_WAIT_S:
            raise RuntimeError(f"only {free_gb:.1f} GB available after waiting {waited} s")
        if waited == 0:
            log(f"waiting for {MIN_FREE_GB} GB of free memory ({free_gb:.1f} GB now)")
        time.sleep(30)
        waited += 30


BIND = re.compile(r"^bind\s+(\w+)\s.*?\);[ \t]*\n", re.M | re.S)
LITERAL = re.compile(r"\d*'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+")
KEYWORDS = {"bind"}


def top_signals(unit, gate):
    """Names of the ports and nets declared in the netlist's top."""
    text = gate.read_text()
    begin = text.index(f"module {unit.name}(")
    body = text[begin:text.index("endmodule", begin)]
    return set(re.findall(r"^\s*(?:input|output|inout|wire|reg)\s+(?:\[[^\]]*\]\s*)?(\w+);", body, re.M))


def reach_tails(unit):
    """Each reach path and its trailing parts (u_seq.u_main_seq, u_main_seq), as a bind into a module
    between the top and the unit names the unit's instance."""
    tails = set()
    for path in unit.reach:
        parts = path.split(".")
        tails |= {".".join(parts[index:]) for index in range(len(parts))}
    return sorted(tails, key=len, reverse=True)


def port_route(unit, gate, net):
    """The instance in the unit's top whose port of the same name carries net in the RTL, for a net the
    netlist no longer declares. None unless exactly one instance connects it and the netlist has it."""
    text = rtl_file(unit.name).read_text()
    header = re.compile(r"^\s*(?:\w+|\))\s+(\w+)\s*\(\s*$", re.M)
    found = set()
    for connection in re.finditer(rf"\.{net}\s*\(\s*{net}\s*\)", text):
        heads = header.findall(text, 0, connection.start())
        if heads:
            found.add(heads[-1])
    if len(found) != 1:
        return None
    instance = found.pop()
    if not re.search(rf"^\s*\S+\s+{instance}\s*\(", gate.read_text(), re.M):
        return None
    return instance


def gate_checkers(unit, gate, checkers, out):
    """The bound checkers, less the binds that read a net of the unit the netlist does not have, either
    as a bind into the unit or through one of its reach paths. A net that the netlist top no longer
    declares is read on the port of the submodule it connects to, where there is exactly one. Returns the
    files to compile, the binds left out and the nets read on a port."""
    known = {name for _, _, name in top_ports(unit, gate)} | {name for _, name, _ in rtl_parameters(unit)}
    known |= include_names(unit)
    signals = top_signals(unit, gate)
    tails = reach_tails(unit)
    files = []
    dropped = []
    routed = []
    for name in checkers:
        text = (ROOT / name).read_text()

        def route(prefix, net, statement):
            """statement with prefix + net read where the netlist has it, or None."""
            if net in signals:
                return statement
            through = port_route(unit, gate, net)
            if not through:
                return None
            routed.append(f"{prefix}{net} on the port {prefix}{through}.{net}")
            return re.sub(rf"(?<![\w.$]){re.escape(prefix + net)}\b", f"{prefix}{through}.{net}", statement)

        def keep(match):
            statement = match.group(0)
            inside = set()
            if match.group(1) != unit.name:
                for tail in tails:
                    pattern = re.compile(rf"(?<![\w.$]){re.escape(tail)}\.([\w.]+)")
                    for rest in sorted(set(pattern.findall(statement))):
                        edited = None if "." in rest else route(f"{tail}.", rest, statement)
                        if edited is None:
                            inside.add(f"{tail}.{rest}")
                        else:
                            statement = edited
            else:
                instance = re.search(r"(\w+)\s*\(\s*\.", statement).group(1)
                bare = LITERAL.sub(" ", re.sub(r"\.\w+\s*\(", "(", statement))
                words = [word for word in re.findall(r"[A-Za-z_]\w*", bare)[3:] if word != instance]
                for word in sorted({word for word in words if word not in known and word not in KEYWORDS}):
                    edited = route("", word, statement)
                    if edited is None:
                        inside.add(word)
                    else:
                        statement = edited
            if not inside:
                return statement
            checker = statement.split()[2]
            dropped.append(f"{checker} ({name}): reaches {', '.join(sorted(inside)[:4])}")
            return "\n" * statement.count("\n")

        files.append(edited_copy(name, text, BIND.sub(keep, text), out / "checkers"))
    return files, dropped, routed


def edited_copy(name, original, text, folder):
    """The file to compile: name itself when unchanged, else a copy with the edits in folder."""
    if text == original:
        return name
    copy = folder / pathlib.Path(name).name
    copy.parent.mkdir(parents=True, exist_ok=True)
    copy.write_text(text)
    return str(copy)


def gate_testbench(unit, out, tb_files):
    """The testbench, with every read or write of the unit's internals (the injection hooks) turned into
    a fatal error, because the netlist has no such variables. A hook is either a case item of one
    statement ("name": statement;) or an assignment. Returns the files and the hooks replaced."""
    files = []
    hooks = []
    for name in tb_files:
        original = text = (ROOT / name).read_text()
        for path in unit.reach:
            inside = rf"u_dut\.{re.escape(path)}\."
            item = re.compile(rf'^([ \t]*"\w+":)[ \t]*([^;\n]*{inside}[^;\n]*);', re.M)
            target = re.compile(rf"({inside}[\w.\[\]+\-*: ]*?)\s*(?:\^=|\|=|&=|=(?!=))[^;]*;")

            def stop(match):
                hooks.append(f"{pathlib.Path(name).name}: {match.group(1).strip()}")
                return f'$fatal(1, "GATE {unit.name}: no access into the netlist");'

            def stop_item(match):
                hooks.append(f"{pathlib.Path(name).name}: {match.group(2).strip()}")
                return f'{match.group(1)} $fatal(1, "GATE {unit.name}: no access into the netlist");'

            text = item.sub(stop_item, text)
            text = target.sub(stop, text)
            if re.search(rf"u_dut\.{re.escape(path)}\.", text):
                raise RuntimeError(f"{name} still reaches into u_dut.{path}")
        files.append(edited_copy(name, original, text, out / "tb"))
    return files, hooks


def build_top(pairs, cells, out, config, verilator, log):
    """The default top-level testbench with each unit's RTL file left out and its netlist compiled in.
    pairs holds (unit, netlist) for every unit replaced."""
    import run_top
    import top_jobs

    flags = top_jobs.CONFIGS[config]
    if flags.get("flip"):
        raise RuntimeError("the gate build takes no flip configuration")
    replaced = {str(rtl_file(unit.name).relative_to(ROOT)) for unit, _ in pairs}
    listed = [line.strip() for line in (ROOT / "rtl" / "rzf.f").read_text().splitlines() if line.strip()]
    if replaced - set(listed):
        raise RuntimeError(f"{' '.join(sorted(replaced - set(listed)))} not in rtl/rzf.f")
    file_list = out / "rzf_gate.f"
    file_list.write_text("\n".join(str(ROOT / line) if not line.startswith("+") else line
                                   for line in listed if line not in replaced) + "\n")

    arguments, dirs, checkers = run_top.rtl_arguments()
    arguments = [str(file_list) if part == "rtl/rzf.f" else part for part in arguments]
    tb_files = run_top.TB_FILES
    notes = []
    for unit, gate in pairs:
        checkers, dropped, routed = gate_checkers(unit, gate, checkers, out)
        tb_files, hooks = gate_testbench(unit, out, tb_files)
        notes += [f"bind left out: {text}" for text in dropped] + [f"bind reads {text}" for text in routed]
        notes += [f"testbench hook disabled: {text}" for text in hooks]
    gates = [gate for _, gate in pairs]
    cells = verilator_cells(cells, gates) + macro_models(gates)
    obj = out / "obj"
    command = [
        verilator, "--binary", "--timing", "--assert", "--x-initial", "unique", "--timescale", "1ns/1ps",
        "--Mdir", str(obj), "--top-module", run_top.TB_TOP,
        f"-GRZF_HAS_FP8={flags['fp8']}", f"-GRZF_HAS_BIAS={flags['bias']}",
        f"-GRZF_HAS_SAFETY={flags['safety']}",
    ] + run_top.compile_options() + [
        "--hierarchical", "dv/tb/tb_hier.vlt", str(WAIVERS), "-Wno-SPECIFYIGN", "-Wno-UNOPTFLAT",
    ] + arguments + checkers + [str(gate) for gate in gates] + cells + tb_files
    key = " ".join(command)
    command[1:1] = ["--build-jobs", str(run_top.build_jobs())]
    binary = obj / f"V{run_top.TB_TOP}"
    inputs = [path for folder in dirs for path in folder.glob("*.v*")] + gates + [WAIVERS, FLOPS, MACROS]
    inputs += list((ROOT / "rtl" / "include").glob("*.vh")) + [ROOT / "dv" / "tb" / "tb_hier.vlt"]
    inputs += [ROOT / name for name in run_top.TB_FILES] + [ROOT / "dv" / "checkers" / pathlib.Path(name).name
                                                          for name in checkers]
    stamp = out / "command"
    if binary.is_file() and stamp.is_file() and stamp.read_text() == key \
            and all(path.stat().st_mtime < binary.stat().st_mtime for path in inputs):
        return binary, notes
    wait_for_memory(log)
    start = time.monotonic()
    stamp.unlink(missing_ok=True)
    if log_run(command, out / "build.log", cwd=ROOT) != 0 or not binary.is_file():
        raise RuntimeError(f"testbench build failed, see {out / 'build.log'}")
    stamp.write_text(key)
    notes.append(f"testbench built in {time.monotonic() - start:.0f} s")
    return binary, notes


def run_top_cases(binary, out, case_names, timeout, log):
    """Each case on the gate build, checked against the model as make test checks it."""
    import run_top

    known = {entry["name"]: entry for entry in run_top.load_cases("full")}
    missing = [name for name in case_names if name not in known]
    if missing:
        raise RuntimeError(f"no top-level case {' '.join(missing)}")
    args = types.SimpleNamespace(dut=[], timeout=timeout)
    passed = True
    lines = []
    for name in case_names:
        case, outcome = run_top.run_case(known[name], binary, out / "cases", args)
        summary = outcome.summary_line(case)
        log(f"    {summary}")
        passed = passed and outcome.passed
        lines += [summary] + [f"    {detail}" for detail in outcome.details[:12]]
    return passed, lines


# ----------------------------------------------------------------------------


def check_unit(unit, args, cells, log):
    out = pathlib.Path(args.build).resolve() / unit.name
    out.mkdir(parents=True, exist_ok=True)
    results = {}

    def step(name, action):
        start = time.monotonic()
        try:
            passed, lines = action()
        except (RuntimeError, ValueError, OSError, subprocess.SubprocessError) as error:
            passed, lines = False, [f"could not run: {error}"]
        results[name] = passed
        text = f"{unit.name} {name} {'PASS' if passed else 'FAIL'} ({time.monotonic() - start:.0f} s)"
        log(text)
        for line in lines:
            log(f"    {line}")
        with open(out / "result.txt", "a") as handle:
            handle.write(text + "\n" + "".join(f"    {line}\n" for line in lines))

    (out / "result.txt").write_text("")
    netlist = {}

    def synth():
        netlist["gate"] = prepare_netlist(unit, synthesize(unit, out), out)
        return True, [f"netlist {netlist['gate']}"]

    step("synth", synth)
    if not results["synth"]:
        results["xcheck"] = results["top"] = False
        return results, None
    step("xcheck", lambda: xcheck(unit, netlist["gate"], cells, out))
    if args.no_top or args.together:
        results["top"] = None
        return results, netlist["gate"]

    def top():
        binary, notes = build_top([(unit, netlist["gate"])], cells, out, "full", args.verilator, log)
        passed, lines = run_top_cases(binary, out, args.cases, args.timeout, log)
        return passed, notes + lines

    step(f"top {' '.join(args.cases)}", top)
    results["top"] = results.pop(f"top {' '.join(args.cases)}")
    return results, netlist["gate"]


def check_together(pairs, args, cells, log):
    """One top-level case with the netlists of every unit given in place of their RTL."""
    out = pathlib.Path(args.build).resolve() / "together"
    out.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    try:
        binary, notes = build_top(pairs, cells, out, "full", args.verilator, log)
        passed, lines = run_top_cases(binary, out, args.cases, args.timeout, log)
        lines = notes + lines
    except (RuntimeError, ValueError, OSError, subprocess.SubprocessError) as error:
        passed, lines = False, [f"could not run: {error}"]
    names = " ".join(unit.name for unit, _ in pairs)
    text = f"together ({names}) top {' '.join(args.cases)} {'PASS' if passed else 'FAIL'} ({time.monotonic() - start:.0f} s)"
    log(text)
    for line in lines:
        log(f"    {line}")
    (out / "result.txt").write_text(text + "\n" + "".join(f"    {line}\n" for line in lines))
    return passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="*", help="units of syn/gate/units.txt (default: all)")
    parser.add_argument("--build", default=str(ROOT / "build" / "gate"))
    parser.add_argument("--case", default="d32",
                        help="top-level cases, comma separated, on one build (default d32)")
    parser.add_argument("--no-top", action="store_true", help="synthesis and the X check only")
    parser.add_argument("--together", action="store_true",
                        help="one top-level case with every unit's netlist at once, not one per unit")
    parser.add_argument("--verilator", default=os.environ.get("VERILATOR", "verilator"))
    parser.add_argument("--timeout", type=int, default=1800, help="seconds for the top-level case")
    args = parser.parse_args()
    args.cases = [name for name in args.case.split(",") if name]
    if not args.cases:
        print("gate FAILED: no top-level case given")
        return 1

    known = read_units()
    names = args.units or list(known)
    unknown = [name for name in names if name not in known]
    if unknown:
        print(f"gate FAILED: not in {UNITS_FILE.name}: {' '.join(unknown)}")
        return 1
    try:
        cells = cell_models()
    except RuntimeError as error:
        print(f"gate FAILED: {error}")
        return 1
    build = pathlib.Path(args.build)
    build.mkdir(parents=True, exist_ok=True)

    def log(text):
        print(text, flush=True)

    rows = []
    pairs = []
    for name in names:
        results, gate = check_unit(known[name], args, cells, log)
        rows.append((name, results))
        if gate:
            pairs.append((known[name], gate))
    if args.together and not args.no_top:
        passed = check_together(pairs, args, cells, log) if pairs else False
        for _, results in rows:
            if results["synth"]:
                results["top"] = passed

    def word(value):
        return "not run" if value is None else "PASS" if value else "FAIL"

    together = " (all at once)" if args.together else ""
    table = [f"{'unit':16} {'synth':8} {'xcheck':8} top {' '.join(args.cases)}{together}"]
    table += [f"{name:16} {word(r['synth']):8} {word(r['xcheck']):8} {word(r['top'])}" for name, r in rows]
    (build / ("summary_together.txt" if args.together else "summary.txt")).write_text("\n".join(table) + "\n")
    print("\n".join(table))
    failed = [name for name, r in rows if not all(value in (True, None) for value in r.values())]
    if failed:
        print(f"gate FAILED: {' '.join(failed)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
