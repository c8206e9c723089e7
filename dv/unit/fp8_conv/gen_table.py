#!/usr/bin/env python3
"""E4M3 to BF16 table for the converter test, from the model's conversion."""

import argparse
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import rzf_arith as ra  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("out", help="folder for e4m3.txt")
    parser.add_argument("--seed", type=int, default=1, help="unused; every code is listed")
    args = parser.parse_args()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "e4m3.txt", "w") as handle:
        for code in range(256):
            handle.write(f"{code:02x} {int(ra.e4m3_to_bf16(code)):04x}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
