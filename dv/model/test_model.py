"""Job-level model: corner cases, schedule effects, status and descriptor errors."""

import struct
import subprocess
import sys
from pathlib import Path

import ml_dtypes
import numpy as np
import pytest

import rzf_arith as fa
import rzf_fp64 as f64
import rzf_model as rm

HERE = Path(__file__).resolve().parent
SCALE_LN2 = fa.LN2  # scale (*) LOG2E is exactly 1.0, so x equals the score


def bf16(values):
    return np.asarray(values, dtype=np.float64).astype(ml_dtypes.bfloat16).view(np.uint16)


def gaussian(rng, shape):
    return bf16(rng.standard_normal(shape))


def run(q, k, v, bias=None, build_cfg=rm.BUILD_DEFAULT, **fields):
    desc = rm.Descriptor(**fields)
    memory = rm.layout_job(desc, q, k, v, bias)
    result = rm.run_job(desc.pack(), memory, build_cfg)
    assert result.check_failures == []
    return desc, memory, result


def outputs(desc, result, head=0):
    out, lse = rm.head_outputs(desc, result, head)
    return out, lse


def status_word(result):
    return struct.unpack_from("<I", result.completion, 0)[0]


def record_word(result, index):
    return struct.unpack_from("<I", result.completion, 4 * index)[0]


def one_hot_keys(scores, d=32):
    """K rows whose score against q = e0 is the given value."""
    k = np.zeros((len(scores), d))
    k[:, 0] = scores
    return bf16(k)


# ----------------------------------------------------------------------------
# Softmax corner cases


def test_new_maximum_130_binades_up():
    # Tile 0 gives x = 0 for every key; key 20 in tile 1 gives x = 130, so
    # alpha = exp2(-130) flushes to +0 and tile 0 is dropped entirely.
    d = 32
    scores = np.zeros(32)
    scores[20] = 130.0
    q = bf16(np.eye(1, d))[None].repeat(16, axis=1)
    k = one_hot_keys(scores, d)[None]
    v = np.full((1, 32, d), 1000.0)
    v[0, 20] = np.linspace(-1, 1, d)
    v[0, 16:] = np.where(np.arange(16)[:, None] == 4, v[0, 16:], 7.0)
    desc, memory, result = run(q, k, bf16(v), scale=SCALE_LN2, lse=True, out_fp32=True)

    out, lse = outputs(desc, result)
    assert (out == fa.f32_value(fa.bf16_to_f32(bf16(v[0, 20]))).astype(np.float32).view(np.uint32)).all()
    # (m (+) lg(1)) (*) LN2 with m = 130
    assert (lse == int(fa.fmul(np.uint32(np.float32(130.0).view(np.uint32)), np.uint32(fa.LN2)))).all()

    m_new, l_new, alpha, p = fa.softmax_step(
        np.array([[fa.F32_NEG_INF] * 4 + [int(np.float32(130.0).view(np.uint32))] + [0] * 11], dtype=np.uint32),
        np.array([0], dtype=np.uint32),
        np.array([int(np.float32(16.0).view(np.uint32))], dtype=np.uint32),
    )
    assert int(alpha[0]) == 0
    assert int(l_new[0]) == fa.F32_ONE
    assert int(m_new[0]) == int(np.float32(130.0).view(np.uint32))


def test_maximum_129_binades_up_keeps_a_tiny_alpha():
    m_new, l_new, alpha, _ = fa.softmax_step(
        np.array([[int(np.float32(126.0).view(np.uint32))] + [fa.F32_NEG_INF] * 15], dtype=np.uint32),
        np.array([0], dtype=np.uint32),
        np.array([fa.F32_ONE], dtype=np.uint32),
    )
    assert int(alpha[0]) == 0x00800000
    assert int(l_new[0]) == fa.F32_ONE


def test_fully_masked_rows_and_empty_prefix():
    # offset -20: rows 0..19 see no key. Sub-block 0 (rows 0..15) has an
    # empty prefix and issues no slice; rows 16..19 are masked inside an
    # active sub-block.
    rng = np.random.default_rng(41)
    q, k, v = gaussian(rng, (1, 32, 32)), gaussian(rng, (1, 32, 32)), gaussian(rng, (1, 32, 32))
    desc, memory, result = run(q, k, v, causal=True, causal_offset=-20, lse=True)
    assert rm.active_tiles(desc, 0) == 0
    assert rm.active_tiles(desc, 16) == 1

    out, lse = outputs(desc, result)
    assert (out[:20] == 0).all()
    assert (lse[:20] == fa.F32_NEG_INF).all()
    assert (lse[20:] != fa.F32_NEG_INF).all()
    assert result.masked_count == 20
    assert record_word(result, 3) == 20
    assert status_word(result) == rm.CPL_MASKED_ROWS
    accuracy = f64.job_accuracy(desc.pack(), memory, result)
    assert accuracy["outside"] == 0


def test_whole_block_empty_prefix():
    # L_q = 256 and L_k = 128 with offset -128: the first 128 rows see nothing
    rng = np.random.default_rng(42)
    q, k, v = gaussian(rng, (1, 256, 32)), gaussian(rng, (1, 128, 32)), gaussian(rng, (1, 128, 32))
    desc, memory, result = run(q, k, v, causal=True, causal_offset=-128, lse=True)
    out, lse = outputs(desc, result)
    assert (out[:128] == 0).all() and (lse[:128] == fa.F32_NEG_INF).all()
    assert result.masked_count == 128
    assert f64.job_accuracy(desc.pack(), memory, result)["outside"] == 0


def test_causal_tiles_beyond_the_diagonal_are_skipped():
    # A NaN in V of key 40 (tile 2) reaches only the sub-blocks whose prefix
    # includes tile 2. Rows 16..31 end at tile 1 (key 31 + 0), so they stay
    # finite; rows 32..47 process tile 2 and see 0 * NaN in every column.
    rng = np.random.default_rng(43)
    q, k, v = gaussian(rng, (1, 48, 32)), gaussian(rng, (1, 48, 32)), gaussian(rng, (1, 48, 32))
    v[0, 47, 3] = 0x7FC0
    desc, memory, result = run(q, k, v, causal=True, causal_offset=0)
    out, _ = outputs(desc, result)
    assert not fa.f32_is_nan(out[:32]).any()
    assert fa.f32_is_nan(out[32:, 3]).all()
    assert not fa.f32_is_nan(out[32:, :3]).any()
    assert status_word(result) == rm.CPL_NAN


def test_nan_inputs():
    rng = np.random.default_rng(44)
    q, k, v = gaussian(rng, (1, 32, 32)), gaussian(rng, (1, 32, 32)), gaussian(rng, (1, 32, 32))
    q[0, 5, 7] = 0x7FC0  # query row 5
    k[0, 9, 0] = 0xFFC1  # key 9, visible to rows 9 and up
    desc, memory, result = run(q, k, v, causal=True, lse=True)
    out, lse = outputs(desc, result)
    nan_rows = fa.f32_is_nan(out).all(axis=1)
    assert nan_rows.tolist() == [i == 5 or i >= 9 for i in range(32)]
    assert fa.f32_is_nan(lse).tolist() == nan_rows.tolist()
    assert status_word(result) == rm.CPL_NAN
    # a NaN score at a masked position is -inf: rows 0..8 never see key 9
    assert not fa.f32_is_nan(out[:5]).any()


def test_infinite_score_makes_the_row_nan():
    d = 32
    q = bf16(np.eye(1, d))[None].repeat(16, axis=1)
    k = one_hot_keys(np.r_[np.inf, np.zeros(15)], d)[None]
    v = bf16(np.ones((1, 16, d)))
    desc, memory, result = run(q, k, v, scale=SCALE_LN2)
    out, _ = outputs(desc, result)
    assert fa.f32_is_nan(out).all()


def test_overflow_status():
    # 16 equal scores with V at the BF16 maximum: O overflows to +inf
    d = 32
    q = bf16(np.zeros((1, 16, d)))
    k = bf16(np.zeros((1, 16, d)))
    v = np.full((1, 16, d), 0x7F7F, dtype=np.uint16)
    desc, memory, result = run(q, k, v)
    out, _ = outputs(desc, result)
    assert (out == fa.F32_POS_INF).all()
    assert status_word(result) == rm.CPL_OVERFLOW


def underflow_job(binades, d):
    scores = np.zeros(32)
    scores[3] = float(binades)
    q = bf16(np.eye(1, d))[None].repeat(16, axis=1)
    k = one_hot_keys(scores, d)[None]
    v = bf16(np.full((1, 32, d), 2.0**-110))
    desc = rm.Descriptor(scale=SCALE_LN2)
    memory = rm.layout_job(desc, q, k, v)
    return rm.run_job(desc.pack(), memory)


@pytest.mark.parametrize("binades", [19, 20, 21])
def test_design_review_underflow_case(binades, monkeypatch):
    # V = 2^-110 everywhere; key 3 has x = binades and every other key x = 0.
    # In tile 1 each product P16 * V (2^-129 and below) flushes in the
    # output PE while P16 * vsum does not, and the absolute term 2^-116 of
    # the tolerance must cover the difference.
    for d in (32, 128):
        result = underflow_job(binades, d)
        assert result.checks_run == 2 * 2 * 16 and result.checks_skipped == 0
        assert result.drain_checks_run == 16
        assert result.check_failures == []

    # Without the absolute term the 19 and 20 binade cases fail, so they do
    # reach it.
    monkeypatch.setattr(fa, "TOL_ABS", 0)
    if binades in (19, 20):
        assert underflow_job(binades, 32).check_failures != []


# ----------------------------------------------------------------------------
# Inputs and schedule


def test_e4m3_job_equals_converted_bf16_job():
    rng = np.random.default_rng(45)
    codes = [rng.integers(0, 256, (2, 40, 48)).astype(np.uint8) for _ in range(3)]
    for array in codes:
        array[array & 0x7F == 0x7F] = 0x38  # no NaN here
    q, k, v = codes[0], codes[1][:1], codes[2][:1]
    e4m3 = run(q, k, v, q_e4m3=True, k_e4m3=True, v_e4m3=True, lse=True)
    bf = run(fa.e4m3_to_bf16(q), fa.e4m3_to_bf16(k), fa.e4m3_to_bf16(v), lse=True)
    for head in range(2):
        assert all((a == b).all() for a, b in zip(outputs(e4m3[0], e4m3[2], head), outputs(bf[0], bf[2], head)))


def test_e4m3_nan_inputs():
    rng = np.random.default_rng(46)
    q = rng.integers(0, 0x70, (1, 16, 32)).astype(np.uint8)
    k = rng.integers(0, 0x70, (1, 16, 32)).astype(np.uint8)
    v = rng.integers(0, 0x70, (1, 16, 32)).astype(np.uint8)
    q[0, 2, 0] = 0x7F
    k[0, 5, 1] = 0xFF
    desc, memory, result = run(q, k, v, q_e4m3=True, k_e4m3=True, causal=True, causal_offset=-1)
    out, _ = outputs(desc, result)
    nan_rows = fa.f32_is_nan(out).all(axis=1)
    # row 0 sees no key; row 2 has the NaN query; rows 6.. see key 5
    assert nan_rows.tolist() == [i == 2 or i >= 6 for i in range(16)]
    assert (out[0] == 0).all()
    assert status_word(result) == rm.CPL_NAN | rm.CPL_MASKED_ROWS

    v[0, 3, 4] = 0x7F
    desc, memory, result = run(q, k, v, v_e4m3=True)
    out, _ = outputs(desc, result)
    assert fa.f32_is_nan(out[:, 4]).all()
    assert not fa.f32_is_nan(np.delete(out, 4, axis=1)).any()


def test_grouped_queries_equal_single_heads():
    # G = 2 packs 64 queries of each head into a block; bits must not change.
    rng = np.random.default_rng(47)
    q = gaussian(rng, (4, 150, 48))
    k = gaussian(rng, (2, 70, 48))
    v = gaussian(rng, (2, 70, 48))
    grouped = run(q, k, v, causal=True, causal_offset=-9, lse=True)
    assert f64.job_accuracy(grouped[0].pack(), grouped[1], grouped[2])["outside"] == 0
    for head in range(4):
        kv = slice(head // 2, head // 2 + 1)
        single = run(q[head : head + 1], k[kv], v[kv], causal=True, causal_offset=-9, lse=True)
        for a, b in zip(outputs(grouped[0], grouped[2], head), outputs(single[0], single[2])):
            assert (a == b).all()


def test_query_blocks_of_each_group_size():
    rng = np.random.default_rng(48)
    for group in (1, 2, 4, 8):
        desc = rm.Descriptor(group=group, len_q=300, len_k=50)
        for kv_head in range(2):
            subs = [sub for block in rm._query_blocks(desc, kv_head) for sub in block]
            heads = sorted({sub.head for sub in subs})
            assert heads == list(range(kv_head * group, (kv_head + 1) * group))
            for head in heads:
                positions = sorted(sub.row_pos for sub in subs if sub.head == head)
                assert positions == list(range(0, 300, 16))


def test_tails_and_strided_layout():
    # L_q = 37 and L_k = 45 are not tile multiples; outputs are written into
    # rows with gaps, and nothing outside the row bytes is written.
    rng = np.random.default_rng(49)
    q, k, v = gaussian(rng, (2, 37, 64)), gaussian(rng, (1, 45, 64)), gaussian(rng, (1, 45, 64))
    desc = rm.Descriptor(lse=True)
    memory = rm.layout_job(desc, q, k, v)
    desc.o_base = 0x2_0000_0000
    desc.o_row_stride = 3 * 128
    desc.o_head_stride = 128
    result = rm.run_job(desc.pack(), memory)
    values, conflicts = rm.write_image(result.writes)
    assert not conflicts
    o_bytes = {
        desc.o_base + h * 128 + i * 3 * 128 + n for h in range(2) for i in range(37) for n in range(128)
    }
    lse_bytes = {desc.lse_base + h * desc.lse_head_stride + n for h in range(2) for n in range(4 * 37)}
    assert set(values) == o_bytes | lse_bytes
    assert f64.job_accuracy(desc.pack(), memory, result)["outside"] == 0


def test_bias():
    rng = np.random.default_rng(50)
    q, k, v = gaussian(rng, (2, 40, 32)), gaussian(rng, (1, 35, 32)), gaussian(rng, (1, 35, 32))
    bias = bf16(rng.standard_normal((2, 40, 35)) * 4)
    desc, memory, result = run(q, k, v, bias=bias, lse=True)
    accuracy = f64.job_accuracy(desc.pack(), memory, result)
    assert accuracy["outside"] == 0

    # padding entries are read but have no effect
    tiles = 3
    for head in range(2):
        block = desc.bias_base + head * desc.bias_head_stride + (2 * tiles + 2) * 512
        memory.write(block + 15 * 32, b"\xc0\x7f" * 16)  # row 47, beyond L_q
        memory.write(block + 0 * 32 + 3 * 2, b"\xc0\x7f")  # row 32, key 35
    again = rm.run_job(desc.pack(), memory)
    assert again.writes == result.writes


def test_shared_bias_plane():
    rng = np.random.default_rng(51)
    q, k, v = gaussian(rng, (2, 16, 32)), gaussian(rng, (2, 16, 32)), gaussian(rng, (2, 16, 32))
    bias = bf16(rng.standard_normal((1, 16, 16)))
    desc, memory, result = run(q, k, v, bias=bias)
    assert desc.bias_head_stride == 0
    assert f64.job_accuracy(desc.pack(), memory, result)["outside"] == 0


def test_fp32_output_and_lse_against_fp64():
    rng = np.random.default_rng(52)
    q, k, v = gaussian(rng, (1, 64, 64)), gaussian(rng, (1, 100, 64)), gaussian(rng, (1, 100, 64))
    desc, memory, result = run(q, k, v, out_fp32=True, lse=True, scale=int(np.float32(0.125).view(np.uint32)))
    accuracy = f64.job_accuracy(desc.pack(), memory, result)
    assert accuracy["outside"] == 0
    _, lse = outputs(desc, result)
    qv, kv = fa.bf16_value(q[0]), fa.bf16_value(k[0])
    x = qv @ kv.T * 0.125
    reference = np.log(np.exp(x).sum(axis=1))
    assert np.abs(fa.f32_value(lse) - reference).max() <= 2.0**-18


def test_subnormal_scale_reads_as_zero():
    rng = np.random.default_rng(53)
    q, k, v = gaussian(rng, (1, 16, 32)), gaussian(rng, (1, 16, 32)), gaussian(rng, (1, 16, 32))
    tiny = run(q, k, v, scale=0x00000123)
    zero = run(q, k, v, scale=0)
    assert tiny[2].writes == zero[2].writes


# ----------------------------------------------------------------------------
# Descriptor errors


def good_descriptor():
    rng = np.random.default_rng(54)
    desc = rm.Descriptor(lse=True)
    memory = rm.layout_job(desc, gaussian(rng, (1, 16, 32)), gaussian(rng, (1, 16, 32)), gaussian(rng, (1, 16, 32)))
    return desc, memory


DESC_ERRORS = [
    ("d", 16),
    ("d", 40),
    ("d", 144),
    ("group", 3),
    ("group", 0),
    ("kv_heads", 0),
    ("len_q", 0),
    ("len_k", 0),
    ("flags_extra", 1 << 12),
    ("flags_extra", 1 << 31),
    ("kv_heads_extra", 1),
    ("reserved", 1),
    ("q_base", 0x1008),
    ("k_row_stride", 72),
    ("v_head_stride", 4),
    ("o_base", 0x2),
    ("lse_base", 0x1002),
    ("completion", 0x20),
    ("q_row_stride", 48),
    ("o_row_stride", 32),
]


@pytest.mark.parametrize("name, value", DESC_ERRORS)
def test_descriptor_errors(name, value):
    desc, memory = good_descriptor()
    setattr(desc, name, value)
    result = rm.run_job(desc.pack(), memory, index=5)
    assert result.status == rm.ST_DESC_ERROR
    assert result.writes == []
    assert status_word(result) == rm.ST_DESC_ERROR
    assert record_word(result, 2) == 5
    assert result.completion_addr == desc.completion & ~63


def test_descriptor_errors_of_build_and_flags():
    desc, memory = good_descriptor()
    desc.bias = True
    desc.bias_base = 0x40
    assert rm.run_job(desc.pack(), memory, build_cfg=rm.BUILD_FP8).status == rm.ST_DESC_ERROR
    assert rm.run_job(desc.pack(), memory).status == rm.ST_OK
    desc.bias_head_stride = 32
    assert rm.run_job(desc.pack(), memory).status == rm.ST_DESC_ERROR

    desc, memory = good_descriptor()
    desc.k_e4m3 = True
    assert rm.run_job(desc.pack(), memory, build_cfg=rm.BUILD_BIAS).status == rm.ST_DESC_ERROR
    assert rm.run_job(desc.pack(), memory).status == rm.ST_OK

    # misaligned log-sum-exp is allowed while LSE is off
    desc, memory = good_descriptor()
    desc.lse = False
    desc.lse_base = 0x1002
    assert rm.run_job(desc.pack(), memory).status == rm.ST_OK
    # the upper bits of an address word are reserved
    desc.address_extra["v_base"] = 1
    assert rm.run_job(desc.pack(), memory).status == rm.ST_DESC_ERROR


def test_descriptor_round_trip():
    desc = rm.Descriptor(d=96, group=4, causal=True, causal_offset=-5, q_base=0xAB_1234_5670, tag=0x1234)
    again = rm.Descriptor.unpack(desc.pack())
    assert again == desc
    assert again.pack() == desc.pack()


# ----------------------------------------------------------------------------
# Command line


def test_job_file_and_command_line(tmp_path):
    rng = np.random.default_rng(55)
    q, k, v = gaussian(rng, (2, 20, 32)), gaussian(rng, (1, 30, 32)), gaussian(rng, (1, 30, 32))
    desc, memory, result = run(q, k, v, lse=True, tag=0xBEEF)
    job = tmp_path / "job.txt"
    expected = tmp_path / "expected.txt"
    rm.write_job_file(job, desc.pack(), memory, index=3)
    subprocess.run([sys.executable, str(HERE / "rzf_model.py"), str(job), str(expected)], check=True)

    lines = expected.read_text().split("\n")
    assert lines[-1] == ""
    lines = lines[:-1]
    direct = rm.expected_lines(rm.run_job(desc.pack(), memory, index=3))
    assert lines == direct
    image = {}
    for line in lines:
        fields = line.split()
        if fields[0] == "W":
            beat, strb, data = int(fields[1], 16), int(fields[2], 16), int(fields[3], 16)
            assert len(fields[3]) == 128 and beat % 64 == 0
            for n in range(64):
                if strb >> n & 1:
                    image[beat + n] = (data >> (8 * n)) & 0xFF
        else:
            assert fields[0] == "C"
            record = int(fields[2], 16).to_bytes(64, "little")
            assert struct.unpack_from("<I", record, 4)[0] == 0xBEEF
            assert struct.unpack_from("<I", record, 8)[0] == 3
    assert image == rm.write_image(result.writes)[0]


def test_job_file_rejects_bad_lines(tmp_path):
    job = tmp_path / "bad.txt"
    job.write_text("D 00\nX 12\n")
    with pytest.raises(ValueError):
        rm.read_job_file(job)


def test_overlapping_output_heads_are_marked():
    rng = np.random.default_rng(56)
    q, k, v = gaussian(rng, (2, 16, 32)), gaussian(rng, (1, 16, 32)), gaussian(rng, (1, 16, 32))
    desc = rm.Descriptor()
    memory = rm.layout_job(desc, q, k, v)
    desc.o_head_stride = 0
    lines = rm.expected_lines(rm.run_job(desc.pack(), memory))
    assert any(line.startswith("U ") for line in lines)


def test_job_loops_against_a_row_by_row_restatement():
    # Every row on its own: the tiles of its sub-block's causal prefix, in
    # order, through the arithmetic kernels. Bits must match the block-wise
    # job loops.
    rng = np.random.default_rng(57)
    d, heads, len_q, len_k, offset = 48, 4, 45, 61, -7
    q, k, v = gaussian(rng, (heads, len_q, d)), gaussian(rng, (2, len_k, d)), gaussian(rng, (2, len_k, d))
    bias = bf16(rng.standard_normal((heads, len_q, len_k)))
    scale = int(np.float32(0.2).view(np.uint32))
    desc, memory, result = run(q, k, v, bias=bias, causal=True, causal_offset=offset, lse=True, scale=scale)
    c = fa.scale_constant(np.uint32(scale))
    tiles = -(-len_k // 16)

    for head in range(heads):
        out, lse = outputs(desc, result, head)
        k_pad = np.zeros((tiles * 16, d), dtype=np.uint16)
        v_pad = np.zeros((tiles * 16, d), dtype=np.uint16)
        k_pad[:len_k], v_pad[:len_k] = k[head // 2], v[head // 2]
        for i in range(len_q):
            last_key = (i // 16) * 16 + 15 + offset
            count = 0 if last_key < 0 else min(tiles, last_key // 16 + 1)
            m = np.array([fa.F32_NEG_INF], dtype=np.uint32)
            l = np.zeros(1, dtype=np.uint32)
            o = np.zeros((1, d), dtype=np.uint32)
            for t in range(count):
                keys = np.arange(16 * t, 16 * t + 16)
                s = fa.scores(q[head, i : i + 1], k_pad[keys])
                row_bias = np.zeros(16, dtype=np.uint16)
                row_bias[keys < len_k] = bias[head, i, keys[keys < len_k]]
                masked = (keys >= len_k) | (keys > i + offset)
                x = fa.softmax_x(s, c, masked[None], row_bias[None])
                m, l, alpha, p = fa.softmax_step(x, m, l)
                o = fa.output_pe(p, v_pad[keys], alpha, o, np.array([t == 0]))
            row, row_lse, _ = fa.normalize(m, l, o)
            assert (out[i] == fa.bf16_to_f32(fa.f32_to_bf16(row[0]))).all(), (head, i)
            assert lse[i] == row_lse[0], (head, i)


# Completion record and fault status of recovered jobs


def test_record_recovery_fields():
    desc = rm.Descriptor(d=64, kv_heads=1, len_q=16, len_k=16, tag=0x55)
    clean = rm.completion_record(rm.ST_OK, desc, 3, masked_count=2, nan=True)
    words = struct.unpack("<16I", clean)
    assert words[0] == rm.CPL_NAN | rm.CPL_MASKED_ROWS and words[7] == 0

    recovered = struct.unpack("<16I", rm.with_recovery(clean, recoveries=2))
    assert recovered[0] == words[0] | rm.CPL_RECOVERED
    assert recovered[7] == 2 and recovered[1:7] == words[1:7] and not any(recovered[8:])

    corrected = struct.unpack("<16I", rm.with_recovery(clean, corrected=True))
    assert corrected[0] == words[0] | rm.CPL_CORRECTED and corrected[7] == 0

    fatal = struct.unpack("<16I", rm.with_recovery(clean, recoveries=2, status=rm.ST_FATAL))
    assert fatal[0] & 0xFF == rm.ST_FATAL and fatal[0] & rm.CPL_RECOVERED

    direct = rm.completion_record(rm.ST_OK, desc, 3, 2, True, recoveries=2)
    assert direct == rm.with_recovery(clean, recoveries=2)


def test_fault_status_bits():
    assert rm.fault_status([]) == 0
    assert rm.fault_status([rm.FC_CORRECTED]) == 1 << 0
    assert rm.fault_status([rm.FC_SCORE_CHECKSUM, rm.FC_OUT_CHECKSUM]) == 0b1100
    assert rm.fault_status([rm.FC_LOCKSTEP, rm.FC_REFETCH]) == (1 << 4) | (1 << 11)
    assert rm.fault_status([rm.FC_UNCORRECTABLE, rm.FC_FATAL]) == (1 << 1) | (1 << 8)
    assert rm.fault_status([rm.FC_SELFTEST]) == 0


def test_drain_check_catches_a_changed_o():
    # The drain check passes the committed O and fails it once one element
    # moves by far more than the tolerance
    rng = np.random.default_rng(11)
    o = fa.r32(rng.standard_normal((4, 64)))
    c = fa.chunk_sum(o)
    a = fa.chunk_sum(fa.f32_abs(o))
    passes, finite = fa.drain_check(o, c, a)
    assert passes.all() and finite.all()
    bad = o.copy()
    bad[2, 17] ^= np.uint32(1 << 30)
    passes, finite = fa.drain_check(bad, c, a)
    assert finite.all() and list(passes) == [True, True, False, True]
