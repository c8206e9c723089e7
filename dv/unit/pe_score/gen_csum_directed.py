#!/usr/bin/env python3
"""Directed checksum PE vectors, expected values from the reference model.

    gen_csum_directed.py OUT_DIR

writes OUT_DIR/score_checksum_directed.txt in the score_checksum.txt format
of rzf_vectors.py (d q x cs), each line after a '#' note.
"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import rzf_arith as fa  # noqa: E402
from rzf_vectors import h8, pack  # noqa: E402

ONE_BF16 = 0x3F80
ONE_F32 = 0x3F800000

# (note, d, q fill, q overrides, x fill, x overrides)
CASES = [
    ("ones", 32, [ONE_BF16], {}, [ONE_F32], {}),
    ("product overflows to +inf", 32, [ONE_BF16], {5: 0x7F00}, [ONE_F32], {5: 0x40800000}),
    ("product overflows to -inf", 32, [ONE_BF16], {9: 0xFF00}, [ONE_F32], {9: 0x40800000}),
    ("products of both infinite signs", 32, [ONE_BF16], {0: 0x7F00, 2: 0xFF00}, [ONE_F32], {0: 0x40800000, 2: 0x40800000}),
    ("product flushed below 2^-126", 32, [ONE_BF16], {3: 0x0D80}, [ONE_F32], {3: 0x10800000}),
    ("product rounds up to 2^-126", 32, [0x0000], {4: 0x3F01}, [0x00000000], {4: 0x00FE03F8}),
    ("product one ulp below 2^-126 is flushed", 32, [0x0000], {4: 0x3F7F}, [0x00000000], {4: 0x00808080}),
    ("rounding carries into the exponent", 32, [0x0000], {1: 0x3F81}, [0x00000000], {1: 0x3FFE03F8}),
    ("ties with an odd kept bit round up", 48, [0x3FC0], {}, [0x3F800001], {}),
    ("ties with an even kept bit stay", 48, [0x3FC0], {}, [0x3F800003], {}),
    ("q NaN", 32, [ONE_BF16], {7: 0x7FC1}, [ONE_F32], {}),
    ("x NaN", 32, [ONE_BF16], {}, [ONE_F32], {8: 0x7FC00000}),
    ("q infinite times x zero", 32, [ONE_BF16], {6: 0x7F80}, [ONE_F32], {6: 0x00000000}),
    ("x infinite times q zero", 32, [ONE_BF16], {6: 0x8000}, [ONE_F32], {6: 0xFF800000}),
    ("x infinite times q denormal", 32, [ONE_BF16], {6: 0x0041}, [ONE_F32], {6: 0x7F800000}),
    ("q infinite", 64, [ONE_BF16], {33: 0xFF80}, [ONE_F32], {}),
    ("q denormal reads as zero", 32, [0x0003], {}, [0x4B000000], {}),
    ("negative zero products only", 32, [0x8000], {}, [ONE_F32], {}),
    ("exact cancellation", 32, [ONE_BF16, 0xBF80], {}, [0x3FA00001], {}),
    ("small terms truncated beside a large one", 32, [ONE_BF16], {0: 0x4B00}, [0x33800001], {0: 0x4B000001}),
    ("spread of exponents", 128, [0x3F80, 0x3000, 0x4700, 0xB900], {}, [0x3F800001, 0x2F000003, 0x4E800005, 0xBC000007], {}),
    ("largest finite products", 32, [0x7F7F], {}, [0x3F7FFFFF], {}),
]


def expand(fill, overrides, length, dtype):
    values = [fill[index % len(fill)] for index in range(length)]
    for index, value in overrides.items():
        values[index] = value
    return np.array(values, dtype=dtype)


def main(argv):
    if len(argv) != 2:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    out_dir = Path(argv[1])
    out_dir.mkdir(parents=True, exist_ok=True)
    lines = []
    for note, d, q_fill, q_set, x_fill, x_set in CASES:
        q = expand(q_fill, q_set, d, np.uint16)
        x = expand(x_fill, x_set, d, np.uint32)
        product, exponent = fa.rounded_products(fa.bf16_to_f32(q), x)
        cs = fa.score_schedule(product, exponent)
        lines.append(f"# {note}\n{d:02x} {pack(q, 16)} {pack(x, 32)} {h8(cs)}")
    (out_dir / "score_checksum_directed.txt").write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
