#!/usr/bin/env python3
"""E4M3 to BF16 table of the reference model, 256 lines of 4 hex digits (code 0 first)."""

import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import rzf_arith as arith  # noqa: E402


def main():
    out = pathlib.Path(sys.argv[1])
    out.parent.mkdir(parents=True, exist_ok=True)
    codes = arith.e4m3_to_bf16(list(range(256)))
    out.write_text("".join(f"{int(value):04x}\n" for value in codes))


if __name__ == "__main__":
    main()
