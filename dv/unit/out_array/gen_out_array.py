#!/usr/bin/env python3
"""Scenario and expected O writes, row-state writes and checks for the output
array testbench.

    gen_out_array.py OUT_DIR [--seed S]

For each head dimension d in 32, 48, 64 and 128 it writes OUT_DIR/d<d>/:
    v.hex       16 lines a tile: one key's V row of 128 BF16 a line
    sums.txt    one tile a line: vsum (16 FP32) vabs (16 FP32) flag word
                (bit 0 non-finite, bit 2 V flush)
    o.hex       three O banks of 256 words (2048 bits a line), the state
                before the first slice
    ca.hex      three row-state copies of 128 rows, {A, C} a line, the state
                before the first slice
    slices.txt  one slice a line: phase tile slot opset cmd fail fault
    p.txt       16 lines a slice: row P (16 P16, 96 digits) alpha (FP32)
                parity (17 bits, bit j that of P value j, bit 16 that of
                alpha)
    writes.txt  d/4 lines a slice: bank addr data, the expected O writes
    ca_writes.txt  16 lines a slice: copy row {A, C}, the expected
                row-state writes
Slices run in order; each reads its O words and its C and A from the state
left by the slices before it. V columns at and beyond d hold NaN. A tile's
flag is set when its V holds a NaN or an infinity, and on some finite tiles
as a flagged K would set it. One finite tile has a wrong vsum element and
only its V flush flag set, so its rows pass only if that flag skips them. Expected values and the check outcome (fail,
which is 0 in every fault-free slice) come from the reference model.

Two slices of each d carry a parity fault: one bit of one P value (fault 1,
a stress-phase slice) or of one alpha (fault 2, an after-flush slice that is
not a sub-block's first) is flipped on its way into the array, while the
parity still belongs to the correct value. The expected O writes and
row-state writes are the model's for the flipped value, and the slice must
fail (fail is 1).
"""

import argparse
import re
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import rzf_arith as fa  # noqa: E402
from rzf_vectors import p16_field, pack  # noqa: E402

ROOT = Path(__file__).resolve().parents[3]
HEAD_DIMS = (32, 48, 64, 128)
D_MAX = 128
SLOTS = 4
KEYS = 16
ROWS = 16
SUBS = 8
BANKS = 3
BANK_WORDS = 256
BF16_NAN = 0x7FC0
BF16_POS_INF = 0x7F80
PHASE_RESET = 0
PHASE_CLEAN = 1
PHASE_STRESS = 2
PHASE_FLUSH = 3
PHASE_AFTER_FLUSH = 4
FAULT_NONE = 0
FAULT_P = 1
FAULT_ALPHA = 2


def cmd_fields():
    text = (ROOT / "rtl/include/rzf_params.vh").read_text()
    return {name: int(value) for name, value in re.findall(r"localparam (RZF_CMD_\w+) = (\d+);", text)}


def bf16_block(rng, shape, d):
    exponent = rng.integers(120, 132, shape)
    bits = (rng.integers(0, 2, shape) << 15) | (exponent << 7) | rng.integers(0, 128, shape)
    pick = rng.random(shape)
    bits = np.where(pick < 0.02, 0, bits)
    bits = np.where((pick >= 0.02) & (pick < 0.025), 0x8003, bits)
    bits[..., d:] = BF16_NAN
    return bits.astype(np.uint16)


def f32_block(rng, shape):
    exponent = rng.integers(118, 136, shape).astype(np.uint32)
    bits = (rng.integers(0, 2, shape).astype(np.uint32) << 31) | (exponent << 23)
    return (bits | rng.integers(0, 1 << 23, shape).astype(np.uint32)).astype(np.uint32)


def probabilities(rng, shape):
    x = -np.abs(rng.standard_normal(shape)) * rng.choice([1.0, 4.0, 30.0], shape)
    x = np.where(rng.random(shape) < 0.1, -np.inf, x)
    return fa.p16(fa.exp2(x.astype(np.float32).view(np.uint32)))


def alphas(rng, count):
    y = -np.abs(rng.standard_normal(count)) * rng.choice([0.5, 10.0, 140.0], count)
    alpha = fa.exp2(y.astype(np.float32).view(np.uint32))
    alpha = np.where(rng.random(count) < 0.3, np.uint32(fa.F32_ONE), alpha)
    return np.where(rng.random(count) < 0.05, np.uint32(0), alpha).astype(np.uint32)


def scenario(rng):
    """(phase, tile, sub) for every slice; every sub-block at most once a tile."""
    slices = []
    tile = 0
    plans = [
        (PHASE_RESET, [4, 5, 8]),
        (PHASE_CLEAN, [8, 8, 8, 8]),
        (PHASE_STRESS, [int(n) for n in rng.integers(4, 9, 6)]),
        (PHASE_FLUSH, [4, 5, 8]),
        (PHASE_AFTER_FLUSH, [int(n) for n in rng.integers(4, 9, 4)]),
    ]
    for phase, counts in plans:
        for count in counts:
            ordered = phase in (PHASE_RESET, PHASE_CLEAN, PHASE_FLUSH)
            subs = list(range(SUBS)) if ordered else [int(s) for s in rng.permutation(SUBS)]
            for sub in subs[:count]:
                slices.append((phase, tile, sub))
            tile += 1
    return slices


def tile_flags(slices, tiles):
    """Per tile: 'nan' or 'inf' for a non-finite V element, 'k' for a flagged K,
    'vflush' for a wrong vsum under the V flush flag, or None."""
    kinds = [None] * tiles
    stress = sorted({tile for phase, tile, _ in slices if phase == PHASE_STRESS})
    after = sorted({tile for phase, tile, _ in slices if phase == PHASE_AFTER_FLUSH})
    kinds[stress[1]] = "nan"
    kinds[stress[3]] = "k"
    kinds[stress[4]] = "inf"
    kinds[after[1]] = "vflush"
    kinds[after[2]] = "nan"
    return kinds


def parity(p, alpha):
    """Parity bits of one row: bit j over the 24 bits of P value j, bit 16 over alpha."""
    bits = [bin(int(value)).count("1") & 1 for value in p16_field(p)]
    bits.append(bin(int(alpha)).count("1") & 1)
    return sum(bit << index for index, bit in enumerate(bits))


def write_case(out_dir, rng, d, fields, fault_rng):
    words = d // 4
    plan = scenario(rng)
    stress = [index for index, (phase, _, _) in enumerate(plan) if phase == PHASE_STRESS]
    after = [index for index, (phase, _, _) in enumerate(plan) if phase == PHASE_AFTER_FLUSH]
    p_fault_at = int(fault_rng.choice(stress))
    alpha_fault_from = int(fault_rng.choice(after[: len(after) // 2]))
    alpha_fault_done = False
    tiles = plan[-1][1] + 1
    kinds = tile_flags(plan, tiles)
    v = bf16_block(rng, (tiles, KEYS, D_MAX), d)
    sum_lines = []
    v_sums = []
    for tile in range(tiles):
        if kinds[tile] in ("nan", "inf"):
            key, column = int(rng.integers(0, KEYS)), int(rng.integers(0, d))
            v[tile, key, column] = BF16_NAN if kinds[tile] == "nan" else BF16_POS_INF | (int(rng.integers(0, 2)) << 15)
        _, _, vsum, vabs = fa.tile_checksums(np.zeros((KEYS, d), dtype=np.uint16), v[tile, :, :d])
        flag = bool(fa.bf16_non_finite(v[tile, :, :d]).any()) or kinds[tile] == "k"
        flag_word = int(flag)
        if kinds[tile] == "vflush":
            vsum = vsum.copy()
            vsum[0] = fa.fadd(vsum[0], np.uint32(fa.F32_ONE))
            flag = True
            flag_word = 4
        v_sums.append((vsum, vabs, flag))
        sum_lines.append(f"{pack(vsum, 32)} {pack(vabs, 32)} {flag_word}\n")
    o = np.zeros((BANKS, BANK_WORDS, ROWS, 4), dtype=np.uint32)
    o[:] = f32_block(rng, o.shape)
    ca = f32_block(rng, (BANKS, SUBS * ROWS, 2))  # C, A
    out_dir.mkdir(parents=True, exist_ok=True)
    (out_dir / "v.hex").write_text("".join(pack(key, 16) + "\n" for tile in v for key in tile))
    (out_dir / "sums.txt").write_text("".join(sum_lines))
    (out_dir / "o.hex").write_text("".join(pack(word, 32) + "\n" for bank in o for word in bank))
    (out_dir / "ca.hex").write_text("".join(f"{row[1]:08x}{row[0]:08x}\n" for copy in ca for row in copy))

    slice_lines, p_lines, write_lines, ca_lines = [], [], [], []
    compared = 0
    hidden = 0  # parity faults that the output checksum alone passes
    # Each sub-block keeps its committed bank; a slice reads it, writes the
    # next one round, and the sub-block moves there
    state_bank = [0] * SUBS
    started = [False] * SUBS
    previous_phase = 0
    for index, (phase, tile, sub) in enumerate(plan):
        if phase != previous_phase:
            # A reset or a new phase starts every sub-block afresh
            started = [False] * SUBS
            previous_phase = phase
        first = not started[sub] or rng.random() < 0.1
        started[sub] = True
        rdbank = state_bank[sub]
        wrbank = (rdbank + 1) % BANKS
        slot = tile % SLOTS
        opset = tile % 2

        cmd = index % 16
        cmd |= sub << fields["RZF_CMD_SUB_LSB"]
        cmd |= int(first) << fields["RZF_CMD_FIRST_BIT"]
        cmd |= int(rng.integers(0, 2)) << fields["RZF_CMD_LAST_BIT"]
        cmd |= int(rng.integers(0, 2)) << fields["RZF_CMD_QBUF_BIT"]
        cmd |= slot << fields["RZF_CMD_SLOT_LSB"]
        cmd |= opset << fields["RZF_CMD_OPSET_BIT"]
        cmd |= rdbank << fields["RZF_CMD_RDBANK_LSB"]
        cmd |= wrbank << fields["RZF_CMD_WRBANK_LSB"]
        cmd |= (16 * tile) << fields["RZF_CMD_KEYBASE_LSB"]
        cmd |= int(rng.integers(0, 1 << 20)) << fields["RZF_CMD_ROWPOS_LSB"]
        p = probabilities(rng, (ROWS, KEYS))
        alpha = alphas(rng, ROWS)
        par = [parity(p[row], alpha[row]) for row in range(ROWS)]

        # A parity fault flips one fraction bit of a non-zero value
        fault = FAULT_NONE
        if index == p_fault_at:
            fault = FAULT_P
            row, key = [int(v) for v in fault_rng.choice(np.argwhere(p != 0))]
            p = p.copy()
            p[row, key] ^= np.uint32(1 << (8 + int(fault_rng.integers(0, 15))))
        elif phase == PHASE_AFTER_FLUSH and index >= alpha_fault_from and not first and not alpha_fault_done:
            fault = FAULT_ALPHA
            alpha_fault_done = True
            row = int(fault_rng.choice(np.flatnonzero(alpha != 0)))
            alpha = alpha.copy()
            alpha[row] ^= np.uint32(1 << int(fault_rng.integers(0, 23)))
        p_lines += [f"{pack(p16_field(p[row]), 24)} {alpha[row]:08x} {par[row]:05x}\n" for row in range(ROWS)]

        # O_old as rows x columns from the words of this sub-block
        o_old = o[rdbank, 32 * sub:32 * sub + words].transpose(1, 0, 2).reshape(ROWS, d)
        o_new = fa.output_pe(p, v[tile, :, :d], alpha, o_old, np.full(ROWS, first))
        new_words = o_new.reshape(ROWS, words, 4).transpose(1, 0, 2)
        o[wrbank, 32 * sub:32 * sub + words] = new_words
        write_lines += [f"{wrbank} {32 * sub + w:02x} {pack(new_words[w], 32)}\n" for w in range(words)]

        # Output check of the rows, and the C and A the slice writes
        rows = slice(ROWS * sub, ROWS * (sub + 1))
        vsum, vabs, flag = v_sums[tile]
        passes, finite, c_new, a_new = fa.output_check(
            p, vsum, vabs, alpha, ca[rdbank, rows, 0], ca[rdbank, rows, 1], np.full(ROWS, first), o_new
        )
        checksum_fail = bool((~flag & finite & ~passes).any())
        fail = checksum_fail or fault != FAULT_NONE
        hidden += int(fault != FAULT_NONE and not checksum_fail)
        compared += int((~flag & finite).sum())
        ca[wrbank, rows, 0] = c_new
        ca[wrbank, rows, 1] = a_new
        ca_lines += [f"{wrbank} {ROWS * sub + row:02x} {a_new[row]:08x}{c_new[row]:08x}\n" for row in range(ROWS)]
        state_bank[sub] = wrbank

        digits = (fields["RZF_CMD_W"] + 3) // 4
        slice_lines.append(f"{phase} {tile} {slot} {opset} {cmd:0{digits}x} {int(fail)} {fault}\n")
    (out_dir / "slices.txt").write_text("".join(slice_lines))
    (out_dir / "p.txt").write_text("".join(p_lines))
    (out_dir / "writes.txt").write_text("".join(write_lines))
    (out_dir / "ca_writes.txt").write_text("".join(ca_lines))
    if not alpha_fault_done:
        sys.exit(f"d {d}: no after-flush slice takes the alpha fault")
    failures = sum(int(line.split()[-2]) for line in slice_lines)
    return failures, ROWS * len(plan) - compared, compared, hidden


def main(argv):
    parser = argparse.ArgumentParser(description="Output array scenario with expected O writes from the model.")
    parser.add_argument("out_dir")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv[1:])
    fields = cmd_fields()
    for d in HEAD_DIMS:
        rng = np.random.default_rng([args.seed, d])
        fault_rng = np.random.default_rng([args.seed, d, 1])
        failures, skipped, compared, hidden = write_case(Path(args.out_dir) / f"d{d}", rng, d, fields, fault_rng)
        print(f"d {d}: {compared} rows compared, {skipped} skipped, {failures} slices failing in the model, "
              f"{hidden} of 2 parity faults passing the output checksum")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
