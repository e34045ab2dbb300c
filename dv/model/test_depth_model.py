"""Self-tests of the depth unit model and the scatter's parallax: scalar versions and worked examples."""

import struct
from fractions import Fraction

import numpy as np
import pytest

import asw_depth_model as depth
import asw_model as model
import asw_scatter_model as scatter


def f32(value: float) -> int:
    return struct.unpack("<I", struct.pack("<f", value))[0]


# Scalar versions on Python integers


def scalar_leading(value: int) -> int:
    return value.bit_length() - 1


def scalar_mantissa(value: int, bits: int) -> tuple[int, int]:
    k = scalar_leading(value)
    shift = k - (bits - 1)
    return k, value >> shift if shift >= 0 else value << -shift


def scalar_reciprocal(n: int) -> tuple[int, int, int]:
    k, mantissa = scalar_mantissa(n, 24)
    r = int(model.reciprocal(mantissa))
    return (k, 1 << 15, 24) if r == 1 << 24 else (k, r >> 8, 23)


def scalar_convert(d: int, fmt: int, reversed_z: bool, a: int, b: int, negative: bool) -> int:
    full = 0xFF_FFFF if fmt == depth.D16 else 1 << 24
    n = b - d if negative else b + d
    if d == (0 if reversed_z else full) or n <= 0:
        return 0xFFFF
    if a == 0:
        return 0
    k_a, m_a = scalar_mantissa(a, 16)
    k_n, m_r, k_r = scalar_reciprocal(n)
    p = m_a * m_r
    j = 31 if p >> 31 else 30
    e = j + k_a + k_r - k_n - 33
    if e >= 1:
        t = (p + (1 << (j - 12))) >> (j - 11)
        if t == 4096:
            t, e = 2048, e + 1
        code = e * 2048 + t - 2048
        return 0xFFFE if e >= 32 or code >= 0xFFFF else code
    g = j - e - 10
    return (p + (1 << (g - 1))) >> g


def scalar_du(code: int, n: int, tz: int) -> tuple[int, bool] | None:
    """du before the hold and whether it is held, or None for a near block."""
    if code == 0xFFFF:
        return 0, False
    e, m = code >> 11, code & 2047
    zf = (2048 + m) << (e - 8) if e >= 8 else (2048 + m) >> (8 - e) if e >= 1 else m >> 7
    s = zf + 16 * tz
    if s < 25_600:
        return None
    if n == 0:
        return 0, False
    k_s, m_r, k_r = scalar_reciprocal(s)
    k_x, m_x = scalar_mantissa(abs(n), 16)
    h = k_s + 50 - k_x - k_r
    q = (m_x * m_r + (1 << (h - 1))) >> h
    return (q if n > 0 else -q), q > 4095


# Sample cleaning


@pytest.mark.parametrize("reversed_z", [True, False])
def test_d32f_cleaning_table(reversed_z):
    far = 0 if reversed_z else depth.FLOAT_ONE
    rows = {
        0x7FC0_0000: far, 0xFFC0_0001: far, 0x7F80_0001: far,
        0x7F80_0000: far, 0xFF80_0000: far,
        0x8000_0000: 0, 0xBF80_0000: 0, 0x8000_0001: 0, 0xFF7F_FFFF: 0,
        0x0000_0000: 0, 0x0000_0001: 0, 0x007F_FFFF: 0,
        0x3F80_0001: depth.FLOAT_ONE, 0x7F7F_FFFF: depth.FLOAT_ONE, 0x4000_0000: depth.FLOAT_ONE,
        0x0080_0000: 0x0080_0000, 0x3F80_0000: 0x3F80_0000, 0x3E80_0000: 0x3E80_0000,
    }
    bits = np.array(list(rows), dtype=np.int64)
    assert depth.d32f_clean(bits, reversed_z).tolist() == list(rows.values())


def test_fractions_of_the_specification():
    assert depth.d16_fraction([0, 0xFFFF, 0x2000]).tolist() == [0, 0xFF_FFFF, 0x20_0020]
    bits = [0, depth.FLOAT_ONE, f32(0.25), f32(2.0 ** -30), f32(2.0 ** -24), f32(2.0 ** -25), f32(0.5)]
    assert depth.d32f_fraction(bits).tolist() == [0, 1 << 24, 0x40_0000, 0, 1, 1, 1 << 23]
    # h = 1 rounds the last bit half up, and h = 24 rounds 2^-25 up to one step
    assert depth.d32f_fraction([0x3E80_0001])[0] == 0x40_0001
    assert depth.d32f_fraction([0x3E00_0001])[0] == 0x20_0000
    assert depth.d32f_fraction([0x3E00_0003])[0] == 0x20_0001


def test_d32f_fraction_rounds_the_float_value():
    rng = np.random.default_rng(1)
    bits = rng.integers(0x0080_0000, 0x3F80_0001, 20_000)
    values = bits.astype(np.uint32).view(np.float32).astype(np.float64)
    expected = np.floor(values * 2.0 ** 24 + 0.5).astype(np.int64)
    np.testing.assert_array_equal(depth.d32f_fraction(bits), expected)


# Reduction


def test_reduction_ignores_samples_outside_the_frame():
    samples = np.full((16, 16), f32(0.5), dtype=np.int64)
    samples[3, 4] = f32(0.75)
    samples[9:, :] = f32(0.99)
    samples[:, 9:] = 0x7FC0_0000
    near = depth.nearest_fraction(samples, depth.D32F, True, 9, 9)
    assert near.tolist() == [[0xC0_0000, 1 << 23], [1 << 23, 1 << 23]]
    near = depth.nearest_fraction(samples, depth.D32F, False, 9, 9)
    assert near.tolist() == [[1 << 23] * 2] * 2


def test_minus_zero_and_nan_do_not_win():
    # Reversed: a block of 0.05 with a -0.0 and a NaN keeps 0.05 as its nearest sample
    samples = np.full((8, 8), f32(0.05), dtype=np.int64)
    samples[0, 0] = 0x8000_0000
    samples[0, 1] = 0x7FC0_0000
    samples[0, 2] = 0xFFC0_0000
    near = depth.nearest_fraction(samples, depth.D32F, True, 8, 8)
    assert near[0, 0] == depth.d32f_fraction([f32(0.05)])[0]
    # Forward: a NaN is 1.0 and a negative value +0.0, the nearest of all
    near = depth.nearest_fraction(samples, depth.D32F, False, 8, 8)
    assert near[0, 0] == 0


def test_far_blocks():
    cleared = np.zeros((8, 16), dtype=np.int64)
    job = dict(a=2560, b=0, negative=False)
    for fmt in (depth.D16, depth.D32F):
        near = depth.nearest_fraction(cleared, fmt, True, 16, 8)
        assert depth.convert(near, fmt, True, **job).tolist() == [[0xFFFF, 0xFFFF]]
    ones = np.full((8, 8), 0xFFFF, dtype=np.int64)
    near = depth.nearest_fraction(ones, depth.D16, False, 8, 8)
    assert depth.convert(near, depth.D16, False, 25_600, 1 << 24, True)[0, 0] == 0xFFFF
    nan = np.full((8, 8), 0x7FC0_0000, dtype=np.int64)
    for reversed_z in (True, False):
        near = depth.nearest_fraction(nan, depth.D32F, reversed_z, 8, 8)
        assert depth.convert(near, depth.D32F, reversed_z, 25_600, 1 << 24, not reversed_z)[0, 0] == 0xFFFF


# Conversion


def test_conversion_examples_of_the_specification():
    assert depth.convert([1 << 20], depth.D32F, True, 64_000, 0, False)[0] == 0x87A0
    assert depth.code_value(0x87A0) == 4000.0
    d = depth.d16_fraction(0x2000)
    assert depth.convert([d], depth.D16, True, 2560, 0, False)[0] == 0x5A00
    assert depth.code_value(0x5A00) == 80.0


def test_n_zero_or_negative_and_a_zero():
    assert depth.convert([100, 99], depth.D16, False, 2560, 100, True).tolist() == [0xFFFF, depth.convert(
        [99], depth.D16, False, 2560, 100, True)[0]]
    assert depth.convert([200], depth.D16, False, 2560, 100, True)[0] == 0xFFFF
    assert depth.convert([5, 0], depth.D16, True, 0, 0, False).tolist() == [0, 0xFFFF]


def test_largest_and_smallest_codes():
    # The largest A over the smallest N saturates, the smallest A over the largest N is denormal
    assert depth.convert([1], depth.D32F, True, 0xFFFF_FFFF, 0, False)[0] == 0xFFFE
    assert depth.convert([1 << 24], depth.D32F, True, 1, 0xFFFF_FFFF, False)[0] == 0
    # N = 2^24: A = 16 is 1/16 mm, exponent 1, and smaller A take the mantissa of exponent 0
    codes = depth.convert([1 << 24] * 4, depth.D32F, True, 1 << 12, 0, False)
    assert codes[0] == 9 << 11
    assert [depth.convert([1 << 24], depth.D32F, True, a, 0, False)[0] for a in (16, 8, 1, 3)] == [
        2048, 1024, 128, 384]
    assert depth.code_value(0xFFFE) == 4094 * 2.0 ** 15
    assert depth.code_value(0x0001) == 2.0 ** -15


def test_codes_order_like_their_depths():
    values = depth.code_value(np.arange(0xFFFF))
    assert np.all(np.diff(values) > 0)
    assert depth.code_value(0xFFFF) == np.inf


@pytest.mark.parametrize("seed", range(6))
def test_scalar_conversion_matches(seed):
    rng = np.random.default_rng(seed)
    fmt = seed % 2
    reversed_z = seed % 3 != 0
    negative = seed % 2 == 0
    d = rng.integers(0, (1 << 24) + 1, 3000)
    d[:4] = [0, 1, 0xFF_FFFF, 1 << 24]
    b = int(rng.choice([0, 1, 1 << 24, (1 << 24) + 5000, 0xFFFF_FFFF, int(rng.integers(0, 1 << 32))]))
    for a in (1, 255, 25_600, 64_000, int(rng.integers(1, 1 << 32)), 0xFFFF_FFFF):
        codes = depth.convert(d, fmt, reversed_z, a, b, negative)
        expected = [scalar_convert(int(x), fmt, reversed_z, a, b, negative) for x in d]
        assert codes.tolist() == expected


def test_conversion_error_is_within_one_code_step():
    rng = np.random.default_rng(5)
    d = rng.integers(1, 1 << 24, 20_000)
    for a, b, negative in ((25_600, 0, False), (64_000, 1 << 24, True), (3_000_000, 5_000, False)):
        codes = depth.convert(d, depth.D32F, True, a, b, negative)
        n = b - d if negative else b + d
        live = (n > 0) & (codes < 0xFFFE)
        exact = a * 65536.0 / n[live]
        relative = np.abs(depth.code_value(codes[live]) / exact - 1)
        assert relative.max() < 2.0 ** -11


# Parallax


def test_parallax_example_of_the_specification():
    job = scatter.Parallax(tx=320, tz=-640, focal=16_000, cx=17_280)
    nx, _ = scatter.numerators(1, 201, job)
    assert nx[0, 200] == 10_485_760
    assert scatter.decode_depth(0x87A0) == 1_024_000
    k_s, m_r, k_r = depth.reciprocal_mantissa(1_013_760)
    assert (k_s, m_r, k_r) == (19, 0x8465, 23)
    result = scatter.parallax(np.full((1, 201), 0x87A0), job)
    assert result.du[0, 200] == 165 and result.sx[0, 200] == 165


def test_decode_depth_rounds_down():
    assert scatter.decode_depth([0x4000, 0x4001, 0x3801, 0x0080, 0x07FF, 0x0000]).tolist() == [
        2048, 2049, (2049 >> 1), 1, 15, 0]


def test_far_block_moves_with_its_motion_alone():
    job = scatter.Parallax(tx=800, ty=-800, tz=-800, focal=19_200, cx=100, cy=100)
    result = scatter.parallax(np.array([[0xFFFF]]), job, np.array([[37]]), np.array([[-5]]))
    assert (result.sx[0, 0], result.sy[0, 0], result.near_count, result.saturated_count) == (37, -5, 0, 0)


def test_near_limit():
    # Zf = 2048 << 4 = 32768 (128 mm); S = 25,600 is not near and 25,599 is
    code = 12 << 11
    assert scatter.decode_depth(code) == 32_768
    job = scatter.Parallax(tz=(25_600 - 32_768) // 16, focal=16)
    assert scatter.parallax(np.array([[code]]), job).near_count == 0
    job = scatter.Parallax(tz=(25_600 - 32_768) // 16 - 1, focal=16)
    assert scatter.parallax(np.array([[code]]), job).near_count == 1
    # A near block is neither splatted nor counted saturated
    job = scatter.Parallax(tx=30_000, tz=-8_000, focal=19_200)
    result = scatter.parallax(np.array([[code]]), job)
    assert result.near_count == 1 and result.saturated_count == 0


def test_hold_and_clamp_saturate_once():
    job = scatter.Parallax(tx=800, focal=19_200, cx=0)
    codes = np.full((1, 3), 0x8000 - 2048 * 4)
    result = scatter.parallax(codes, job)
    assert np.all(result.du == 4095) and np.all(result.sx == 2047)
    assert result.saturated_count == 3
    # A small parallax pushed over the range by the motion saturates too, a sum inside it does not
    job = scatter.Parallax(tx=16, focal=16_000)
    result = scatter.parallax(np.array([[0x87A0, 0x87A0]]), job, np.array([[2040, 2000]]), np.zeros((1, 2)))
    assert result.du.tolist() == [[4, 4]] and result.sx.tolist() == [[2044, 2004]] and result.saturated_count == 0
    result = scatter.parallax(np.array([[0x87A0]]), job, np.array([[2045]]), np.zeros((1, 1)))
    assert result.sx[0, 0] == 2047 and result.saturated_count == 1


@pytest.mark.parametrize("seed", range(4))
def test_scalar_parallax_matches(seed):
    rng = np.random.default_rng(10 + seed)
    rows, columns = 6, 40
    job = scatter.Parallax(tx=int(rng.integers(-800, 801)), ty=int(rng.integers(-800, 801)),
                           tz=int(rng.integers(-800, 801)), focal=int(rng.integers(9600, 19_201)),
                           cx=int(rng.integers(0, 5000)), cy=int(rng.integers(0, 5000)))
    codes = rng.integers(0, 0x10000, (rows, columns))
    codes[0, :4] = [0xFFFF, 0xFFFE, 0, 12 << 11]
    sx = rng.integers(-2048, 2048, (rows, columns))
    sy = rng.integers(-2048, 2048, (rows, columns))
    result = scatter.parallax(codes, job, sx, sy)
    nx, ny = scatter.numerators(rows, columns, job)
    for row in range(rows):
        for column in range(columns):
            code = int(codes[row, column])
            x = scalar_du(code, int(nx[row, column]), job.tz)
            y = scalar_du(code, int(ny[row, column]), job.tz)
            assert bool(result.near[row, column]) == (x is None)
            if x is None:
                continue
            held = x[1] or y[1]
            du = max(-4095, min(4095, x[0]))
            dv = max(-4095, min(4095, y[0]))
            total_x = int(sx[row, column]) + du
            total_y = int(sy[row, column]) + dv
            held |= not (-2048 <= total_x <= 2047 and -2048 <= total_y <= 2047)
            assert result.sx[row, column] == max(-2048, min(2047, total_x))
            assert result.sy[row, column] == max(-2048, min(2047, total_y))
            assert bool(result.saturated[row, column]) == held


def test_parallax_close_to_the_exact_quotient():
    rng = np.random.default_rng(3)
    codes = rng.integers(0x4000, 0xFFFE, (20, 60))
    job = scatter.Parallax(tx=800, ty=-560, tz=-800, focal=19_200, cx=4000, cy=3000)
    result = scatter.parallax(codes, job)
    nx, ny = scatter.numerators(20, 60, job)
    s = scatter.decode_depth(codes) + 16 * job.tz
    live = ~result.saturated & ~result.near
    for n, du in ((nx, result.du), (ny, result.dv)):
        exact = 16.0 * n / s
        # Rounding and the truncated mantissas: half a step and about 2^-14 relative
        assert np.all(np.abs(du - exact)[live] <= 0.5 + np.abs(exact[live]) * 2.0 ** -13)


# Scatter with parallax


def test_near_block_is_left_to_the_fill():
    job = scatter.Parallax(tz=-16 * 200, focal=16, motion=False)
    codes = np.full((1, 3), 0x87A0)
    codes[0, 1] = 12 << 11
    words, result = scatter.scatter_parallax(None, 0, codes, job)
    assert result.near_count == 1
    assert words[0, 1] >> 24 == 0x40


def test_motion_disabled_reads_no_field_and_ignores_the_phase():
    job = scatter.Parallax(tx=160, focal=16_000, cx=0, motion=False)
    codes = np.full((2, 4), 0x87A0)
    words, _ = scatter.scatter_parallax(None, 256, codes, job)
    moving = scatter.Parallax(tx=160, focal=16_000, cx=0, motion=True)
    field = model.pack_field(np.zeros((2, 4), dtype=np.int64), np.zeros((2, 4), dtype=np.int64))
    same, _ = scatter.scatter_parallax(field, 77, codes, moving)
    np.testing.assert_array_equal(words, same)


def test_sky_block_does_not_move():
    job = scatter.Parallax(tx=800, ty=800, tz=-800, focal=19_200, cx=100, cy=100, motion=False)
    words, result = scatter.scatter_parallax(None, 0, np.full((3, 3), 0xFFFF), job)
    assert np.all(words == 0) and result.saturated_count == 0 and result.near_count == 0


def test_parallax_descriptor_words():
    job = scatter.ScatterJob(columns=16, rows=16, phase=-3, src_base=0, src_pitch=256, dst_base=0, dst_pitch=256,
                             depth_enable=True,
                             parallax=scatter.Parallax(tx=-1, ty=2, tz=-640, focal=19_200, cx=17_280, cy=17_281,
                                                       motion=False))
    words = job.words()
    assert words[9] == (0x3FD | (1 << 16) | (1 << 17))
    assert words[19] == 0x0002_FFFF and words[20] == 0xFD80 and words[21] == 19_200
    assert words[22] == 17_280 | (17_281 << 16)


def test_depth_descriptor_words():
    import cases_depth

    job = cases_depth.DepthJob(width=2160, height=9, fmt=depth.D32F, reversed_z=True, src_base=0x1_0000_0200,
                               src_pitch=0x11000, dst_base=0x3000, dst_pitch=0x300, proj_a=64_000, proj_b=5,
                               proj_negative=True, deadline=7)
    words = job.words()
    assert words[0] == 5 | 0x20 and words[2] == 7
    assert words[8] == 2160 | (9 << 16) and words[9] == 3
    assert words[10:19] == [0x200, 1, 0x11000, 0x3000, 0, 0x300, 64_000, 5, 1]
    assert job.segments() == 2


# Memory images


def test_surface_addresses():
    # Sample (x, y) of D16 at (y/8)*pitch + (x/8)*128 + ((y%8)*8 + x%8)*2, and of D32F with 256 and 4
    samples = np.arange(16 * 24, dtype=np.int64).reshape(16, 24)
    for fmt, size in ((depth.D16, 2), (depth.D32F, 4)):
        pitch = depth.surface_pitch(24, fmt, 256)
        words = depth.surface_words(samples, fmt, pitch)
        raw = words.astype("<u4").tobytes()
        for y, x in ((0, 0), (7, 7), (9, 17), (15, 23), (8, 8)):
            address = (y // 8) * pitch + (x // 8) * depth.TILE_BYTES[fmt] + ((y % 8) * 8 + x % 8) * size
            assert int.from_bytes(raw[address:address + size], "little") == samples[y, x]


def test_code_words_keep_the_canary_beside_the_blocks():
    codes = np.array([[0x1111, 0x2222, 0x3333]] * 2)
    pitch = depth.code_pitch(24)
    canary = np.full(depth.code_span(24, 16, pitch) // 4, 0xAAAA_AAAA, dtype=np.uint32)
    words = depth.code_words(codes, pitch, canary)
    assert words[:3].tolist() == [0x2222_1111, 0xAAAA_3333, 0xAAAA_AAAA]
    assert words[pitch // 4:pitch // 4 + 2].tolist() == [0x2222_1111, 0xAAAA_3333]


def test_float_depth_matches_the_exact_quotient():
    d = np.array([1, 1 << 20, 0xFF_FFFE])
    z = depth.float_depth(d, depth.D16, True, 64_000, 7, False)
    for value, x in zip(z, d):
        assert value == float(Fraction(64_000 * 65536, 7 + int(x)))


# Top-level cases


def depth_cases():
    import json

    import gen_case

    for name in gen_case.case_names(ci_only=True):
        params = json.loads((gen_case.CASE_DIR / f"{name}.json").read_text())
        if params.get("scenario") == "depth_steps":
            yield name, params


def scalar_nearest(samples, fmt, reversed_z, width, height, by, bx):
    best = None
    for y in range(8 * by, min(8 * by + 8, height)):
        for x in range(8 * bx, min(8 * bx + 8, width)):
            value = int(samples[y, x])
            if fmt == depth.D16:
                d = (value << 8) + (value >> 8)
            else:
                d = int(depth.d32f_fraction(depth.d32f_clean([value], reversed_z))[0])
            if best is None or (d > best if reversed_z else d < best):
                best = d
    return best


@pytest.mark.parametrize("name,params", list(depth_cases()), ids=lambda value: value if isinstance(value, str) else "")
def test_depth_case_builds(name, params):
    import gen_case

    case = gen_case.Case(name, params)
    case.build()
    rng = np.random.default_rng(0)
    for context in case.flow_contexts:
        for index, (codes, _, _) in context.codes.items():
            job = context.jobs[index]
            samples = context.inputs[index]["samples"]
            rows, columns = codes.shape
            for _ in range(12):
                by, bx = int(rng.integers(0, rows)), int(rng.integers(0, columns))
                nearest = scalar_nearest(samples, job.fmt, job.reversed_z, job.width, job.height, by, bx)
                expected = scalar_convert(nearest, job.fmt, job.reversed_z, job.proj_a, job.proj_b, job.proj_negative)
                assert codes[by, bx] == expected, (index, by, bx)
