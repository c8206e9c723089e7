#!/usr/bin/env python3
"""Job-level reference model of Ruzizi-FA: descriptor and memory in, writes and completion record out.

Job file format (input of the command line)
    One record per line, fields separated by blanks, hexadecimal without
    prefix. Blank lines and text after '#' are ignored.

    D <data>        the descriptor: 256 hex digits, a 1024-bit number whose
                    bits 8n+7..8n are descriptor byte n (word i at bits
                    32i+31..32i)
    M <addr> <data> a 64-byte memory beat: addr is 64-byte aligned (up to 10
                    hex digits), data is 128 hex digits, a 512-bit number
                    whose bits 8n+7..8n are the byte at addr + n
    I <index>       ring index of the descriptor (default 0)
    B <build_cfg>   BUILD_CFG register value (default 7: FP8, bias and
                    safety present)

    Memory not given by M lines reads as zero. The descriptor is not part of
    the memory image, so a testbench places it in its own ring.

Expected-writes file format (output of the command line)
    W <addr> <strb> <data>
                    one 64-byte beat of the final image of the job's data
                    writes (outputs and log-sum-exp): addr 64-byte aligned
                    (10 hex digits), strb 16 hex digits (bit n set when
                    byte addr + n is written), data 128 hex digits as in M
                    lines with unwritten bytes zero
    U <addr> <mask> bytes of the beat that the job writes more than once
                    with different values (overlapping output heads), so
                    their final value depends on write order; mask as strb
    C <addr> <data> the completion record beat, as in M lines; word 6
                    (CYCLES, bytes 24 to 27) is not modelled and is given as
                    zero, so a testbench must not compare it

    Lines come in address order, W and U lines first, C last.

Command line:
    rzf_model.py JOB_FILE OUT_FILE
"""

import struct
import sys
from dataclasses import dataclass, field

import numpy as np

import rzf_arith as fa

ADDR_MASK = (1 << 40) - 1
BEAT = 64
TILE = 16
SUB_ROWS = 16
BLOCK_ROWS = 128

ST_OK = 0x00
ST_DESC_ERROR = 0x01
ST_READ_ERROR = 0x02
ST_WRITE_ERROR = 0x03
ST_UNCORRECTABLE = 0x04
ST_TIMEOUT = 0x05
ST_FATAL = 0x06

CPL_NAN = 1 << 8
CPL_MASKED_ROWS = 1 << 9
CPL_OVERFLOW = 1 << 10
CPL_RECOVERED = 1 << 11
CPL_CORRECTED = 1 << 12
CPL_RECOVERIES_WORD = 7

# Fault-collector classes and the FAULT_STATUS bit each one sets
FC_CORRECTED = 1
FC_SCORE_CHECKSUM = 2
FC_OUT_CHECKSUM = 3
FC_LOCKSTEP = 4
FC_DEADLINE = 5
FC_REFETCH = 6
FC_UNCORRECTABLE = 7
FC_SELFTEST = 8
FC_FATAL = 15
FAULT_STATUS_BIT = {
    FC_CORRECTED: 0,
    FC_UNCORRECTABLE: 1,
    FC_SCORE_CHECKSUM: 2,
    FC_OUT_CHECKSUM: 3,
    FC_LOCKSTEP: 4,
    FC_DEADLINE: 5,
    FC_FATAL: 8,
    FC_REFETCH: 11,
}
FS_SELFTEST_PASS = 1 << 9
FS_SELFTEST_FAIL = 1 << 10

BUILD_FP8 = 1 << 0
BUILD_BIAS = 1 << 1
BUILD_SAFETY = 1 << 2
BUILD_DEFAULT = BUILD_FP8 | BUILD_BIAS | BUILD_SAFETY

FLAG_CAUSAL = 1 << 16
FLAG_BIAS = 1 << 17
FLAG_Q_E4M3 = 1 << 18
FLAG_K_E4M3 = 1 << 19
FLAG_V_E4M3 = 1 << 20
FLAG_OUT_FP32 = 1 << 21
FLAG_LSE = 1 << 22
FLAG_IRQ_ON_DONE = 1 << 23
FLAGS_DEFINED = 0x00FF0FFF

ADDRESS_FIELDS = ("q_base", "k_base", "v_base", "o_base", "lse_base", "bias_base", "completion")
STRIDE_FIELDS = (
    "q_row_stride",
    "q_head_stride",
    "k_row_stride",
    "k_head_stride",
    "v_row_stride",
    "v_head_stride",
    "o_row_stride",
    "o_head_stride",
    "lse_head_stride",
    "bias_head_stride",
)


# ----------------------------------------------------------------------------
# Memory image


class Memory:
    """Sparse byte-addressed memory; bytes never written read as zero."""

    PAGE = 4096

    def __init__(self):
        self.pages = {}

    def write(self, addr, data):
        data = bytes(data)
        offset = 0
        while offset < len(data):
            address = (addr + offset) & ADDR_MASK
            page, start = divmod(address, self.PAGE)
            count = min(len(data) - offset, self.PAGE - start)
            buffer = self.pages.setdefault(page, bytearray(self.PAGE))
            buffer[start : start + count] = data[offset : offset + count]
            offset += count

    def read(self, addr, length):
        out = bytearray(length)
        offset = 0
        while offset < length:
            address = (addr + offset) & ADDR_MASK
            page, start = divmod(address, self.PAGE)
            count = min(length - offset, self.PAGE - start)
            buffer = self.pages.get(page)
            if buffer is not None:
                out[offset : offset + count] = buffer[start : start + count]
            offset += count
        return bytes(out)


# ----------------------------------------------------------------------------
# Descriptor


@dataclass
class Descriptor:
    d: int = 64
    group: int = 1
    causal: bool = False
    bias: bool = False
    q_e4m3: bool = False
    k_e4m3: bool = False
    v_e4m3: bool = False
    out_fp32: bool = False
    lse: bool = False
    irq_on_done: bool = False
    kv_heads: int = 1
    len_q: int = 16
    len_k: int = 16
    causal_offset: int = 0
    scale: int = 0x3E000000
    q_base: int = 0
    k_base: int = 0
    v_base: int = 0
    o_base: int = 0
    lse_base: int = 0
    bias_base: int = 0
    completion: int = 0
    q_row_stride: int = 0
    q_head_stride: int = 0
    k_row_stride: int = 0
    k_head_stride: int = 0
    v_row_stride: int = 0
    v_head_stride: int = 0
    o_row_stride: int = 0
    o_head_stride: int = 0
    lse_head_stride: int = 0
    bias_head_stride: int = 0
    tag: int = 0
    # Bits that no field defines; kept so that a descriptor round-trips.
    flags_extra: int = 0
    kv_heads_extra: int = 0
    address_extra: dict = field(default_factory=dict)
    reserved: int = 0

    def words(self):
        flags = (self.d & 0xFF) | ((self.group & 0xF) << 8) | self.flags_extra
        for bit, on in (
            (FLAG_CAUSAL, self.causal),
            (FLAG_BIAS, self.bias),
            (FLAG_Q_E4M3, self.q_e4m3),
            (FLAG_K_E4M3, self.k_e4m3),
            (FLAG_V_E4M3, self.v_e4m3),
            (FLAG_OUT_FP32, self.out_fp32),
            (FLAG_LSE, self.lse),
            (FLAG_IRQ_ON_DONE, self.irq_on_done),
        ):
            if on:
                flags |= bit
        words = [
            flags,
            (self.kv_heads & 0xFFFF) | (self.kv_heads_extra << 16),
            self.len_q,
            self.len_k,
            self.causal_offset & 0xFFFFFFFF,
            self.scale,
        ]
        for name in ADDRESS_FIELDS:
            address = getattr(self, name)
            high = ((address >> 32) & 0xFF) | (self.address_extra.get(name, 0) << 8)
            words += [address & 0xFFFFFFFF, high]
        words += [getattr(self, name) for name in STRIDE_FIELDS]
        words += [self.tag, self.reserved]
        return [word & 0xFFFFFFFF for word in words]

    def pack(self):
        return struct.pack("<32I", *self.words())

    @classmethod
    def unpack(cls, data):
        words = struct.unpack("<32I", bytes(data))
        flags = words[0]
        desc = cls(
            d=flags & 0xFF,
            group=(flags >> 8) & 0xF,
            causal=bool(flags & FLAG_CAUSAL),
            bias=bool(flags & FLAG_BIAS),
            q_e4m3=bool(flags & FLAG_Q_E4M3),
            k_e4m3=bool(flags & FLAG_K_E4M3),
            v_e4m3=bool(flags & FLAG_V_E4M3),
            out_fp32=bool(flags & FLAG_OUT_FP32),
            lse=bool(flags & FLAG_LSE),
            irq_on_done=bool(flags & FLAG_IRQ_ON_DONE),
            kv_heads=words[1] & 0xFFFF,
            len_q=words[2],
            len_k=words[3],
            causal_offset=words[4] - (1 << 32) if words[4] & 0x80000000 else words[4],
            scale=words[5],
            tag=words[30],
            flags_extra=flags & ~FLAGS_DEFINED & 0xFFFFFFFF,
            kv_heads_extra=words[1] >> 16,
            reserved=words[31],
        )
        for index, name in enumerate(ADDRESS_FIELDS):
            low, high = words[6 + 2 * index], words[7 + 2 * index]
            setattr(desc, name, low | ((high & 0xFF) << 32))
            if high >> 8:
                desc.address_extra[name] = high >> 8
        for index, name in enumerate(STRIDE_FIELDS):
            setattr(desc, name, words[20 + index])
        return desc


def descriptor_errors(desc, build_cfg=BUILD_DEFAULT):
    """Reasons for DESC_ERROR; an empty list means the engine accepts the descriptor."""
    errors = []
    if desc.d not in range(32, 129, 16):
        errors.append("head dimension")
    if desc.group not in (1, 2, 4, 8):
        errors.append("group size")
    if desc.kv_heads == 0 or desc.len_q == 0 or desc.len_k == 0:
        errors.append("zero size")
    if desc.flags_extra or desc.kv_heads_extra or desc.reserved or desc.address_extra:
        errors.append("reserved bits")
    if desc.bias and not build_cfg & BUILD_BIAS:
        errors.append("bias not built")
    if (desc.q_e4m3 or desc.k_e4m3 or desc.v_e4m3) and not build_cfg & BUILD_FP8:
        errors.append("E4M3 not built")

    for tensor in ("q", "k", "v", "o"):
        for name in (f"{tensor}_base", f"{tensor}_row_stride", f"{tensor}_head_stride"):
            if getattr(desc, name) % 16:
                errors.append(f"{name} alignment")
    if desc.lse and (desc.lse_base % 4 or desc.lse_head_stride % 4):
        errors.append("log-sum-exp alignment")
    if desc.bias and (desc.bias_base % 64 or desc.bias_head_stride % 64):
        errors.append("bias alignment")
    if desc.completion % 64:
        errors.append("completion alignment")

    q_row = desc.d * (1 if desc.q_e4m3 else 2)
    k_row = desc.d * (1 if desc.k_e4m3 else 2)
    v_row = desc.d * (1 if desc.v_e4m3 else 2)
    o_row = desc.d * (4 if desc.out_fp32 else 2)
    for name, size in (
        ("q_row_stride", q_row),
        ("k_row_stride", k_row),
        ("v_row_stride", v_row),
        ("o_row_stride", o_row),
    ):
        if getattr(desc, name) < size:
            errors.append(f"{name} below one row")
    return errors


# ----------------------------------------------------------------------------
# Job


@dataclass
class JobResult:
    """Outcome of one job. check_failures lists every slice checksum
    comparison that failed in the model, as (kind, head, row, tile), and every
    drain check that failed, with tile -1; it must stay empty, because a
    fault-free engine never trips a check. checks_run and checks_skipped
    count the slice checks, drain_checks_run the drain checks."""

    status: int
    writes: list  # (address, bytes) in the order the model produces them
    completion_addr: int
    completion: bytes
    masked_count: int = 0
    nan: bool = False
    overflow: bool = False
    check_failures: list = field(default_factory=list)
    checks_skipped: int = 0
    checks_run: int = 0
    drain_checks_run: int = 0


def completion_record(status, desc, index, masked_count=0, nan=False, overflow=False, recoveries=0,
                      corrected=False):
    word0 = status
    if nan:
        word0 |= CPL_NAN
    if masked_count:
        word0 |= CPL_MASKED_ROWS
    if overflow:
        word0 |= CPL_OVERFLOW
    if recoveries:
        word0 |= CPL_RECOVERED
    if corrected:
        word0 |= CPL_CORRECTED
    words = [word0, desc.tag, index & 0x1FFF, min(masked_count, 0xFFFFFFFF)] + [0] * 12
    words[CPL_RECOVERIES_WORD] = min(recoveries, 0xFFFFFFFF)
    return struct.pack("<16I", *words)


def with_recovery(record, recoveries=0, corrected=False, status=None):
    """A completion record as a job that recovered from faults writes it: the same outputs,
    RECOVERED and RECOVERIES from the rollbacks, CORRECTED from ECC corrections, and
    optionally another status code."""
    words = list(struct.unpack("<16I", record))
    if status is not None:
        words[0] = (words[0] & ~0xFF) | status
    words[0] &= ~(CPL_RECOVERED | CPL_CORRECTED)
    if recoveries:
        words[0] |= CPL_RECOVERED
    if corrected:
        words[0] |= CPL_CORRECTED
    words[CPL_RECOVERIES_WORD] = min(recoveries, 0xFFFFFFFF)
    return struct.pack("<16I", *words)


def fault_status(classes):
    """FAULT_STATUS bits that a set of fault-collector classes sets."""
    value = 0
    for fault_class in classes:
        if fault_class in FAULT_STATUS_BIT:
            value |= 1 << FAULT_STATUS_BIT[fault_class]
    return value


def _read_rows(memory, base, stride, count, width):
    data = bytearray()
    for row in range(count):
        data += memory.read(base + row * stride, width)
    return np.frombuffer(bytes(data), dtype=np.uint8).reshape(count, width)


def _load_tensor(memory, base, row_stride, rows, valid, d, e4m3, padded):
    """Rows 0 .. padded-1 of one head as BF16; rows at or beyond valid are zero."""
    out = np.zeros((padded, d), dtype=np.uint16)
    if e4m3:
        raw = _read_rows(memory, base, row_stride, valid, d)
        out[:valid] = fa.e4m3_to_bf16(raw)
    else:
        raw = _read_rows(memory, base, row_stride, valid, 2 * d)
        out[:valid] = raw.view("<u2")
    return out


def active_tiles(desc, row_pos):
    """Number of active key tiles (a prefix) of the sub-block starting at row_pos."""
    tiles = -(-desc.len_k // TILE)
    if not desc.causal:
        return tiles
    last_row = min(row_pos + SUB_ROWS, desc.len_q) - 1
    last_key = last_row + desc.causal_offset
    if last_key < 0:
        return 0
    return min(tiles, last_key // TILE + 1)


@dataclass
class _SubBlock:
    head: int
    row_pos: int
    tiles: int


def _query_blocks(desc, kv_head):
    """Sub-blocks of each query block of one K/V head, in block order."""
    per_head = BLOCK_ROWS // desc.group
    blocks = -(-desc.len_q // per_head)
    for block in range(blocks):
        subs = []
        for sub in range(BLOCK_ROWS // SUB_ROWS):
            head = kv_head * desc.group + sub // (per_head // SUB_ROWS)
            row_pos = block * per_head + (sub % (per_head // SUB_ROWS)) * SUB_ROWS
            if row_pos < desc.len_q:
                subs.append(_SubBlock(head, row_pos, active_tiles(desc, row_pos)))
        yield subs


def scale_operand(scale):
    # A subnormal SCALE is read as a zero of its sign, like every other
    # subnormal operand of the engine.
    if (scale >> 23) & 0xFF == 0:
        return scale & fa.F32_SIGN
    return scale


def run_job(desc_bytes, memory, build_cfg=BUILD_DEFAULT, index=0, checks=True):
    """Run one job and return its JobResult.

    The loops follow the engine's schedule where it affects bits: K/V heads,
    query blocks of 128/G queries of each of the G heads, key tiles in
    order, and in each tile the sub-blocks whose causal prefix reaches it.
    """
    desc = Descriptor.unpack(desc_bytes)
    completion_addr = desc.completion & ADDR_MASK & ~(BEAT - 1)
    if descriptor_errors(desc, build_cfg):
        record = completion_record(ST_DESC_ERROR, desc, index)
        return JobResult(ST_DESC_ERROR, [], completion_addr, record)

    d = desc.d
    tiles = -(-desc.len_k // TILE)
    key_pad = tiles * TILE
    c = fa.scale_constant(np.uint32(scale_operand(desc.scale)))
    result = JobResult(ST_OK, [], completion_addr, b"")
    masked_count = 0

    for kv_head in range(desc.kv_heads):
        k_base = desc.k_base + kv_head * desc.k_head_stride
        v_base = desc.v_base + kv_head * desc.v_head_stride
        k_all = _load_tensor(memory, k_base, desc.k_row_stride, key_pad, desc.len_k, d, desc.k_e4m3, key_pad)
        v_all = _load_tensor(memory, v_base, desc.v_row_stride, key_pad, desc.len_k, d, desc.v_e4m3, key_pad)
        q_cache = {}

        for subs in _query_blocks(desc, kv_head):
            state = _BlockState(desc, memory, subs, q_cache)
            for tile in range(max((sub.tiles for sub in subs), default=0)):
                keys = slice(tile * TILE, (tile + 1) * TILE)
                state.run_tile(tile, k_all[keys], v_all[keys], c, checks, result)
            masked_count += state.drain(result, checks)

    result.masked_count = masked_count
    result.completion = completion_record(ST_OK, desc, index, masked_count, result.nan, result.overflow)
    return result


class _BlockState:
    """Row state and O of the sub-blocks of one resident query block."""

    def __init__(self, desc, memory, subs, q_cache):
        self.desc = desc
        self.memory = memory
        self.subs = subs
        rows = len(subs) * SUB_ROWS
        self.q = np.zeros((rows, desc.d), dtype=np.uint16)
        self.position = np.zeros(rows, dtype=np.int64)
        for index, sub in enumerate(subs):
            if sub.head not in q_cache:
                padded = -(-desc.len_q // SUB_ROWS) * SUB_ROWS
                q_cache[sub.head] = _load_tensor(
                    memory,
                    desc.q_base + sub.head * desc.q_head_stride,
                    desc.q_row_stride,
                    padded,
                    desc.len_q,
                    desc.d,
                    desc.q_e4m3,
                    padded,
                )
            rows_of_sub = slice(index * SUB_ROWS, (index + 1) * SUB_ROWS)
            self.q[rows_of_sub] = q_cache[sub.head][sub.row_pos : sub.row_pos + SUB_ROWS]
            self.position[rows_of_sub] = sub.row_pos + np.arange(SUB_ROWS)
        self.q_flag = fa.bf16_non_finite(self.q).any(axis=1)

        self.m = np.full(rows, fa.F32_NEG_INF, dtype=np.uint32)
        self.l = np.zeros(rows, dtype=np.uint32)
        self.o = np.zeros((rows, desc.d), dtype=np.uint32)
        self.c_sum = np.zeros(rows, dtype=np.uint32)
        self.a_sum = np.zeros(rows, dtype=np.uint32)

    def _bias(self, sub, tile):
        desc = self.desc
        tiles = -(-desc.len_k // TILE)
        addr = desc.bias_base + sub.head * desc.bias_head_stride + ((sub.row_pos // SUB_ROWS) * tiles + tile) * 512
        return np.frombuffer(self.memory.read(addr, 512), dtype="<u2").reshape(SUB_ROWS, TILE)

    def run_tile(self, tile, k, v, c, checks, result):
        desc = self.desc
        active = [index for index, sub in enumerate(self.subs) if tile < sub.tiles]
        rows = np.concatenate([np.arange(index * SUB_ROWS, (index + 1) * SUB_ROWS) for index in active])
        first = np.full(rows.size, tile == 0)

        # Score
        s = fa.scores(self.q[rows], k)

        # Softmax
        keys = tile * TILE + np.arange(TILE)
        masked = np.broadcast_to(keys[None, :] >= desc.len_k, (rows.size, TILE))
        if desc.causal:
            masked = masked | (keys[None, :] > self.position[rows, None] + desc.causal_offset)
        bias = None
        if desc.bias:
            bias = np.concatenate([self._bias(self.subs[index], tile) for index in active])
        x = fa.softmax_x(s, c, masked, bias)
        m_old = np.where(first, np.uint32(fa.F32_NEG_INF), self.m[rows])
        l_old = np.where(first, np.uint32(0), self.l[rows])
        m_new, l_new, alpha, p = fa.softmax_step(x, m_old, l_old)

        # Output
        o_new = fa.output_pe(p, v, alpha, self.o[rows], first)

        # Checks
        if checks:
            ksum, kabs, vsum, vabs, k_flush, v_flush = fa.tile_sums(k, v)
            k_flag = fa.bf16_non_finite(k).any()
            v_flag = fa.bf16_non_finite(v).any()
            score_pass, score_finite = fa.score_check(self.q[rows], ksum, kabs, s)
            out_pass, out_finite, c_new, a_new = fa.output_check(
                p, vsum, vabs, alpha, self.c_sum[rows], self.a_sum[rows], first, o_new
            )
            score_run = ~self.q_flag[rows] & ~k_flag & ~k_flush & score_finite
            out_run = ~self.q_flag[rows] & ~k_flag & ~v_flag & ~v_flush & out_finite
            for kind, run, passes in (("score", score_run, score_pass), ("output", out_run, out_pass)):
                result.checks_run += int(run.sum())
                result.checks_skipped += int((~run).sum())
                for row in np.nonzero(run & ~passes)[0]:
                    sub = self.subs[rows[row] // SUB_ROWS]
                    result.check_failures.append((kind, sub.head, int(self.position[rows[row]]), tile))
            self.c_sum[rows] = c_new
            self.a_sum[rows] = a_new

        self.m[rows] = m_new
        self.l[rows] = l_new
        self.o[rows] = o_new

    def drain(self, result, checks=True):
        """Normalize and write every row below L_q; returns the fully masked row count."""
        desc = self.desc
        out, lse, masked = fa.normalize(self.m, self.l, self.o)
        if checks:
            passes, finite = fa.drain_check(self.o, self.c_sum, self.a_sum)
            run = finite & (self.position < desc.len_q)
            result.drain_checks_run += int(run.sum())
            for row in np.nonzero(run & ~passes)[0]:
                sub = self.subs[row // SUB_ROWS]
                result.check_failures.append(("drain", sub.head, int(sub.row_pos + row % SUB_ROWS), -1))
        if desc.out_fp32:
            values = out
            nonfinite = out
        else:
            values = fa.f32_to_bf16(out)
            nonfinite = fa.bf16_to_f32(values)

        count = 0
        for index, sub in enumerate(self.subs):
            for r in range(SUB_ROWS):
                row = index * SUB_ROWS + r
                position = sub.row_pos + r
                if position >= desc.len_q:
                    continue
                addr = desc.o_base + sub.head * desc.o_head_stride + position * desc.o_row_stride
                data = values[row].astype("<u4" if desc.out_fp32 else "<u2").tobytes()
                result.writes.append((addr & ADDR_MASK, data))
                result.nan |= bool(fa.f32_is_nan(nonfinite[row]).any())
                result.overflow |= bool(fa.f32_is_inf(nonfinite[row]).any())
                if desc.lse:
                    addr = desc.lse_base + sub.head * desc.lse_head_stride + 4 * position
                    result.writes.append((addr & ADDR_MASK, struct.pack("<I", int(lse[row]))))
                    result.nan |= bool(fa.f32_is_nan(lse[row]))
                count += int(masked[row])
        return count


def head_inputs(desc, memory, head):
    """BF16 bit patterns of query head h as the engine sees them: q (L_q, d),
    k and v (L_k, d) and the bias (L_q, L_k) or None."""
    kv_head = head // desc.group
    q_base = desc.q_base + head * desc.q_head_stride
    k_base = desc.k_base + kv_head * desc.k_head_stride
    v_base = desc.v_base + kv_head * desc.v_head_stride
    q = _load_tensor(memory, q_base, desc.q_row_stride, desc.len_q, desc.len_q, desc.d, desc.q_e4m3, desc.len_q)
    k = _load_tensor(memory, k_base, desc.k_row_stride, desc.len_k, desc.len_k, desc.d, desc.k_e4m3, desc.len_k)
    v = _load_tensor(memory, v_base, desc.v_row_stride, desc.len_k, desc.len_k, desc.d, desc.v_e4m3, desc.len_k)
    bias = None
    if desc.bias:
        tiles = -(-desc.len_k // TILE)
        groups = -(-desc.len_q // SUB_ROWS)
        plane = memory.read(desc.bias_base + head * desc.bias_head_stride, groups * tiles * 512)
        blocks = np.frombuffer(plane, dtype="<u2").reshape(groups, tiles, SUB_ROWS, TILE)
        bias = blocks.transpose(0, 2, 1, 3).reshape(groups * SUB_ROWS, tiles * TILE)
        bias = bias[: desc.len_q, : desc.len_k].astype(np.uint16)
    return q, k, v, bias


def head_outputs(desc, result, head):
    """Outputs (L_q, d) as FP32 bit patterns and log-sum-exp (L_q,) of one head, from the write list."""
    image = Memory()
    for addr, data in result.writes:
        image.write(addr, data)
    width = 4 if desc.out_fp32 else 2
    rows = _read_rows(image, desc.o_base + head * desc.o_head_stride, desc.o_row_stride, desc.len_q, desc.d * width)
    if desc.out_fp32:
        out = rows.view("<u4").astype(np.uint32)
    else:
        out = rows.view("<u2").astype(np.uint32) << 16
    lse = None
    if desc.lse:
        lse = np.frombuffer(image.read(desc.lse_base + head * desc.lse_head_stride, 4 * desc.len_q), dtype="<u4")
    return out, lse


def layout_job(desc, q, k, v, bias=None, base=0x1_0000_0000):
    """Lay tensors out head-major in a fresh Memory and fill the descriptor's
    bases and strides.

    q (H_kv * G, L_q, d), k and v (H_kv, L_k, d) hold BF16 bit patterns, or
    E4M3 codes for a tensor whose E4M3 flag is set. bias (H, L_q, L_k) holds
    BF16 bit patterns, with H = 1 for a plane shared by every head; the BIAS
    flag follows it. The sizes in desc are set from the arrays. Returns the
    memory.
    """
    memory = Memory()
    desc.kv_heads, desc.len_k, desc.d = k.shape
    desc.len_q = q.shape[1]
    desc.group = q.shape[0] // k.shape[0]
    cursor = [base]

    def place(size, align=4096):
        address = -(-cursor[0] // align) * align
        cursor[0] = address + size
        return address

    def put(array, e4m3):
        heads, rows, width = array.shape
        element = 1 if e4m3 else 2
        row_bytes = -(-width * element // 16) * 16
        address = place(heads * rows * row_bytes)
        for head in range(heads):
            for row in range(rows):
                data = array[head, row].astype(np.uint8 if e4m3 else "<u2").tobytes()
                memory.write(address + (head * rows + row) * row_bytes, data)
        return address, row_bytes, rows * row_bytes

    desc.q_base, desc.q_row_stride, desc.q_head_stride = put(q, desc.q_e4m3)
    desc.k_base, desc.k_row_stride, desc.k_head_stride = put(k, desc.k_e4m3)
    desc.v_base, desc.v_row_stride, desc.v_head_stride = put(v, desc.v_e4m3)

    o_row = desc.d * (4 if desc.out_fp32 else 2)
    desc.o_base = place(q.shape[0] * desc.len_q * o_row)
    desc.o_row_stride, desc.o_head_stride = o_row, desc.len_q * o_row
    desc.lse_head_stride = -(-4 * desc.len_q // 64) * 64
    desc.lse_base = place(q.shape[0] * desc.lse_head_stride)
    desc.completion = place(64)

    desc.bias = bias is not None
    if bias is not None:
        tiles = -(-desc.len_k // TILE)
        groups = -(-desc.len_q // SUB_ROWS)
        plane = groups * tiles * 512
        desc.bias_base = place(bias.shape[0] * plane)
        desc.bias_head_stride = plane if bias.shape[0] > 1 else 0
        padded = np.zeros((bias.shape[0], groups * SUB_ROWS, tiles * TILE), dtype=np.uint16)
        padded[:, : desc.len_q, : desc.len_k] = bias
        for head in range(bias.shape[0]):
            for group in range(groups):
                for tile in range(tiles):
                    block = padded[head, group * SUB_ROWS : (group + 1) * SUB_ROWS, tile * TILE : (tile + 1) * TILE]
                    addr = desc.bias_base + head * plane + (group * tiles + tile) * 512
                    memory.write(addr, block.astype("<u2").tobytes())
    return memory


# ----------------------------------------------------------------------------
# Write images and files


def write_image(writes):
    """Final bytes of a write list: (values, conflicts), dicts keyed by address."""
    values, conflicts = {}, set()
    for addr, data in writes:
        for offset, byte in enumerate(data):
            address = (addr + offset) & ADDR_MASK
            if address in values and values[address] != byte:
                conflicts.add(address)
            values[address] = byte
    return values, conflicts


def expected_lines(result):
    values, conflicts = write_image(result.writes)
    beats = sorted({address & ~(BEAT - 1) for address in values})
    lines = []
    for beat in beats:
        strb = conflict_mask = data = 0
        for n in range(BEAT):
            address = beat + n
            if address in conflicts:
                conflict_mask |= 1 << n
            elif address in values:
                strb |= 1 << n
                data |= values[address] << (8 * n)
        if strb:
            lines.append(f"W {beat:010x} {strb:016x} {data:0128x}")
        if conflict_mask:
            lines.append(f"U {beat:010x} {conflict_mask:016x}")
    record = int.from_bytes(result.completion, "little")
    lines.append(f"C {result.completion_addr:010x} {record:0128x}")
    return lines


def read_job_file(path):
    memory = Memory()
    desc = None
    index = 0
    build_cfg = BUILD_DEFAULT
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split("#", 1)[0].split()
            if not fields:
                continue
            kind = fields[0]
            if kind == "D" and len(fields) == 2:
                desc = int(fields[1], 16).to_bytes(128, "little")
            elif kind == "M" and len(fields) == 3:
                memory.write(int(fields[1], 16), int(fields[2], 16).to_bytes(BEAT, "little"))
            elif kind == "I" and len(fields) == 2:
                index = int(fields[1], 16)
            elif kind == "B" and len(fields) == 2:
                build_cfg = int(fields[1], 16)
            else:
                raise ValueError(f"{path}:{number}: cannot parse '{line.strip()}'")
    if desc is None:
        raise ValueError(f"{path}: no descriptor line")
    return desc, memory, index, build_cfg


def write_job_file(path, desc_bytes, memory, index=0, build_cfg=BUILD_DEFAULT):
    with open(path, "w") as handle:
        handle.write(f"D {int.from_bytes(bytes(desc_bytes), 'little'):0256x}\n")
        handle.write(f"I {index:x}\n")
        handle.write(f"B {build_cfg:x}\n")
        for page in sorted(memory.pages):
            buffer = memory.pages[page]
            for start in range(0, Memory.PAGE, BEAT):
                beat = buffer[start : start + BEAT]
                if any(beat):
                    address = page * Memory.PAGE + start
                    handle.write(f"M {address:010x} {int.from_bytes(beat, 'little'):0128x}\n")


def main(argv):
    if len(argv) != 3:
        sys.stderr.write("usage: rzf_model.py JOB_FILE OUT_FILE\n")
        return 2
    desc, memory, index, build_cfg = read_job_file(argv[1])
    result = run_job(desc, memory, build_cfg, index)
    with open(argv[2], "w") as handle:
        handle.write("\n".join(expected_lines(result)) + "\n")
    if result.check_failures:
        sys.stderr.write(f"checksum comparison failed in the model: {result.check_failures[:4]}\n")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
