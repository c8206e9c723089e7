"""Unit-test vector files: documented field layout, repeatability and spot checks."""

import rzf_arith as fa
import rzf_exact as ex
import rzf_vectors as vec

# Digits of each field per file (None: depends on d)
LAYOUT = {
    "dot4.txt": [1, 16, None, 8],
    "score_pe.txt": [2, None, None, 8],
    "score_checksum.txt": [2, None, None, 8],
    "exp2.txt": [8, 8],
    "softmax_row.txt": [1, 1, 1, 8, 8, 8, 8, 8, 8, 8, 128, 64, 4, 128, 8, 8, 8, 96],
    "output_pe.txt": [1, 8, 8, 96, 64, 8],
    "output_checksum.txt": [1, 8, 8, 96, 128, 8],
    "tile_checksum.txt": [2, None, None, None, None, 128, 128],
    "check.txt": [8, 8, 8, 1, 1],
    "recip_lg.txt": [8, 8, 8],
    "normalizer_row.txt": [2, 1, 8, 8, None, None, 8, 1, 8, 8],
}


def read(path):
    return [line.split() for line in path.read_text().splitlines() if line and not line.startswith("#")]


def test_layout_and_repeatability(tmp_path):
    vec.generate(tmp_path / "a", count=100, seed=3)
    vec.generate(tmp_path / "b", count=100, seed=3)
    assert sorted(p.name for p in (tmp_path / "a").iterdir()) == sorted(LAYOUT)
    for name, widths in LAYOUT.items():
        assert (tmp_path / "a" / name).read_text() == (tmp_path / "b" / name).read_text()
        lines = read(tmp_path / "a" / name)
        assert lines
        for fields in lines:
            assert len(fields) == len(widths), name
            for field, width in zip(fields, widths):
                int(field, 16)
                if width is not None:
                    assert len(field) == width, name
            if name in ("score_pe.txt", "score_checksum.txt"):
                d = int(fields[0], 16)
                assert len(fields[1]) == 4 * d
                assert len(fields[2]) == (4 if name == "score_pe.txt" else 8) * d
            if name == "dot4.txt":
                assert len(fields[2]) == (16, 24, 32)[int(fields[0])]


def unpack(field, width, count):
    value = int(field, 16)
    return [(value >> (width * n)) & ((1 << width) - 1) for n in range(count)]


def test_dot4_and_exp2_lines_against_exact(tmp_path):
    vec.generate(tmp_path, count=200, seed=4)
    for fields in read(tmp_path / "dot4.txt"):
        kind = int(fields[0])
        a = unpack(fields[1], 16, 4)
        if kind == 0:
            expected = ex.dot4("bf16", a, unpack(fields[2], 16, 4))
        elif kind == 1:
            expected = ex.dot4("p16", a, [p << 8 for p in unpack(fields[2], 24, 4)])
        else:
            expected = ex.dot4("f32", a, unpack(fields[2], 32, 4))
        assert int(fields[3], 16) == expected
    table = fa.EXP2_TAB.tolist()
    for y, result in read(tmp_path / "exp2.txt"):
        assert int(result, 16) == ex.exp2(int(y, 16), table)


def test_score_pe_lines_against_exact(tmp_path):
    vec.generate(tmp_path, count=40, seed=5)
    for fields in read(tmp_path / "score_pe.txt"):
        d = int(fields[0], 16)
        q, k = unpack(fields[1], 16, d), unpack(fields[2], 16, d)
        acc = [0, 0]
        for t in range(d // 4):
            acc[t % 2] = ex.fadd(acc[t % 2], ex.dot4("bf16", q[4 * t : 4 * t + 4], k[4 * t : 4 * t + 4]))
        assert int(fields[3], 16) == ex.fadd(acc[0], acc[1])


def test_softmax_lines_follow_the_steps(tmp_path):
    vec.generate(tmp_path, count=200, seed=6)
    for fields in read(tmp_path / "softmax_row.txt"):
        first = int(fields[0])
        m_old = int(fields[8], 16)
        l_old = int(fields[9], 16)
        x = unpack(fields[13], 32, 16)
        m_new, l_new, alpha = (int(fields[n], 16) for n in (14, 15, 16))
        p = [value << 8 for value in unpack(fields[17], 24, 16)]
        if first:
            assert (m_old, l_old) == (fa.F32_NEG_INF, 0)
        mask = int(fields[12], 16)
        for j in range(16):
            if mask >> j & 1:
                assert x[j] == fa.F32_NEG_INF
                assert p[j] == 0
        # l_new = alpha * l_old + sum16(p), restated with the exact operations
        level = p
        while len(level) > 1:
            level = [ex.fadd(level[2 * n], level[2 * n + 1]) for n in range(len(level) // 2)]
        assert l_new == ex.fadd(ex.fmul(alpha, l_old), level[0])
        assert (m_new == fa.F32_NAN) == any((value & 0x7FFFFFFF) > fa.F32_POS_INF for value in x)
