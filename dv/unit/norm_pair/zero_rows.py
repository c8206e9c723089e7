#!/usr/bin/env python3
"""Normalizer rows with an all-zero O (zero V rows), from the reference model."""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from rzf_vectors import HEAD_DIMS, normalizer_row_line  # noqa: E402


def zero_row_lines(rng, per_group):
    lines = []
    for d in HEAD_DIMS:
        for out_fp32 in (False, True):
            for _ in range(per_group):
                m = np.float32(rng.standard_normal() * 20).view(np.uint32)
                l = np.float32(rng.uniform(1.5, 2000.0)).view(np.uint32)
                o = np.zeros((1, d), dtype=np.uint32)
                lines.append(normalizer_row_line(d, out_fp32, m, l, o))
    return lines


def main(argv):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out_dir")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--per-group", type=int, default=16)
    args = parser.parse_args(argv[1:])
    rng = np.random.default_rng([args.seed, 101])
    out = Path(args.out_dir)
    out.mkdir(parents=True, exist_ok=True)
    (out / "normalizer_zero_row.txt").write_text("\n".join(zero_row_lines(rng, args.per_group)) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
