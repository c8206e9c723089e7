#!/usr/bin/env python3
"""Descriptor cases for the job queue test, with the status the reference model gives.

Writes one line per case and build: the BUILD_CFG value (hex), the 1024-bit
descriptor (256 hex digits, word i at bits 32i+31..32i) and the expected
status code (hex). Every rule of the Interface chapter's descriptor errors is
hit alone, next to its passing neighbour, in the default build and in the
build without FP8 and bias.

    gen_desc_cases.py OUT_FILE
"""

import copy
import pathlib
import random
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
import rzf_model as model  # noqa: E402

BUILDS = (model.BUILD_DEFAULT, model.BUILD_SAFETY)
SEED = 7
RANDOM_CASES = 120


def base_descriptor(tag):
    desc = model.Descriptor(
        d=64,
        group=1,
        kv_heads=1,
        len_q=16,
        len_k=16,
        q_base=0x1_0000_0000,
        k_base=0x1_0001_0000,
        v_base=0x1_0002_0000,
        o_base=0x1_0003_0000,
        lse_base=0x1_0004_0000,
        bias_base=0x1_0005_0000,
        completion=0x1_0006_0000,
        q_row_stride=128,
        q_head_stride=2048,
        k_row_stride=128,
        k_head_stride=2048,
        v_row_stride=128,
        v_head_stride=2048,
        o_row_stride=128,
        o_head_stride=2048,
        lse_head_stride=64,
        bias_head_stride=512,
        tag=tag,
    )
    return desc


def variant(tag, **fields):
    desc = base_descriptor(tag)
    for name, value in fields.items():
        setattr(desc, name, value)
    return desc


def directed(next_tag):
    cases = []

    def add(**fields):
        cases.append(variant(next_tag(), **fields))

    add()
    for d in (0, 16, 31, 32, 33, 40, 48, 112, 128, 136, 144, 255):
        add(d=d, q_row_stride=512, k_row_stride=512, v_row_stride=512, o_row_stride=1024)
    for group in range(16):
        add(group=group)
    add(kv_heads=0)
    add(len_q=0)
    add(len_k=0)
    add(kv_heads=0xFFFF, len_q=0xFFFFFFFF, len_k=0xFFFFFFFF)
    for bit in list(range(12, 16)) + list(range(24, 32)):
        add(flags_extra=1 << bit)
    for bit in (16, 24, 31):
        add(kv_heads_extra=1 << (bit - 16))
    add(reserved=1)
    add(reserved=0x80000000)
    for name in model.ADDRESS_FIELDS:
        add(address_extra={name: 1})
        add(address_extra={name: 0x800000})
    add(causal=True, causal_offset=-5)

    # Options
    add(bias=True)
    add(bias=True, bias_base=0x1_0005_0020)
    add(bias=True, bias_head_stride=528)
    add(bias=True, bias_head_stride=0)
    add(bias=False, bias_base=0x1_0005_0004, bias_head_stride=3)
    for flag in ("q_e4m3", "k_e4m3", "v_e4m3"):
        add(**{flag: True})
    add(q_e4m3=True, q_row_stride=64)
    add(q_e4m3=True, q_row_stride=48)
    add(k_e4m3=True, k_row_stride=64)
    add(v_e4m3=True, v_row_stride=64)

    # Alignment
    for tensor in ("q", "k", "v", "o"):
        for suffix, good in (("_base", None), ("_row_stride", 128), ("_head_stride", 2048)):
            name = tensor + suffix
            start = getattr(base_descriptor(0), name)
            for offset in (8, 1, 4):
                add(**{name: start + offset})
            if good is not None:
                add(**{name: good + 16})
    add(lse=True)
    add(lse=True, lse_base=0x1_0004_0004)
    add(lse=True, lse_base=0x1_0004_0002)
    add(lse=True, lse_head_stride=66)
    add(lse=True, lse_head_stride=68)
    add(lse=False, lse_base=0x1_0004_0001, lse_head_stride=3)
    add(completion=0x1_0006_0020)
    add(completion=0x1_0006_0004)
    add(completion=0x1_0006_0040)

    # Row strides against one row
    add(q_row_stride=112)
    add(k_row_stride=112)
    add(v_row_stride=112)
    add(o_row_stride=112)
    add(o_row_stride=0)
    add(out_fp32=True)
    add(out_fp32=True, o_row_stride=256)
    add(out_fp32=True, o_row_stride=240)
    add(d=128, q_row_stride=256, k_row_stride=256, v_row_stride=256, o_row_stride=256)
    add(d=128, q_row_stride=256, k_row_stride=256, v_row_stride=240, o_row_stride=256)
    add(d=128, q_row_stride=0x10000, k_row_stride=256, v_row_stride=256, o_row_stride=256)
    add(d=128, out_fp32=True, q_row_stride=256, k_row_stride=256, v_row_stride=256, o_row_stride=512)
    add(d=128, out_fp32=True, q_row_stride=256, k_row_stride=256, v_row_stride=256, o_row_stride=496)
    return cases


def mutate(rng, tag):
    desc = base_descriptor(tag)
    desc.d = rng.choice((32, 48, 64, 80, 96, 112, 128, rng.randrange(256)))
    desc.group = rng.choice((1, 2, 4, 8, rng.randrange(16)))
    desc.out_fp32 = rng.random() < 0.3
    desc.lse = rng.random() < 0.5
    desc.bias = rng.random() < 0.3
    desc.q_e4m3 = rng.random() < 0.2
    desc.k_e4m3 = rng.random() < 0.2
    desc.v_e4m3 = rng.random() < 0.2
    desc.irq_on_done = rng.random() < 0.5
    for name in ("q_row_stride", "k_row_stride", "v_row_stride", "o_row_stride"):
        setattr(desc, name, 16 * rng.randrange(4, 40))
    for name in model.ADDRESS_FIELDS:
        setattr(desc, name, rng.randrange(1 << 40) & ~0x3F)
    for _ in range(rng.choice((0, 0, 1, 2))):
        name = rng.choice(model.ADDRESS_FIELDS + model.STRIDE_FIELDS)
        setattr(desc, name, getattr(desc, name) + rng.choice((1, 2, 4, 8, 16, 32)))
    return desc


def main(argv):
    if len(argv) != 2:
        sys.stderr.write("usage: gen_desc_cases.py OUT_FILE\n")
        return 2
    rng = random.Random(SEED)
    counter = [0]

    def next_tag():
        counter[0] += 1
        return counter[0]

    cases = directed(next_tag)
    cases += [mutate(rng, next_tag()) for _ in range(RANDOM_CASES)]
    lines = []
    for build in BUILDS:
        for desc in cases:
            desc = copy.deepcopy(desc)
            status = model.ST_DESC_ERROR if model.descriptor_errors(desc, build) else model.ST_OK
            value = int.from_bytes(desc.pack(), "little")
            lines.append(f"{build:x} {value:0256x} {status:x}")
    pathlib.Path(argv[1]).write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
