#!/usr/bin/env python3
"""Per-module netlists of a hierarchical Yosys netlist, for timing each module alone."""

import argparse
import os
import re
import sys

# Every module with a clk port is timed on its own. Inside it, a clocked
# submodule is cut off: its inputs become outputs of the module and its
# outputs become inputs, so that the port budgets of the timing script apply
# to them. Submodules without a clock are combinational and stay in place,
# so that paths through them are timed in full.

MODULE = re.compile(r"^module (\S+)\((.*)\);$")
PORT = re.compile(r"^  (input|output|inout) (?:\[(\d+):(\d+)\] )?(\S+);$")
INSTANCE = re.compile(r"^  (\\\S+ |[^\s\\]\S*) (\\\S+ |[^\s\\]\S*) \($")
CONNECTION = re.compile(r"^    \.(\S+)\((.*)\),?$")
CLOCK = "clk"


class NetlistError(Exception):
    pass


def parse(path):
    modules = {}
    current = None
    header = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if header is not None:
                header += line
                if not line.endswith(");"):
                    continue
                line, header = header, None
            elif current is None and line.startswith("module ") and not line.endswith(");"):
                header = line
                continue
            if current is None:
                if line.startswith("module "):
                    match = MODULE.match(line)
                    if not match:
                        raise NetlistError(f"{path}:{number}: unparsed module header")
                    current = {
                        "name": match.group(1),
                        "ports": [p.strip() for p in match.group(2).split(",") if p.strip()],
                        "directions": {},
                        "widths": {},
                        "lines": [],
                        "instances": [],
                    }
                continue
            if line == "endmodule":
                modules[current["name"]] = current
                current = None
                continue
            current["lines"].append(line)
            if match := PORT.match(line):
                name = match.group(4)
                current["directions"][name] = match.group(1)
                if match.group(2) is None:
                    current["widths"][name] = None
                else:
                    current["widths"][name] = (int(match.group(2)), int(match.group(3)))
            elif match := INSTANCE.match(line):
                current["instances"].append(
                    {
                        "type": match.group(1).strip(),
                        "name": match.group(2).strip(),
                        "first": len(current["lines"]) - 1,
                        "pins": {},
                    }
                )
            elif line.startswith("    .") and current["instances"]:
                match = CONNECTION.match(line)
                if not match:
                    raise NetlistError(f"{path}:{number}: unparsed connection")
                current["instances"][-1]["pins"][match.group(1)] = match.group(2)
            elif line == "  );" and current["instances"]:
                current["instances"][-1]["last"] = len(current["lines"]) - 1
    if current is not None:
        raise NetlistError(f"{path}: file ends inside module {current['name']}")
    return modules


def is_clocked(module):
    return CLOCK in module["directions"]


def instance_counts(modules, top):
    counts = {top: 1}
    order = []
    seen = set()

    def visit(name):
        if name in seen:
            return
        seen.add(name)
        for instance in modules[name]["instances"]:
            if instance["type"] in modules:
                visit(instance["type"])
        order.append(name)

    visit(top)
    for name in reversed(order):
        for instance in modules[name]["instances"]:
            if instance["type"] in modules:
                counts[instance["type"]] = counts.get(instance["type"], 0) + counts[name]
    return counts, order


def combinational_closure(modules, name, found):
    for instance in modules[name]["instances"]:
        child = instance["type"]
        if child in modules and not is_clocked(modules[child]) and child not in found:
            found.append(child)
            combinational_closure(modules, child, found)
    return found


def plain(name):
    return name[1:] if name.startswith("\\") else name


def render(module):
    return f"module {module['name']}({', '.join(module['ports'])});\n" + "\n".join(module["lines"]) + "\nendmodule\n"


def cut_module(modules, name, cut_map):
    """The module with its clocked submodules replaced by ports."""
    module = modules[name]
    skip = set()
    ports = list(module["ports"])
    declarations = []
    assigns = []
    for index, instance in enumerate(i for i in module["instances"] if i["type"] in modules and is_clocked(modules[i["type"]])):
        child = modules[instance["type"]]
        if "last" not in instance:
            raise NetlistError(f"{name}: instance {instance['name']} has no end")
        skip.update(range(instance["first"], instance["last"] + 1))
        for pin, expression in instance["pins"].items():
            if pin == CLOCK or not expression.strip():
                continue
            if pin not in child["directions"]:
                raise NetlistError(f"{name}: {instance['name']} connects unknown pin {pin}")
            port = f"cut{index}_{pin}"
            cut_map.append((name, port, plain(instance["name"]), pin))
            width = child["widths"][pin]
            range_text = "" if width is None else f"[{width[0]}:{width[1]}] "
            direction = child["directions"][pin]
            if direction == "input":
                declarations.append(f"  output {range_text}{port};")
                assigns.append(f"  assign {port} = {expression};")
            elif direction == "output":
                declarations.append(f"  input {range_text}{port};")
                assigns.append(f"  assign {expression} = {port};")
            else:
                raise NetlistError(f"{name}: {instance['name']} has inout pin {pin}")
            ports.append(port)
    lines = [line for number, line in enumerate(module["lines"]) if number not in skip]
    body = {"name": module["name"], "ports": ports, "lines": declarations + lines + assigns}
    return render(body)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("output")
    parser.add_argument("--top", required=True)
    args = parser.parse_args()

    modules = parse(args.netlist)
    if args.top not in modules:
        raise NetlistError(f"{args.netlist}: no module {args.top}")
    counts, order = instance_counts(modules, args.top)
    os.makedirs(args.output, exist_ok=True)

    timed = [name for name in order if is_clocked(modules[name]) or name == args.top]
    cut_map = []
    for name in timed:
        text = "".join(render(modules[child]) for child in reversed(combinational_closure(modules, name, [])))
        text += cut_module(modules, name, cut_map)
        with open(os.path.join(args.output, f"{name}.v"), "w") as handle:
            handle.write(text)

    with open(os.path.join(args.output, "modules.txt"), "w") as handle:
        for name in timed:
            handle.write(f"{name} {counts[name]}\n")
    with open(os.path.join(args.output, "cuts.txt"), "w") as handle:
        for entry in cut_map:
            handle.write(" ".join(entry) + "\n")
    inlined = [name for name in order if name not in timed]
    print(f"split: {len(timed)} timed modules, {len(inlined)} combinational modules timed inside them")


if __name__ == "__main__":
    try:
        main()
    except (NetlistError, OSError) as error:
        print(f"split FAILED: {error}", file=sys.stderr)
        sys.exit(1)
