"""Jobs for the top-level testbench: tensors, memory layout, descriptors and expected results."""

import math
import struct
import zlib
from dataclasses import dataclass, field

import ml_dtypes
import numpy as np

import rzf_model as rm

BEAT = 64
POISON = 0xFF
BF16_NAN = 0x7FC0
BF16_POS_INF = 0x7F80
TILE = 16

# Build configurations, as BUILD_CFG bits [2:0]
CONFIGS = {
    # The default build of rzf_top, which has every option
    "full": {"fp8": 1, "bias": 1, "safety": 1},
    "lean": {"fp8": 0, "bias": 0, "safety": 0},
    # The full build with the testbench's bit-flip injector compiled in
    "full_flip": {"fp8": 1, "bias": 1, "safety": 1, "flip": 1},
}


def build_cfg_bits(config):
    flags = CONFIGS[config]
    return flags["fp8"] | (flags["bias"] << 1) | (flags["safety"] << 2)


def case_seed(name):
    return zlib.crc32(name.encode()) & 0x7FFFFFFF


def f32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def to_bf16(values):
    return np.asarray(values, dtype=np.float32).astype(ml_dtypes.bfloat16).view(np.uint16)


def to_e4m3(values):
    return np.asarray(values, dtype=np.float32).astype(ml_dtypes.float8_e4m3fn).view(np.uint8)


def special_value(value):
    if isinstance(value, str):
        return {"nan": math.nan, "inf": math.inf, "-inf": -math.inf}[value]
    return float(value)


# ----------------------------------------------------------------------------
# Image: what the testbench memory holds, and what the model reads


class Image:
    """Bytes loaded into memory before the run; other bytes of a touched line are poison."""

    def __init__(self):
        self.memory = rm.Memory()
        self.loaded = {}  # line address -> bytearray mask of loaded bytes

    def write(self, addr, data):
        data = bytes(data)
        self.memory.write(addr, data)
        for offset in range(len(data)):
            line, byte = divmod(addr + offset, BEAT)
            self.loaded.setdefault(line * BEAT, bytearray(BEAT))[byte] = 1

    def line(self, line_addr):
        data = bytearray(self.memory.read(line_addr, BEAT))
        mask = self.loaded.get(line_addr, bytearray(BEAT))
        for byte in range(BEAT):
            if not mask[byte]:
                data[byte] = POISON
        return bytes(data)

    def lines(self):
        for line_addr in sorted(self.loaded):
            yield line_addr, self.line(line_addr)


def line_hex(data):
    return f"{int.from_bytes(data, 'little'):0128x}"


class Allocator:
    """Bump allocator for tensor regions, 4 KiB aligned plus an offset."""

    def __init__(self, base):
        self.cursor = base

    def take(self, size, offset=0, align=4096):
        address = -(-self.cursor // align) * align + offset
        self.cursor = address + max(size, 1)
        return address


# ----------------------------------------------------------------------------
# Job specification


@dataclass
class JobSpec:
    d: int = 64
    group: int = 1
    kv_heads: int = 1
    len_q: int = 32
    len_k: int = 32
    causal: bool = False
    offset: int = 0
    lse: bool = True
    out_fp32: bool = False
    bias: str = "none"  # none, shared or heads
    q_e4m3: bool = False
    k_e4m3: bool = False
    v_e4m3: bool = False
    irq: bool = True
    layout: str = "head"  # head or strided
    row_gap: int = 0
    out_gap: int = 0
    base_offset: int = 0
    lse_offset: int = 0
    scale: float = None
    data: str = "gauss"
    std: float = 1.0
    pokes: list = field(default_factory=list)
    overrides: dict = field(default_factory=dict)
    place: dict = field(default_factory=dict)  # fixed bases and strides, by descriptor field name
    seed: int = None
    tag: int = None

    @classmethod
    def from_dict(cls, values):
        spec = cls()
        for key, value in values.items():
            if not hasattr(spec, key):
                raise ValueError(f"unknown job field '{key}'")
            setattr(spec, key, value)
        return spec

    @property
    def heads(self):
        return self.kv_heads * self.group


def random_spec(seed, config):
    """A small job with every option drawn from the seed."""
    rng = np.random.default_rng(seed)
    has = CONFIGS[config]
    spec = JobSpec(
        d=int(rng.choice(np.arange(32, 129, 16))),
        group=int(rng.choice([1, 2, 4, 8])),
        kv_heads=int(rng.integers(1, 3)),
        len_q=int(rng.integers(1, 80)),
        len_k=int(rng.integers(1, 70)),
        causal=bool(rng.integers(2)),
        offset=int(rng.integers(-40, 41)),
        lse=bool(rng.integers(2)),
        out_fp32=bool(rng.integers(2)),
        layout=str(rng.choice(["head", "strided"])),
        row_gap=int(rng.choice([0, 0, 16, 48])),
        out_gap=int(rng.choice([0, 0, 32])),
        base_offset=int(rng.choice([0, 16, 48, 4000])),
        lse_offset=int(rng.choice([0, 4, 60])),
        seed=seed,
    )
    if spec.group == 8:
        spec.kv_heads = 1
    if has["bias"]:
        spec.bias = str(rng.choice(["none", "none", "shared", "heads"]))
    if has["fp8"]:
        spec.q_e4m3, spec.k_e4m3, spec.v_e4m3 = (bool(x) for x in rng.integers(0, 4, 3) == 0)
    return spec


# ----------------------------------------------------------------------------
# Tensors


def _gauss(rng, shape, std):
    return rng.standard_normal(shape).astype(np.float32) * np.float32(std)


def make_values(spec, rng):
    """FP32 values of q (H, L_q, d), k and v (H_kv, L_k, d) and bias (H_b, L_q, L_k) or None."""
    q = _gauss(rng, (spec.heads, spec.len_q, spec.d), spec.std)
    k = _gauss(rng, (spec.kv_heads, spec.len_k, spec.d), spec.std)
    v = _gauss(rng, (spec.kv_heads, spec.len_k, spec.d), 1.0)
    bias = None
    if spec.bias != "none":
        planes = spec.heads if spec.bias == "heads" else 1
        bias = _gauss(rng, (planes, spec.len_q, spec.len_k), 1.0)

    if spec.data == "gauss":
        pass
    elif spec.data in ("review_same_tile", "review_two_tiles"):
        # q = (1, 1, 0, ..), k1 = 0, k2 = (-5.5, -2^-6, 0, ..), v1 = 0, v2 = 1
        q[:] = 0.0
        q[..., :2] = 1.0
        k_one = np.zeros(spec.d, dtype=np.float32)
        k_two = np.zeros(spec.d, dtype=np.float32)
        k_two[:2] = [-5.5, -(2.0**-6)]
        if spec.data == "review_same_tile":
            order = [(k_one, 0.0), (k_two, 1.0)]
        else:
            order = [(k_two, 1.0)] * TILE + [(k_one, 0.0)] * TILE
        order = (order * (-(-spec.len_k // len(order))))[: spec.len_k]
        for key, (k_row, v_value) in enumerate(order):
            k[:, key] = k_row
            v[:, key] = v_value
    elif spec.data == "underflow":
        # V near 2^-110 and one key about 21 binades above the rest, so most P V products flush
        q[:] = 0.125
        k *= np.float32(0.05)
        k[:, 0] = 1.875
        v *= np.float32(2.0**-110)
    elif spec.data == "overflow":
        # Every key scores 0 and V holds the largest BF16, so the weighted sum overflows
        q[:] = 0.0
        k[:] = 0.0
        v[:] = 3.3895314e38
    elif spec.data == "v_zero_word_first":
        # V is zero in column 4g, the first column of every O word, so O is +0 there in every row
        v[..., ::4] = 0.0
    elif spec.data in ("alpha_underflow", "alpha_underflow_late"):
        # Early tiles score 0, then one key lifts the row maximum by about 130.6 binades
        lift = TILE if spec.data == "alpha_underflow" else 3 * TILE + 5
        q[:] = 1.0
        k[:] = 0.0
        k[:, lift, :45] = 2.0
        k[:, lift, 45] = 0.5
    else:
        raise ValueError(f"unknown data kind '{spec.data}'")

    tensors = {"q": q, "k": k, "v": v, "bias": bias}
    for name, head, row, col, value in spec.pokes:
        tensors[name][head, row, col] = special_value(value)
    return q, k, v, bias


def encode(values, e4m3):
    return to_e4m3(values) if e4m3 else to_bf16(values)


# ----------------------------------------------------------------------------
# Layout and descriptor


def _put_tensor(image, alloc, codes, layout, row_gap, offset, place=None):
    """Place (heads, rows, width) codes; returns base, row stride and head stride. A placement
    (base, row stride, head stride) puts the rows there instead of at the allocator's next region."""
    heads, rows, width = codes.shape
    row_bytes = codes[0, 0].nbytes
    if layout == "strided":
        row_stride = heads * row_bytes + row_gap
        head_stride = row_bytes
    else:
        row_stride = row_bytes + row_gap
        head_stride = rows * row_stride
    if place:
        base, row_stride, head_stride = place
    else:
        base = alloc.take(heads * rows * row_stride + BEAT, offset)
    for head in range(heads):
        for row in range(rows):
            image.write(base + head * head_stride + row * row_stride, codes[head, row].tobytes())
    return base, row_stride, head_stride


def _put_bias(image, alloc, bias, len_q, len_k, offset):
    planes = bias.shape[0]
    tiles = -(-len_k // TILE)
    groups = -(-len_q // TILE)
    plane = groups * tiles * 512
    base = alloc.take(planes * plane, offset)
    # Padding positions hold NaN, which must have no effect
    padded = np.full((planes, groups * TILE, tiles * TILE), BF16_NAN, dtype=np.uint16)
    padded[:, :len_q, :len_k] = to_bf16(bias)
    for head in range(planes):
        for group in range(groups):
            for tile in range(tiles):
                block = padded[head, group * TILE : (group + 1) * TILE, tile * TILE : (tile + 1) * TILE]
                image.write(base + head * plane + (group * tiles + tile) * 512, block.astype("<u2").tobytes())
    return base, (plane if planes > 1 else 0)


@dataclass
class Job:
    name: str
    spec: JobSpec
    desc: rm.Descriptor
    desc_bytes: bytes
    index: int = 0
    role: str = "exact"  # exact, desc_error, abandoned, status_error or untouched
    expected: rm.JobResult = None
    expected_error: int = None  # READ_ERROR or WRITE_ERROR for bus-error jobs
    expected_status: int = None  # UNCORRECTABLE or FATAL for a job ended by a fault
    possible: set = None  # bytes the job may write
    read_lines: set = None  # 64-byte lines the job may read
    desc_addr: int = None  # where the descriptor was placed in the ring


def build_job(name, spec, image, alloc, tag):
    rng = np.random.default_rng(spec.seed if spec.seed is not None else case_seed(name))
    q, k, v, bias = make_values(spec, rng)
    offset = spec.base_offset

    desc = rm.Descriptor(
        d=spec.d,
        group=spec.group,
        causal=spec.causal,
        bias=spec.bias != "none",
        q_e4m3=spec.q_e4m3,
        k_e4m3=spec.k_e4m3,
        v_e4m3=spec.v_e4m3,
        out_fp32=spec.out_fp32,
        lse=spec.lse,
        irq_on_done=spec.irq,
        kv_heads=spec.kv_heads,
        len_q=spec.len_q,
        len_k=spec.len_k,
        causal_offset=spec.offset,
        scale=f32_bits(spec.scale if spec.scale is not None else 1.0 / math.sqrt(spec.d)),
        tag=spec.tag if spec.tag is not None else tag,
    )
    # Hexadecimal strings are accepted, since JSON has no hexadecimal numbers
    place = {name: int(value, 0) if isinstance(value, str) else value for name, value in spec.place.items()}

    def placed(kind):
        names = (f"{kind}_base", f"{kind}_row_stride", f"{kind}_head_stride")
        return tuple(place[name] for name in names) if names[0] in place else None

    desc.q_base, desc.q_row_stride, desc.q_head_stride = _put_tensor(
        image, alloc, encode(q, spec.q_e4m3), spec.layout, spec.row_gap, offset, placed("q")
    )
    desc.k_base, desc.k_row_stride, desc.k_head_stride = _put_tensor(
        image, alloc, encode(k, spec.k_e4m3), spec.layout, spec.row_gap, offset, placed("k")
    )
    desc.v_base, desc.v_row_stride, desc.v_head_stride = _put_tensor(
        image, alloc, encode(v, spec.v_e4m3), spec.layout, spec.row_gap, offset, placed("v")
    )
    if bias is not None:
        desc.bias_base, desc.bias_head_stride = _put_bias(image, alloc, bias, spec.len_q, spec.len_k, 0)

    out_row = spec.d * (4 if spec.out_fp32 else 2)
    if spec.layout == "strided":
        desc.o_row_stride = spec.heads * out_row + spec.out_gap
        desc.o_head_stride = out_row
    else:
        desc.o_row_stride = out_row + spec.out_gap
        desc.o_head_stride = spec.len_q * desc.o_row_stride
    desc.o_base = alloc.take(spec.heads * spec.len_q * desc.o_row_stride + BEAT, offset)
    desc.lse_head_stride = -(-4 * spec.len_q // 16) * 16 + (16 if spec.layout == "strided" else 0)
    desc.lse_base = alloc.take(spec.heads * desc.lse_head_stride + BEAT, spec.lse_offset)
    desc.completion = alloc.take(BEAT, 0, BEAT)
    for field_name in ("o_base", "o_row_stride", "o_head_stride", "lse_base", "lse_head_stride", "completion"):
        if field_name in place:
            setattr(desc, field_name, place[field_name])
    unknown = set(place) - {f"{kind}_{part}" for kind in "qkvo" for part in ("base", "row_stride", "head_stride")}
    unknown -= {"lse_base", "lse_head_stride", "completion"}
    if unknown:
        raise ValueError(f"unknown placement field(s) {sorted(unknown)}")

    for key, value in spec.overrides.items():
        if key == "completion_offset":
            desc.completion += value
        elif key.endswith("_offset") and key[:-7] + "_base" in rm.ADDRESS_FIELDS:
            setattr(desc, key[:-7] + "_base", getattr(desc, key[:-7] + "_base") + value)
        elif not hasattr(desc, key):
            raise ValueError(f"unknown descriptor field '{key}'")
        else:
            setattr(desc, key, value)
    return Job(name, spec, desc, desc.pack())


def expect(job, image, build_cfg, index):
    """Model result of a job at a ring index, plus the bytes it may write and the lines it may read."""
    job.index = index
    job.expected = rm.run_job(job.desc_bytes, image.memory, build_cfg, index)
    values, conflicts = rm.write_image(job.expected.writes)
    possible = set(values) | set(conflicts)
    if job.expected.status == rm.ST_OK or job.expected_error is not None:
        possible |= set(range(job.expected.completion_addr, job.expected.completion_addr + BEAT))
    else:
        possible = set(range(job.expected.completion_addr, job.expected.completion_addr + BEAT))
    job.possible = possible
    job.read_lines = allowed_reads(job.desc) if job.expected.status == rm.ST_OK else set()
    return job


def _row_lines(base, row_bytes, count, row_stride, lines):
    for row in range(count):
        start = base + row * row_stride
        for line in range(start // BEAT, (start + row_bytes - 1) // BEAT + 1):
            lines.add(line * BEAT)


def allowed_reads(desc):
    """Lines a job may read: the beats around every row it needs, and bias blocks."""
    lines = set()
    heads = desc.kv_heads * desc.group
    q_row = desc.d * (1 if desc.q_e4m3 else 2)
    k_row = desc.d * (1 if desc.k_e4m3 else 2)
    v_row = desc.d * (1 if desc.v_e4m3 else 2)
    for head in range(heads):
        _row_lines(desc.q_base + head * desc.q_head_stride, q_row, desc.len_q, desc.q_row_stride, lines)

    # Keys up to the end of the last tile that any row of a computed sub-block can see;
    # the rows of the last sub-block beyond L_q count, as they do for the active prefix
    keys = desc.len_k
    if desc.causal:
        last_visible = -(-desc.len_q // TILE) * TILE - 1 + desc.causal_offset
        keys = 0 if last_visible < 0 else min(desc.len_k, (last_visible // TILE + 1) * TILE)
    for kv_head in range(desc.kv_heads):
        _row_lines(desc.k_base + kv_head * desc.k_head_stride, k_row, keys, desc.k_row_stride, lines)
        _row_lines(desc.v_base + kv_head * desc.v_head_stride, v_row, keys, desc.v_row_stride, lines)

    if desc.bias:
        tiles = -(-desc.len_k // TILE)
        groups = -(-desc.len_q // TILE)
        for head in range(heads):
            base = desc.bias_base + head * desc.bias_head_stride
            for block in range(groups * tiles):
                for line in range(8):
                    lines.add(base + block * 512 + line * BEAT)
    return lines
