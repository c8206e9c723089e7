#!/usr/bin/env python3
"""Directed PE vectors: inputs from the case file, expected values from the reference model.

    pe_directed.py CASES OUT_DIR

writes dot4_directed.txt, score_pe_directed.txt and output_pe_directed.txt
into OUT_DIR, in the formats of the model's rzf_vectors.py.
"""

import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import rzf_arith as fa  # noqa: E402
from rzf_vectors import h8, p16_field, pack  # noqa: E402


def expand(spec, length, width):
    """A vector of `length` elements from a repeating fill and single-element overrides."""
    fill = [int(value, 16) for value in spec["fill"]]
    values = [fill[index % len(fill)] for index in range(length)]
    for index, value in spec.get("set", {}).items():
        values[int(index)] = int(value, 16)
    dtype = np.uint16 if width == 16 else np.uint32
    return np.array(values, dtype=dtype)


def dot4_line(case):
    a = np.array([int(value, 16) for value in case["a"]], dtype=np.uint16)
    b_raw = [int(value, 16) for value in case["b"]]
    kind = case["kind"]
    if kind == 0:
        b = np.array(b_raw, dtype=np.uint16)
        result = fa.dot4(*fa.bf16_products(a, b))
        field = pack(b, 16)
    elif kind == 1:
        b = np.array(b_raw, dtype=np.uint32) << 8
        result = fa.dot4(*fa.p16_products(b, a))
        field = pack(p16_field(b), 24)
    else:
        b = np.array(b_raw, dtype=np.uint32)
        result = fa.dot4(*fa.rounded_products(fa.bf16_to_f32(a), b))
        field = pack(b, 32)
    return f"{kind} {pack(a, 16)} {field} {h8(result)}"


def score_pe_line(case):
    d = case["d"]
    q = expand(case["q"], d, 16)
    k = expand(case["k"], d, 16)
    s = fa.scores(q[None], k[None])[0, 0]
    return f"{d:02x} {pack(q, 16)} {pack(k, 16)} {h8(s)}"


def output_pe_line(case):
    first = bool(case["first"])
    alpha = np.uint32(int(case["alpha"], 16))
    o_old = np.uint32(0) if first else np.uint32(int(case["o_old"], 16))
    p = expand(case["p"], 16, 32) << 8
    v = expand(case["v"], 16, 16)
    new = fa.output_pe(p[None], v.reshape(16, 1), np.array([alpha]), np.array([[o_old]]), np.array([first]))
    return f"{int(first)} {h8(alpha)} {h8(o_old)} {pack(p16_field(p), 24)} {pack(v, 16)} {h8(new[0, 0])}"


def main(argv):
    if len(argv) != 3:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    cases = json.loads(Path(argv[1]).read_text())
    out_dir = Path(argv[2])
    out_dir.mkdir(parents=True, exist_ok=True)
    for name, make in (("dot4", dot4_line), ("score_pe", score_pe_line), ("output_pe", output_pe_line)):
        lines = [f"# {case['note']}\n{make(case)}" for case in cases[name]]
        (out_dir / f"{name}_directed.txt").write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
