#!/usr/bin/env python3
"""FP32 add and multiply vectors for the shared FP units, expected values from the model."""

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import rzf_arith as ra  # noqa: E402

SPECIALS = [0x00000000, 0x80000000, 0x7F800000, 0xFF800000, 0x7FC00000, 0xFFC00001,
            0x7F800001, 0x3F800000, 0xBF800000, 0x00800000, 0x80800000, 0x7F7FFFFF,
            0xFF7FFFFF, 0x00FFFFFF, 0x3FFFFFFF, 0x33800000]


def normals(rng, count, low=1, high=254):
    sign = rng.integers(0, 2, count, dtype=np.uint64) << 31
    exponent = rng.integers(low, high + 1, count, dtype=np.uint64) << 23
    fraction = rng.integers(0, 1 << 23, count, dtype=np.uint64)
    return (sign | exponent | fraction).astype(np.uint32)


def operand_pairs(rng, count):
    a, b = [], []
    for x in SPECIALS:
        for y in SPECIALS:
            a.append(x)
            b.append(y)
    a = np.array(a, dtype=np.uint32)
    b = np.array(b, dtype=np.uint32)
    keep = ((a & 0x7F800000) != 0) | ((a & 0x7FFFFF) == 0)
    keep &= ((b & 0x7F800000) != 0) | ((b & 0x7FFFFF) == 0)
    a, b = a[keep], b[keep]
    parts_a, parts_b = [a], [b]

    # Anywhere in range
    parts_a.append(normals(rng, count))
    parts_b.append(normals(rng, count))
    # Close exponents: cancellation and carries
    base = normals(rng, count, 2, 253)
    delta = rng.integers(-3, 4, count).astype(np.int64)
    near = (base.astype(np.int64) + (delta << 23)) ^ (rng.integers(0, 2, count) << 31)
    near = (near & 0xFFFFFFFF).astype(np.uint32) ^ rng.integers(0, 1 << 4, count).astype(np.uint32)
    parts_a.append(base)
    parts_b.append(near)
    # Same magnitude, opposite sign and low-bit neighbours
    parts_a.append(base)
    parts_b.append(base ^ np.uint32(0x80000000) ^ rng.integers(0, 2, count).astype(np.uint32))
    # Around the ends of the range
    parts_a.append(normals(rng, count, 1, 40))
    parts_b.append(normals(rng, count, 60, 130))
    parts_a.append(normals(rng, count, 200, 254))
    parts_b.append(normals(rng, count, 120, 160))
    # The units read a zero exponent field as zero and the engine never
    # hands them a subnormal, so every operand here is normal or zero
    return no_subnormals(np.concatenate(parts_a)), no_subnormals(np.concatenate(parts_b))


def no_subnormals(bits):
    subnormal = ((bits & 0x7F800000) == 0) & ((bits & 0x7FFFFF) != 0)
    return np.where(subnormal, bits | np.uint32(0x00800000), bits).astype(np.uint32)


def write(path, a, b, result):
    with open(path, "w") as handle:
        for x, y, z in zip(a, b, result):
            handle.write(f"{int(x):08x} {int(y):08x} {int(z):08x}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", type=pathlib.Path)
    parser.add_argument("--count", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(args.seed)

    a, b = operand_pairs(rng, args.count)
    write(args.out / "mul.hex", a, b, ra.fmul(a, b))
    write(args.out / "add.hex", a, b, ra.fadd(a, b))
    for name in ("mul", "add"):
        lines = sum(1 for _ in open(args.out / f"{name}.hex"))
        print(f"{name}: {lines} vectors")


if __name__ == "__main__":
    main()
