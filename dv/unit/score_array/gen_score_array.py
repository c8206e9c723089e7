#!/usr/bin/env python3
"""Scenario and expected scores for the score array testbench.

    gen_score_array.py OUT_DIR [--seed S]

For each head dimension d in 32, 48, 64 and 128 it writes OUT_DIR/d<d>/:
    q.hex      two Q buffers of 128 rows, one row of 128 BF16 a line
    k.hex      four K/V slots of 16 keys, one key of 128 BF16 a line
    ksum.hex, kabs.hex  one line a slot: 128 FP32, element k at bits 32k
    flags.txt  one line a slot: bits 0 and 1 of the slot's flag word (the
               non-finite and the K flush flag)
    slices.txt one slice a line: phase tile slot opset sub qbuf cmd
    expected.txt  16 lines a slice in slice order: the 16 FP32 scores of a row
    checks.txt one line a slice: fail (some row failed its score check) and
               the number of rows whose comparison ran
Elements at and beyond d hold NaN, so a read past d shows up in the scores,
and tile sums at and beyond d hold values that fail the check if they are
fed. Expected scores and check results come from the reference model.

Slot 0 is clean. Slot 1 holds an infinity in K and is flagged, with its sums
from the model. Slot 2 is clean with a wrong ksum element but flagged, with
the non-finite flag at d = 32 and 64 and the K flush flag at d = 48 and
128, so its comparisons are skipped. Slot 3 has the same wrong element and no flag,
so its rows fail wherever the check catches it. A few Q rows hold a NaN or
an infinity within d.
"""

import argparse
import re
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import rzf_arith as fa  # noqa: E402
from rzf_vectors import pack  # noqa: E402

ROOT = Path(__file__).resolve().parents[3]
HEAD_DIMS = (32, 48, 64, 128)
D_MAX = 128
ROWS = 128
SLOTS = 4
KEYS = 16
BF16_NAN = 0x7FC0
BF16_POS_INF = 0x7F80
BF16_NEG_INF = 0xFF80
F32_PAST_D_SUM = 0x7E000000
F32_PAST_D_ABS = 0x3F800000
F32_ONE = 0x3F800000

# Slot of every tile; consecutive tiles use different slots
TILE_SLOTS = [0, 1, 2, 0, 1, 0, 1, 0, 2, 1, 3, 0]
SLOT_FLAGS = [0, 1, 1, 0]
# Slot 2 carries the K flush flag (bit 1) instead at these d
KFLUSH_DIMS = (48, 128)
WRONG_ELEMENT = 1
# (buffer, row, element, value) of the non-finite Q elements within d
Q_SPECIALS = [(0, 5, 17, BF16_NEG_INF), (0, 21, 3, BF16_POS_INF), (1, 70, -1, BF16_NAN), (1, 100, 8, BF16_POS_INF)]


def cmd_fields():
    """Slice command field positions from the shared localparams."""
    text = (ROOT / "rtl/include/rzf_params.vh").read_text()
    return {name: int(value) for name, value in re.findall(r"localparam (RZF_CMD_\w+) = (\d+);", text)}


def bf16_block(rng, shape, d):
    exponent = rng.integers(123, 132, shape)
    bits = (rng.integers(0, 2, shape) << 15) | (exponent << 7) | rng.integers(0, 128, shape)
    pick = rng.random(shape)
    bits = np.where(pick < 0.01, 0, bits)
    bits = np.where((pick >= 0.01) & (pick < 0.015), 0x0005, bits)
    bits[..., d:] = BF16_NAN
    return bits.astype(np.uint16)


def scenario(rng):
    """(phase, tile, slot, opset, sub, qbuf) for every slice."""
    slices = []
    tile = 0
    plans = [(0, [2, 3, 8]), (1, [8, 8, 8, 8]), (2, [int(n) for n in rng.integers(4, 9, 5)])]
    for phase, counts in plans:
        for count in counts:
            slot = TILE_SLOTS[tile]
            opset = tile % 2
            qbuf = 0 if phase < 2 else int(rng.integers(0, 2))
            subs = list(range(8)) if phase < 2 else [int(s) for s in rng.permutation(8)]
            for sub in subs[:count]:
                slices.append((phase, tile, slot, opset, sub, qbuf))
            tile += 1
        # each phase starts with a fresh tile numbering on the same slots
    return slices


def tile_sums(k, d):
    """ksum and kabs of every slot as the slot holds them, beyond-d values included."""
    ksum = np.full((SLOTS, D_MAX), F32_PAST_D_SUM, dtype=np.uint32)
    kabs = np.full((SLOTS, D_MAX), F32_PAST_D_ABS, dtype=np.uint32)
    for slot in range(SLOTS):
        ksum[slot, :d], kabs[slot, :d], _, _ = fa.tile_checksums(k[slot, :, :d], k[slot, :, :d])
    for slot in (2, 3):
        ksum[slot, WRONG_ELEMENT] = fa.fadd(ksum[slot, WRONG_ELEMENT], np.uint32(F32_ONE))
    return ksum, kabs


def write_case(out_dir, rng, d, fields):
    q = bf16_block(rng, (2, ROWS, D_MAX), d)
    k = bf16_block(rng, (SLOTS, KEYS, D_MAX), d)
    for buf, row, element, value in Q_SPECIALS:
        q[buf, row, element % d] = value
    k[1, 6, 9] = BF16_POS_INF
    ksum, kabs = tile_sums(k, d)
    out_dir.mkdir(parents=True, exist_ok=True)
    (out_dir / "q.hex").write_text("".join(pack(row, 16) + "\n" for buf in q for row in buf))
    (out_dir / "k.hex").write_text("".join(pack(key, 16) + "\n" for slot in k for key in slot))
    (out_dir / "ksum.hex").write_text("".join(pack(values, 32) + "\n" for values in ksum))
    (out_dir / "kabs.hex").write_text("".join(pack(values, 32) + "\n" for values in kabs))
    flags = list(SLOT_FLAGS)
    if d in KFLUSH_DIMS:
        flags[2] = 2
    (out_dir / "flags.txt").write_text("".join(f"{flag}\n" for flag in flags))

    slice_lines = []
    expected_lines = []
    check_lines = []
    for index, (phase, tile, slot, opset, sub, qbuf) in enumerate(scenario(rng)):
        cmd = index % 16
        cmd |= sub << fields["RZF_CMD_SUB_LSB"]
        cmd |= int(rng.integers(0, 2)) << fields["RZF_CMD_FIRST_BIT"]
        cmd |= int(rng.integers(0, 2)) << fields["RZF_CMD_LAST_BIT"]
        cmd |= qbuf << fields["RZF_CMD_QBUF_BIT"]
        cmd |= slot << fields["RZF_CMD_SLOT_LSB"]
        cmd |= opset << fields["RZF_CMD_OPSET_BIT"]
        cmd |= int(rng.integers(0, 3)) << fields["RZF_CMD_RDBANK_LSB"]
        cmd |= int(rng.integers(0, 3)) << fields["RZF_CMD_WRBANK_LSB"]
        cmd |= (16 * tile) << fields["RZF_CMD_KEYBASE_LSB"]
        cmd |= int(rng.integers(0, 1 << 20)) << fields["RZF_CMD_ROWPOS_LSB"]
        digits = (fields["RZF_CMD_W"] + 3) // 4
        slice_lines.append(f"{phase} {tile} {slot} {opset} {sub} {qbuf} {cmd:0{digits}x}\n")

        rows = q[qbuf, 16 * sub:16 * sub + 16, :d]
        s = fa.scores(rows, k[slot, :, :d])
        expected_lines += [pack(row, 32) + "\n" for row in s]

        # The array takes the tile's flag from the slot's flag word
        passes, finite = fa.score_check(rows, ksum[slot, :d], kabs[slot, :d], s)
        q_flag = fa.bf16_non_finite(rows).any(axis=1)
        run = ~q_flag & ~bool(flags[slot]) & finite
        check_lines.append(f"{int((run & ~passes).any())} {int(run.sum())}\n")
    (out_dir / "slices.txt").write_text("".join(slice_lines))
    (out_dir / "expected.txt").write_text("".join(expected_lines))
    (out_dir / "checks.txt").write_text("".join(check_lines))


def main(argv):
    parser = argparse.ArgumentParser(description="Score array scenario with expected scores from the model.")
    parser.add_argument("out_dir")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv[1:])
    fields = cmd_fields()
    for d in HEAD_DIMS:
        rng = np.random.default_rng([args.seed, d])
        write_case(Path(args.out_dir) / f"d{d}", rng, d, fields)
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
