#!/usr/bin/env python3
"""Flop list of rzf_top for the testbench bit-flip injector, from Verilator's JSON dump of the design."""

import argparse
import json
import pathlib
import re
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]

# Flops the injector can reach: (label, instance pattern, flop pattern), matched against
# the path below rzf_top and the flop name; the first match of each row is taken
DEFAULT_PICKS = [
    ("score_acc", r"^u_score\.g_row\[3\]\.g_key\[5\]\.u_pe\.u_acc$", r"^out_sum$"),
    ("out_acc", r"^u_out\.g_row\[2\]\.g_col\[7\]\.u_pe\.u_acc$", r"^out_sum$"),
    ("softmax_main_state", r"^u_softmax(\.u_main[a-z_]*)?$", r"^sm_m_new_s6$"),
    ("softmax_shadow_state", r"^u_softmax(\.g_[a-z_]*)?\.u_shadow[a-z_]*$", r"^sm_m_new_s6$"),
    ("config_deadline_margin", r"^u_regs$", r"^deadline_margin$"),
    ("score_q_parity", r"^u_score\.u_stage$", r"^sa_feed_par$"),
    ("tile_sum_copy_a", r"^u_rdma\.g_sum\.u_sum\.u_copy_a$", r"^s3_sum$"),
]


def dump_json(rtl_root, params, out):
    dirs = sorted({path.parent for path in (rtl_root / "rtl").glob("*/*.v")} - {rtl_root / "rtl" / "include"})
    command = ["verilator", "--json-only", "--json-only-output", str(out), "--Mdir", str(out.parent / "obj"),
               "--top-module", "rzf_top",
               "-Wno-fatal", "-Wno-lint", "-Wno-style", "+incdir+rtl/include"]
    for folder in dirs:
        command += ["-y", str(folder.relative_to(rtl_root)), f"+incdir+{folder.relative_to(rtl_root)}"]
    command += [f"-G{name}={value}" for name, value in params.items()]
    command += [str(next((rtl_root / "rtl").glob("*/rzf_top.v")).relative_to(rtl_root))]
    subprocess.run(command, cwd=rtl_root, check=True, stdout=subprocess.DEVNULL)


def walk(node, visit):
    if isinstance(node, dict):
        visit(node)
        for value in node.values():
            if isinstance(value, (list, dict)):
                walk(value, visit)
    elif isinstance(node, list):
        for item in node:
            walk(item, visit)


def type_widths(tree):
    widths = {}

    def visit(node):
        if node.get("type") == "BASICDTYPE" and "range" in node:
            match = re.match(r"(\d+):(\d+)", node["range"])
            if match:
                widths[node["addr"]] = abs(int(match.group(1)) - int(match.group(2))) + 1
        elif node.get("type") == "BASICDTYPE":
            widths[node["addr"]] = 1

    walk(tree.get("miscsp", []), visit)
    walk(tree.get("modulesp", []), visit)
    return widths


def module_flops(module, widths):
    """Names and widths of the variables written by non-blocking assignments in a module body."""
    declared, targets = {}, set()

    def visit(node):
        if node.get("type") == "VAR":
            declared[node["name"]] = widths.get(node.get("dtypep"))
        elif node.get("type") == "ASSIGNDLY":
            lhs = node.get("lhsp")
            if isinstance(lhs, list) and lhs and lhs[0].get("type") == "VARREF":
                targets.add(lhs[0]["name"])

    # Stop at child instances, whose flops belong to their own module
    def visit_body(node):
        if isinstance(node, dict):
            visit(node)
            if node.get("type") == "CELL":
                return
            for value in node.values():
                if isinstance(value, (list, dict)):
                    visit_body(value)
        elif isinstance(node, list):
            for item in node:
                visit_body(item)

    visit_body(module.get("stmtsp", []))
    return {name: declared.get(name) for name in targets if declared.get(name)}


def instances(module, modules, prefix, widths, out, depth=0):
    """Every (path, flop, width) below an instance, with generate blocks in the path."""
    for name, width in sorted(module_flops(module, widths).items()):
        out.append((prefix, name, width))

    def visit_children(node, path):
        if isinstance(node, dict):
            kind = node.get("type")
            if kind == "CELL":
                child = modules.get(node.get("modName"))
                if child is not None and depth < 16:
                    instances(child, modules, f"{path}.{node['name']}" if path else node["name"], widths, out,
                              depth + 1)
                return
            if kind == "GENBLOCK" and node.get("name"):
                name = node["name"]
                indexed = [item for item in node.get("stmtsp", []) or []
                           if isinstance(item, dict) and item.get("type") == "GENBLOCK"
                           and item.get("name", "").startswith(name + "[")]
                if not indexed:
                    path = f"{path}.{name}" if path else name
            for value in node.values():
                if isinstance(value, (list, dict)):
                    visit_children(value, path)
        elif isinstance(node, list):
            for item in node:
                visit_children(item, path)

    visit_children(module.get("stmtsp", []), prefix)


def scoped_flops(module, widths):
    """Flops of a module body as (generate path, name, width), each named where it is declared."""
    declared, targets = {}, set()

    def target_of(lhs):
        while isinstance(lhs, dict) and lhs.get("type") == "SEL":
            lhs = (lhs.get("fromp") or [None])[0]
        return lhs.get("varp") if isinstance(lhs, dict) and lhs.get("type") == "VARREF" else None

    def visit(node, path):
        if isinstance(node, dict):
            kind = node.get("type")
            if kind == "CELL":
                return
            if kind == "VAR":
                declared[node["addr"]] = (path, node["name"], widths.get(node.get("dtypep")))
            elif kind == "ASSIGNDLY":
                lhs = node.get("lhsp")
                if isinstance(lhs, list) and lhs:
                    targets.add(target_of(lhs[0]))
            elif kind == "GENBLOCK" and node.get("name"):
                name = node["name"]
                indexed = [item for item in node.get("stmtsp", []) or []
                           if isinstance(item, dict) and item.get("type") == "GENBLOCK"
                           and item.get("name", "").startswith(name + "[")]
                if not indexed:
                    path = f"{path}.{name}" if path else name
            for value in node.values():
                if isinstance(value, (list, dict)):
                    visit(value, path)
        elif isinstance(node, list):
            for item in node:
                visit(item, path)

    visit(module.get("stmtsp", []), "")
    return sorted(declared[addr] for addr in targets if addr in declared and declared[addr][2])


def all_instances(module, modules, prefix, widths, out, skip=(), depth=0):
    """Every (path, flop, width) below an instance, with the generate blocks of both in the path, leaving
    out the instances of the modules in skip."""
    for path, name, width in scoped_flops(module, widths):
        out.append((f"{prefix}.{path}" if prefix and path else prefix or path, name, width))

    def visit_children(node, path):
        if isinstance(node, dict):
            kind = node.get("type")
            if kind == "CELL":
                child = modules.get(node.get("modName"))
                if child is not None and depth < 16 and node.get("modName") not in skip:
                    all_instances(child, modules, f"{path}.{node['name']}" if path else node["name"], widths, out,
                                  skip, depth + 1)
                return
            if kind == "GENBLOCK" and node.get("name"):
                name = node["name"]
                indexed = [item for item in node.get("stmtsp", []) or []
                           if isinstance(item, dict) and item.get("type") == "GENBLOCK"
                           and item.get("name", "").startswith(name + "[")]
                if not indexed:
                    path = f"{path}.{name}" if path else name
            for value in node.values():
                if isinstance(value, (list, dict)):
                    visit_children(value, path)
        elif isinstance(node, list):
            for item in node:
                visit_children(item, path)

    visit_children(module.get("stmtsp", []), prefix)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl-root", default=str(ROOT), help="tree whose rtl/ is read")
    parser.add_argument("--json", help="an existing dump instead of running Verilator")
    parser.add_argument("--all", help="also write every flop of the design to this file")
    parser.add_argument("--skip-module", action="append", default=[],
                        help="leave the instances of this module out of the --all list")
    parser.add_argument("--out", default=str(ROOT / "dv" / "tb" / "tb_flip_list.svh"))
    parser.add_argument("-G", dest="params", action="append", default=["RZF_HAS_FP8=1", "RZF_HAS_BIAS=1",
                                                                       "RZF_HAS_SAFETY=1"])
    args = parser.parse_args()

    params = dict(item.split("=", 1) for item in args.params)
    with tempfile.TemporaryDirectory() as scratch:
        path = pathlib.Path(args.json) if args.json else pathlib.Path(scratch) / "rzf_top.json"
        if not args.json:
            dump_json(pathlib.Path(args.rtl_root).resolve(), params, path)
        tree = json.loads(path.read_text())
    modules = {module["name"]: module for module in tree["modulesp"]}
    widths = type_widths(tree)
    flops = []
    instances(modules["rzf_top"], modules, "", widths, flops)
    if args.all:
        scoped = []
        all_instances(modules["rzf_top"], modules, "", widths, scoped, set(args.skip_module))
        with open(args.all, "w") as handle:
            for prefix, name, width in scoped:
                handle.write(f"{prefix + '.' if prefix else ''}{name} {width}\n")

    picks, missing = [], []
    for label, instance, flop in DEFAULT_PICKS:
        found = next(((prefix, name, width) for prefix, name, width in flops
                      if re.search(instance, prefix) and re.search(flop, name)), None)
        if found is None:
            missing.append(label)
        else:
            picks.append((label, *found))

    lines = [
        "// Generated by dv/tb/gen_flip_list.py from the design's hierarchy; do not edit",
        "// flops: " + ", ".join(f"{index} {label}" for index, (label, *_rest) in enumerate(picks)),
        f"localparam int FLIP_FLOPS = {len(picks)};",
        "",
        "function automatic string flip_name(int index);",
        "  case (index)",
    ]
    for index, (label, prefix, name, width) in enumerate(picks):
        lines.append(f'    {index}: return "{prefix}.{name}";')
    lines += ['    default: return "";', "  endcase", "endfunction", "",
              "function automatic int flip_width(int index);", "  case (index)"]
    for index, (label, prefix, name, width) in enumerate(picks):
        lines.append(f"    {index}: return {width};")
    lines += ["    default: return 0;", "  endcase", "endfunction", ""]
    for index, (label, prefix, name, width) in enumerate(picks):
        lines.append(f"logic [{width - 1}:0] flip_value_{index};")
    lines += ["",
              "// Called just after a clock edge: the flop holds the flipped value until the next edge,",
              "// which samples it and then updates the flop as usual",
              "task automatic flip_force(int index, int bit_index);", "  case (index)"]
    for index, (label, prefix, name, width) in enumerate(picks):
        target = f"u_dut.{prefix}.{name}"
        lines.append(f"    {index}: begin")
        lines.append(f"      flip_value_{index} = {target} ^ ({width}'(1) << bit_index);")
        lines.append(f"      force {target} = flip_value_{index};")
        lines.append("      #(2 * HALF_PERIOD - 2 * DRIVE_SKEW);")
        lines.append(f"      release {target};")
        lines.append("    end")
    lines += ["    default: fail($sformatf(\"no flop %0d in the flip list\", index));", "  endcase", "endtask", ""]
    pathlib.Path(args.out).write_text("\n".join(lines) + "\n")
    for label, prefix, name, width in picks:
        print(f"{label}: {prefix}.{name} [{width}]")
    for label in missing:
        print(f"{label}: no flop matches", file=sys.stderr)
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
