#!/usr/bin/env python3
"""Dense exp2 sweep (argument and expected result) from the model, beside its own exp2.txt."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import rzf_arith as ra  # noqa: E402


def f32_bits(values):
    return np.asarray(values, dtype=np.float32).view(np.uint32)


def arguments(rng):
    parts = []

    # Specials and range ends
    specials = [0.0, -0.0, np.inf, -np.inf, -127.0, -126.0, -125.5, 127.0, 127.99999,
                128.0, 1e-45, -1e-45, 1e-38, -1e-38, 1.0, -1.0, 0.5, -0.5, 2.0 ** -30]
    parts.append(f32_bits(specials))
    parts.append(np.array([0x7FC00000, 0xFFC00000, 0x7F800001, 0xFFFFFFFF, 0x00000001,
                           0x80000001, 0x007FFFFF, 0x807FFFFF], dtype=np.uint32))

    # Neighbours of -127, -126, 0 and 128
    for centre in (-127.0, -126.0, 0.0, 128.0, 127.0, -1.0):
        bits = f32_bits([centre]).astype(np.int64)[0]
        offsets = np.arange(-64, 65, dtype=np.int64)
        neighbours = (bits + offsets) & 0xFFFFFFFF
        parts.append(neighbours.astype(np.uint32))
    parts.append(f32_bits(-np.arange(1, 65, dtype=np.float32) * np.float32(2.0 ** -24)))

    # Dense sweep of the softmax range [-126, 0]
    parts.append(f32_bits(np.linspace(-126.0, 0.0, 1 << 17, dtype=np.float32)))

    # Every table index and fraction boundary below zero
    base = -np.arange(0, 128 * 8, dtype=np.float64) / 1024.0
    parts.append(f32_bits(base - 3.0))
    parts.append(f32_bits(np.nextafter(base.astype(np.float32) - np.float32(3.0), np.float32(-np.inf))))

    # Random arguments in and around the range, and random bit patterns
    parts.append(f32_bits(rng.uniform(-130.0, 130.0, 20000)))
    parts.append(f32_bits(-rng.exponential(2.0, 20000)))
    parts.append(rng.integers(0, 1 << 32, 20000, dtype=np.uint64).astype(np.uint32))
    return np.concatenate(parts)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", type=pathlib.Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    y = arguments(rng)
    result = ra.exp2(y)
    with open(args.out / "exp2_dense.txt", "w") as handle:
        for arg, value in zip(y, result):
            handle.write(f"{int(arg):08x} {int(value):08x}\n")
    print(f"exp2_dense: {len(y)} vectors")


if __name__ == "__main__":
    main()
