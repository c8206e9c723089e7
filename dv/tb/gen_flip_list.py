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
# the path below rzf_top and the flop name; the first match of each row is taken. A pick
# that names an unpacked array is flipped one element at a time (+flip_element)
DEFAULT_PICKS = [
    ("score_acc", r"^u_score\.g_row\[3\]\.g_key\[5\]\.u_pe\.u_acc$", r"^out_sum$"),
    ("out_acc", r"^u_out\.g_row\[2\]\.g_col\[7\]\.u_pe\.u_acc$", r"^out_sum$"),
    ("softmax_main_state", r"^u_softmax(\.u_main[a-z_]*)?$", r"^sm_m_new_s6$"),
    ("softmax_shadow_state", r"^u_softmax(\.g_[a-z_]*)?\.u_shadow[a-z_]*$", r"^sm_m_new_s6$"),
    ("config_deadline_margin", r"^u_regs$", r"^deadline_margin$"),
    ("score_q_parity", r"^u_score\.u_stage$", r"^g_row\[3\]\.g_par\.sa_feed_par$"),
    ("tile_sum_copy_a", r"^u_rdma\.g_sum\.u_sum\.u_copy_a$", r"^s3_sum$"),
    ("score_k_operand", r"^u_score\.u_kregs$", r"^sa_kreg$"),
    ("score_q_operand", r"^u_score\.u_stage$", r"^sa_feed_q$"),
    ("out_pbuf_p", r"^u_out\.u_pbuf$", r"^oa_pb_data$"),
    ("out_pbuf_alpha", r"^u_out\.u_pbuf$", r"^oa_pb_alpha$"),
    ("out_p_operand", r"^u_out\.u_pbuf$", r"^oa_drv_p_r$"),
    ("tile_ksum_copy_a", r"^u_rdma\.g_sum\.u_sum\.u_copy_a$", r"^ksum$"),
    ("tile_vsum_copy_a", r"^u_rdma\.g_sum\.u_sum\.u_copy_a$", r"^vsum$"),
    ("rdma_write_data", r"^u_rdma(\.u_write)?$", r"^dw_data$"),
    ("rdma_write_addr", r"^u_rdma(\.u_write)?$", r"^dw_addr$"),
    ("rdma_tracker_dest", r"^u_rdma(\.u_rdata)?\.u_unpack$", r"^tk_dest$"),
    ("rdma_tracker_dest_row", r"^u_rdma(\.u_rdata)?\.u_unpack$", r"^tk_dest_row$"),
    ("spad_bank_addr", r"^u_spad\.u_banks$", r"^bank_addr_s1$"),
    ("spad_q_addr", r"^u_spad(\.u_rdpath)?$", r"^q_addr_s1$"),
    ("spad_k_addr", r"^u_spad(\.u_rdpath)?$", r"^k_addr_s1$"),
    ("spad_o_rdata", r"^u_spad\.u_banks\.g_ecc\[16\]\.u_bank$", r"^bank_rdata_s2$"),
    ("rdma_r_data", r"^u_rdma\.u_rdata\.u_r_skid\.u_skid$", r"^skid_out_data$"),
    ("rdma_r_sum_data", r"^u_rdma\.u_rdata\.g_split\.u_sum_skid\.u_skid$", r"^skid_out_data$"),
    ("spad_q_bank_word", r"^u_spad\.u_banks\.g_ecc\[0\]\.u_bank$", r"^bank_rdata_s2$"),
    ("spad_kv_bank_word", r"^u_spad\.u_banks\.g_ecc\[8\]\.u_bank$", r"^bank_rdata_s2$"),
    ("spad_o_bank_word", r"^u_spad\.u_banks\.g_ecc\[16\]\.u_bank$", r"^bank_rdata_s2$"),
    ("seq_main_drain_row_pos", r"^u_seq\.u_main_seq\.u_drain$", r"^drn_row_pos$"),
    ("seq_main_drain_head", r"^u_seq\.u_main_seq\.u_drain$", r"^drn_head$"),
    ("seq_main_fill_tile", r"^u_seq\.u_main_seq\.u_fill$", r"^fill_tile$"),
    ("seq_main_fill_buf", r"^u_seq\.u_main_seq\.u_fill$", r"^fill_buf$"),
    ("tile_kabs_copy_b", r"^u_rdma\.g_sum\.u_sum\.u_copy_b$", r"^kabs$"),
    ("tile_kabs_copy_a", r"^u_rdma\.g_sum\.u_sum\.u_copy_a$", r"^kabs$"),
    ("tile_ksum_copy_b", r"^u_rdma\.g_sum\.u_sum\.u_copy_b$", r"^ksum$"),
    ("seq_in_delay", r"^u_seq\.g_pair\.u_in_delay$", r"^delay_stage$"),
    ("seq_pair_drain_wait_seen", r"^u_seq$", r"^g_pair\.drn_wait_seen$"),
    ("seq_pair_record_drain_wait", r"^u_seq$", r"^g_pair\.rec_drn_wait$"),
    ("seq_fill_release_count", r"^u_seq\.g_pair\.u_fill_release$", r"^rel_count$"),
    ("seq_fill_release_passed", r"^u_seq\.g_pair\.u_fill_release$", r"^rel_passed$"),
    ("seq_drain_release_count", r"^u_seq\.g_pair\.u_drn_release$", r"^rel_count$"),
    ("seq_drain_release_due", r"^u_seq\.g_pair\.u_drn_release$", r"^rel_due$"),
    ("spad_k_slot", r"^u_spad(\.u_rdpath)?$", r"^k_slot_s2$"),
    ("spad_v_slot", r"^u_spad(\.u_rdpath)?$", r"^v_slot_s2$"),
    ("score_bias_pair", r"^u_score\.g_bias\.u_bias$", r"^sa_br_pair$"),
    ("out_o_write_addr", r"^u_out$", r"^o_wr_addr$"),
    ("out_o_write_en", r"^u_out$", r"^o_wr_en$"),
    ("out_ca_write_row", r"^u_out\.g_safety\.u_check$", r"^ca_wr_row$"),
    ("seq_cmp_group", r"^u_seq\.g_pair\.u_cmp$", r"^cmp_group_s1$"),
    ("rdma_kv_cmp_group", r"^u_rdma\.u_issue\.u_kv_stream\.u_plan\.g_pair\.u_cmp$", r"^cmp_group_s1$"),
    ("rdma_q_cmp_group", r"^u_rdma\.u_issue\.u_q_stream\.u_plan\.g_pair\.u_cmp$", r"^cmp_group_s1$"),
    ("wdma_cmp_group", r"^u_wdma\.u_addr_pair\.g_pair\.u_cmp$", r"^cmp_group_s1$"),
    ("softmax_cmp_group", r"^u_softmax\.g_pair\.u_cmp$", r"^cmp_group_s1$"),
    ("norm_cmp_group", r"^u_norm\.g_pair\.u_cmp$", r"^cmp_group_s1$"),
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
    widths, arrays = {}, {}

    def visit(node):
        if node.get("type") == "BASICDTYPE" and "range" in node:
            match = re.match(r"(\d+):(\d+)", node["range"])
            if match:
                widths[node["addr"]] = abs(int(match.group(1)) - int(match.group(2))) + 1
        elif node.get("type") == "BASICDTYPE":
            widths[node["addr"]] = 1
        elif node.get("type") == "UNPACKARRAYDTYPE":
            arrays[node["addr"]] = node

    walk(tree.get("miscsp", []), visit)
    walk(tree.get("modulesp", []), visit)
    return widths, arrays


def array_shape(dtype, widths, arrays):
    """Index ranges and element width of an unpacked array type, outermost first."""
    ranges = []
    while dtype in arrays:
        match = re.match(r"\[(\d+):(\d+)\]", arrays[dtype].get("declRange", ""))
        if not match:
            return None
        first, last = int(match.group(1)), int(match.group(2))
        ranges.append(range(first, last + 1) if first <= last else range(first, last - 1, -1))
        dtype = arrays[dtype].get("refDTypep")
    width = widths.get(dtype)
    return (ranges, width) if ranges and width else None


def module_flops(module, widths, arrays):
    """Variables written by non-blocking assignments in a module body: flops by name and width,
    and unpacked arrays written element by element, by name and shape. A variable declared in a
    generate block is named with the block's path."""
    declared, targets, array_targets = {}, set(), set()

    def base_var(node):
        while isinstance(node, dict) and node.get("type") in ("ARRAYSEL", "SEL"):
            inner = node.get("fromp")
            node = inner[0] if isinstance(inner, list) and inner else None
        return node.get("varp") if isinstance(node, dict) and node.get("type") == "VARREF" else None

    def visit(node, path):
        if node.get("type") == "VAR":
            declared[node["addr"]] = (f"{path}.{node['name']}" if path else node["name"], node.get("dtypep"))
        elif node.get("type") == "ASSIGNDLY":
            lhs = node.get("lhsp")
            if isinstance(lhs, list) and lhs and lhs[0].get("type") == "VARREF":
                targets.add(lhs[0].get("varp"))
            elif isinstance(lhs, list) and lhs and lhs[0].get("type") in ("ARRAYSEL", "SEL"):
                target = base_var(lhs[0])
                if target:
                    array_targets.add(target)

    # Stop at child instances, whose flops belong to their own module
    def visit_body(node, path):
        if isinstance(node, dict):
            visit(node, path)
            if node.get("type") == "CELL":
                return
            path = block_path(node, path)
            for value in node.values():
                if isinstance(value, (list, dict)):
                    visit_body(value, path)
        elif isinstance(node, list):
            for item in node:
                visit_body(item, path)

    visit_body(module.get("stmtsp", []), "")
    flops, shapes = {}, {}
    for addr in targets:
        name, dtype = declared.get(addr, (None, None))
        if name and widths.get(dtype):
            flops[name] = widths[dtype]
    for addr in array_targets:
        name, dtype = declared.get(addr, (None, None))
        shape = array_shape(dtype, widths, arrays) if name else None
        if shape:
            shapes[name] = shape
    return flops, shapes


def block_path(node, path):
    """The hierarchical path inside a named generate block; a loop's outer block adds nothing,
    because each of its iterations is a block named with its index."""
    if node.get("type") != "GENBLOCK" or not node.get("name"):
        return path
    name = node["name"]
    indexed = [item for item in node.get("stmtsp", []) or []
               if isinstance(item, dict) and item.get("type") == "GENBLOCK"
               and item.get("name", "").startswith(name + "[")]
    if indexed:
        return path
    return f"{path}.{name}" if path else name


def instances(module, modules, prefix, types, out, out_arrays, depth=0):
    """Every (path, flop, width) below an instance, with generate blocks in the path, and every
    (path, array, shape) in out_arrays."""
    flops, arrays = module_flops(module, *types)
    for name, width in sorted(flops.items()):
        out.append((prefix, name, width))
    for name, shape in sorted(arrays.items()):
        out_arrays.append((prefix, name, shape))

    def visit_children(node, path):
        if isinstance(node, dict):
            kind = node.get("type")
            if kind == "CELL":
                child = modules.get(node.get("modName"))
                if child is not None and depth < 16:
                    instances(child, modules, f"{path}.{node['name']}" if path else node["name"], types, out,
                              out_arrays, depth + 1)
                return
            path = block_path(node, path)
            for value in node.values():
                if isinstance(value, (list, dict)):
                    visit_children(value, path)
        elif isinstance(node, list):
            for item in node:
                visit_children(item, path)

    visit_children(module.get("stmtsp", []), prefix)


def element_indices(ranges):
    """Index tuples of every element in row-major order, which numbers +flip_element."""
    indices = [()]
    for span in ranges:
        indices = [index + (value,) for index in indices for value in span]
    return indices


# Arrays of the RAM model over this size are placed as RAM macros, not flops (the RAM wrapper's
# threshold); every other array that a module writes element by element is a register file of flops
RAM_MODEL = "rzf_sram_1p_model"
RAM_MACRO_MIN_BITS = 4097


def scoped_flops(module, types):
    """Flops of a module body as (generate path, name, width, shape), each named where it is declared;
    shape is None for a plain flop, and (index ranges, element width) for an unpacked array."""
    widths, arrays = types
    declared, targets = {}, set()

    def target_of(lhs):
        while isinstance(lhs, dict) and lhs.get("type") in ("SEL", "ARRAYSEL"):
            lhs = (lhs.get("fromp") or [None])[0]
        return lhs.get("varp") if isinstance(lhs, dict) and lhs.get("type") == "VARREF" else None

    def visit(node, path):
        if isinstance(node, dict):
            kind = node.get("type")
            if kind == "CELL":
                return
            if kind == "VAR":
                declared[node["addr"]] = (path, node["name"], node.get("dtypep"))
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
    found = []
    for addr in targets:
        if addr not in declared:
            continue
        path, name, dtype = declared[addr]
        if widths.get(dtype):
            found.append((path, name, widths[dtype], None))
        elif dtype in arrays:
            shape = array_shape(dtype, widths, arrays)
            if shape is None:
                raise ValueError(f"array {path}.{name} of module {module.get('name')} has a shape that is not parsed")
            found.append((path, name, shape[1], shape))
    return sorted(found, key=lambda item: item[:3])


def array_bits(shape):
    ranges, width = shape
    count = width
    for span in ranges:
        count *= len(span)
    return count


def all_instances(module, modules, prefix, types, out, skip=(), depth=0, cells=None):
    """Every (path, flop, width) below an instance, with the generate blocks of both in the path, leaving
    out the instances of the modules in skip. An array of flops is listed element by element
    (name[i][j]); the RAM model's macro arrays are left out. cells collects (instance path, module)."""
    for path, name, width, shape in scoped_flops(module, types):
        where = f"{prefix}.{path}" if prefix and path else prefix or path
        if shape is None:
            out.append((where, name, width))
        elif not (module.get("name", "").startswith(RAM_MODEL) and array_bits(shape) >= RAM_MACRO_MIN_BITS):
            for element in element_indices(shape[0]):
                out.append((where, name + "".join(f"[{value}]" for value in element), width))

    def visit_children(node, path):
        if isinstance(node, dict):
            kind = node.get("type")
            if kind == "CELL":
                child = modules.get(node.get("modName"))
                where = f"{path}.{node['name']}" if path else node["name"]
                if cells is not None:
                    cells.append((where, node.get("modName")))
                if child is not None and depth < 16 and node.get("modName") not in skip:
                    all_instances(child, modules, where, types, out, skip, depth + 1, cells)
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
    parser.add_argument("--cells", help="with --all, also write every instance path and its module to this file")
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
    types = type_widths(tree)
    flops, arrays = [], []
    instances(modules["rzf_top"], modules, "", types, flops, arrays)
    if args.all:
        scoped, cells = [], []
        all_instances(modules["rzf_top"], modules, "", types, scoped, set(args.skip_module), cells=cells)
        if args.cells:
            with open(args.cells, "w") as handle:
                for where, module_name in cells:
                    handle.write(f"{where} {module_name}\n")
        with open(args.all, "w") as handle:
            for prefix, name, width in scoped:
                handle.write(f"{prefix + '.' if prefix else ''}{name} {width}\n")

    picks, missing = [], []
    for label, instance, flop in DEFAULT_PICKS:
        found = next(((prefix, name, width, [()]) for prefix, name, width in flops
                      if re.search(instance, prefix) and re.search(flop, name)), None)
        if found is None:
            found = next(((prefix, name, shape[1], element_indices(shape[0])) for prefix, name, shape in arrays
                          if re.search(instance, prefix) and re.search(flop, name)), None)
        if found is None:
            missing.append(label)
        else:
            picks.append((label, *found))

    lines = [
        "// Generated by dv/tb/gen_flip_list.py from the design's hierarchy; do not edit",
        "// flops: " + ", ".join(f"{index} {label}" for index, (label, *_rest) in enumerate(picks)),
        "`define RZF_TB_FLIP_ELEMENTS",
        f"localparam int FLIP_FLOPS = {len(picks)};",
        "",
        "function automatic string flip_name(int index);",
        "  case (index)",
    ]
    for index, (label, prefix, name, width, elements) in enumerate(picks):
        lines.append(f'    {index}: return "{prefix}.{name}";')
    lines += ['    default: return "";', "  endcase", "endfunction", "",
              "// Width of one element; an array's elements are numbered row-major from 0",
              "function automatic int flip_width(int index);", "  case (index)"]
    for index, (label, prefix, name, width, elements) in enumerate(picks):
        lines.append(f"    {index}: return {width};")
    lines += ["    default: return 0;", "  endcase", "endfunction", "",
              "function automatic int flip_elements(int index);", "  case (index)"]
    for index, (label, prefix, name, width, elements) in enumerate(picks):
        lines.append(f"    {index}: return {len(elements)};")
    lines += ["    default: return 0;", "  endcase", "endfunction", ""]
    lines += [f"localparam int FLIP_SAMPLE_BITS = {max(width for _, _, _, width, _ in picks)};", "",
              "// Value of one element, for a flip that waits for the flop to take a new value",
              "function automatic logic [FLIP_SAMPLE_BITS-1:0] flip_sample(int index, int element);",
              "  case (index)"]
    for index, (label, prefix, name, width, elements) in enumerate(picks):
        if elements == [()]:
            lines.append(f"    {index}: return FLIP_SAMPLE_BITS'(u_dut.{prefix}.{name});")
        else:
            lines.append(f"    {index}:")
            lines.append("      case (element)")
            for position, element in enumerate(elements):
                target = f"u_dut.{prefix}.{name}" + "".join(f"[{value}]" for value in element)
                lines.append(f"        {position}: return FLIP_SAMPLE_BITS'({target});")
            lines.append("        default: return '0;")
            lines.append("      endcase")
    lines += ["    default: return '0;", "  endcase", "endfunction", "",
              "task automatic flip_read(int index, int element, output logic [FLIP_SAMPLE_BITS-1:0] value);",
              "  value = flip_sample(index, element);", "endtask", ""]
    for index, (label, prefix, name, width, elements) in enumerate(picks):
        lines.append(f"logic [{width - 1}:0] flip_value_{index};")
    lines += ["",
              "// Called just after a clock edge: the flop holds the flipped value until the next edge,",
              "// which samples it and then updates the flop as usual. For an array, bit_index counts",
              "// through the elements, element e bit b at e * flip_width + b",
              "task automatic flip_force(int index, int bit_index);", "  case (index)"]
    for index, (label, prefix, name, width, elements) in enumerate(picks):
        lines.append(f"    {index}: begin")
        if elements == [()]:
            lines += force_lines(f"u_dut.{prefix}.{name}", width, index, "bit_index", "      ")
        else:
            lines.append(f"      case (bit_index / {width})")
            for position, element in enumerate(elements):
                target = f"u_dut.{prefix}.{name}" + "".join(f"[{value}]" for value in element)
                lines.append(f"        {position}: begin")
                lines += force_lines(target, width, index, f"bit_index % {width}", "          ")
                lines.append("        end")
            lines.append("        default: fail($sformatf(\"no element %0d in flip %0d\", "
                         f"bit_index / {width}, index));")
            lines.append("      endcase")
        lines.append("    end")
    lines += ["    default: fail($sformatf(\"no flop %0d in the flip list\", index));", "  endcase", "endtask", ""]
    pathlib.Path(args.out).write_text("\n".join(lines) + "\n")
    for label, prefix, name, width, elements in picks:
        count = f" x {len(elements)}" if elements != [()] else ""
        print(f"{label}: {prefix}.{name} [{width}]{count}")
    for label in missing:
        print(f"{label}: no flop matches", file=sys.stderr)
    return 1 if missing else 0


def force_lines(target, width, index, bit, indent):
    return [f"{indent}flip_value_{index} = {target} ^ ({width}'(1) << ({bit}));",
            f"{indent}force {target} = flip_value_{index};",
            f"{indent}#(2 * HALF_PERIOD - 2 * DRIVE_SKEW);",
            f"{indent}release {target};"]


if __name__ == "__main__":
    sys.exit(main())
