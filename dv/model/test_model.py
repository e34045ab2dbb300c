"""Self-tests of the warp model: exact cases, a scalar re-implementation and error bounds against float64."""

import numpy as np
import pytest

import asw_model as model

# Error bound against the float64 reference
#
# The projected position Px differs from the exact rational X/D by less than
# one unit of A (floor), half a unit (rounding) and the relative error of the
# reciprocal and of the truncated mantissa (about 3 units of R, times |A|/2^24,
# under 0.25 for frames up to 2160 pixels). With |A| below 2^22 that is under
# 1.75/256 pixel. The vector lookup truncates its weights to 1/16 of a block, so
# a component can move by the field's largest neighbour difference times
# (1/16 + POSITION_ERROR/8) in each direction, plus half a unit of its rounding.
# The texel filter is exact before one rounding, and bilinear interpolation is
# Lipschitz with the largest neighbour texel difference, so a channel may differ
# from the rounded float result by at most 1 + Lx*ex + Ly*ey.
POSITION_ERROR = 1.75 / 256


def random_texels(rng, height, width):
    return rng.integers(0, 1 << 32, (height, width), dtype=np.uint64).astype(np.uint32)


def smooth_texels(rng, height, width, fmt):
    from scipy.ndimage import gaussian_filter

    out = np.zeros((height, width), dtype=np.int64)
    for shift, bits in model.CHANNELS[fmt]:
        noise = gaussian_filter(rng.standard_normal((height, width)), sigma=4.0, mode="reflect")
        noise = (noise - noise.min()) / (noise.max() - noise.min())
        out |= np.round(noise * ((1 << bits) - 1)).astype(np.int64) << shift
    return out.astype(np.uint32)


def smooth_field(rng, height, width, max_pixels):
    from scipy.ndimage import zoom

    blocks_high = -(-height // 8)
    blocks_wide = -(-width // 8)
    parts = []
    for _ in range(2):
        coarse = rng.uniform(-max_pixels, max_pixels, (4, 4))
        fine = zoom(coarse, (blocks_high / 4, blocks_wide / 4), order=1, mode="nearest")
        parts.append(np.round(fine[:blocks_high, :blocks_wide] * 16).astype(np.int64))
    flags = rng.integers(0, 256, (blocks_high, blocks_wide))
    return model.pack_field(parts[0], parts[1], flags)


def rough_field(rng, height, width, max_units):
    shape = (-(-height // 8), -(-width // 8))
    return model.pack_field(rng.integers(-max_units, max_units + 1, shape),
                            rng.integers(-max_units, max_units + 1, shape),
                            rng.integers(0, 256, shape))


def random_pose(rng, width, height, max_degrees=5.0):
    size = max(width, height)
    return model.quantize_homography(model.pose_matrix(
        width, height,
        degrees=rng.uniform(-max_degrees, max_degrees),
        shift=tuple(rng.uniform(-20, 20, 2)),
        perspective=tuple(rng.uniform(-0.03, 0.03, 2) / size),
        scale=rng.uniform(0.95, 1.05)))


def grid(height, width):
    return np.meshgrid(np.arange(height, dtype=np.int64), np.arange(width, dtype=np.int64), indexing="ij")


# Reciprocal


def recip_all():
    mantissa = np.arange(1 << 23, 1 << 24, dtype=np.int64)
    r, stages = model.reciprocal(mantissa, stages=True)
    return mantissa, r, stages


def test_seed_table():
    from fractions import Fraction

    for index in range(256):
        exact = Fraction(1 << 25, 513 + 2 * index)
        assert model.RECIP_SEED[index] == int(exact + Fraction(1, 2))
    assert model.RECIP_SEED.max() < (1 << 16)


def test_reciprocal_widths():
    mantissa, r, stages = recip_all()
    assert r[0] == 1 << 24
    assert stages["e1"].min() >= 0 and stages["e1"].max() < (1 << 24)
    assert stages["r1"].min() >= 0 and stages["r1"].max() < (1 << 25)
    assert stages["e2"].min() >= 0 and stages["e2"].max() < (1 << 25)
    assert r.min() > 0 and r.max() < (1 << 25)


def test_reciprocal_error():
    # The relative error stays within 2^-23 * (1 + 2^-16) over every mantissa.
    mantissa, r, _ = recip_all()
    assert np.all(np.abs(r * mantissa - (1 << 47)) <= (1 << 24) + (1 << 8))


def test_reciprocal_stated_bound():
    mantissa, r, _ = recip_all()
    # relative error at most 1.00001 * 2^-23
    assert np.all(np.abs(r * mantissa - (1 << 47)) * 100000 <= (1 << 24) * 100001)


# Scalar re-implementation on Python integers


def scalar_pixel(h, texels, fmt, field, x, y):
    height, width = texels.shape
    c = [model.to_signed32(value) for value in h]
    u, v = 2 * x + 1, 2 * y + 1
    big_x = c[0] * u + c[1] * v + c[2] * 2**13
    big_y = c[3] * u + c[4] * v + c[5] * 2**13
    big_d = min(max(c[6] * u + c[7] * v + c[8] * 2**13, 2**37), 2**47 - 1)
    k = big_d.bit_length() - 1
    m = big_d >> (k - 23)
    s = int(model.RECIP_SEED[(m >> 15) & 255])
    e1 = (2**40 - m * s) >> 16
    r1 = (s * e1) >> 15
    e2 = (2**48 - m * r1) >> 23
    r = (r1 * e2 + 2**23) >> 24
    a = min(max(big_x >> (k - 20), -2**23), 2**23 - 1)
    b = min(max(big_y >> (k - 20), -2**23), 2**23 - 1)
    px = (a * r + 2**23) >> 24
    py = (b * r + 2**23) >> 24

    vx = vy = 0
    if field is not None:
        bw, bh = -(-width // 8), -(-height // 8)
        fx_pos, fy_pos = px - 1024, py - 1024
        bx, by = fx_pos >> 11, fy_pos >> 11
        fx, fy = (fx_pos >> 7) & 15, (fy_pos >> 7) & 15
        cols = [min(max(bx, 0), bw - 1), min(max(bx + 1, 0), bw - 1)]
        rows = [min(max(by, 0), bh - 1), min(max(by + 1, 0), bh - 1)]
        weights = {(0, 0): (16 - fx) * (16 - fy), (1, 0): fx * (16 - fy),
                   (0, 1): (16 - fx) * fy, (1, 1): fx * fy}
        sum_x = sum_y = 0
        for (i, j), weight in weights.items():
            word = int(field[rows[j], cols[i]])
            cx, cy = word & 0xFFF, (word >> 12) & 0xFFF
            cx -= 4096 if cx >= 2048 else 0
            cy -= 4096 if cy >= 2048 else 0
            sum_x += weight * cx
            sum_y += weight * cy
        vx, vy = (sum_x + 8) >> 4, (sum_y + 8) >> 4

    sx = min(max(px - vx - 128, 0), 256 * (width - 1))
    sy = min(max(py - vy - 128, 0), 256 * (height - 1))
    x0, y0 = sx >> 8, sy >> 8
    x1, y1 = min(x0 + 1, width - 1), min(y0 + 1, height - 1)
    ax, ay = sx & 255, sy & 255
    out = 0
    for shift, bits in model.CHANNELS[fmt]:
        def channel(tx, ty):
            return (int(texels[ty, tx]) >> shift) & ((1 << bits) - 1)
        top = channel(x0, y0) * (256 - ax) + channel(x1, y0) * ax
        bottom = channel(x0, y1) * (256 - ax) + channel(x1, y1) * ax
        out |= ((top * (256 - ay) + bottom * ay + 2**15) >> 16) << shift
    return out


@pytest.mark.parametrize("seed", range(6))
def test_scalar_matches_vectorised(seed):
    rng = np.random.default_rng(100 + seed)
    width, height = (int(n) for n in rng.integers(8, 300, 2))
    fmt = seed % 2
    texels = random_texels(rng, height, width)
    field = None if seed == 0 else rough_field(rng, height, width, 2047)
    if seed < 3:
        h = random_pose(rng, width, height, 30.0)
    else:
        # Full-range coefficients, and a negative h22 in the last draw, reach the
        # lower clamp of D and the clamps of A and B. The upper clamp of D cannot
        # be reached, because |D| < 2^31 * (2 * 4321 + 2^13) < 2^45.
        h = [int(c) for c in rng.integers(0, 1 << 32, 9, dtype=np.uint64)]
        h[8] |= 0x8000_0000 if seed == 5 else 0
        h = tuple(h)
    x = rng.integers(0, width, 400).astype(np.int64)
    y = rng.integers(0, height, 400).astype(np.int64)
    detail = {}
    vectorised = model.warp_pixels(h, texels, fmt, field, x, y, detail)
    scalar = [scalar_pixel(h, texels, fmt, field, int(a), int(b)) for a, b in zip(x, y)]
    assert vectorised.tolist() == scalar
    if seed == 5:
        assert (detail["D"] < model.D_MIN).all()
        assert (np.abs(detail["A"]) >= model.A_MAX).any() and (np.abs(detail["B"]) >= model.A_MAX).any()



# Exact cases


@pytest.mark.parametrize("size", [(8, 8), (128, 128), (130, 130), (200, 136), (512, 72)])
@pytest.mark.parametrize("fmt", [model.FMT_RGBA8, model.FMT_RGB10A2])
def test_identity_copies_exactly(size, fmt):
    width, height = size
    texels = random_texels(np.random.default_rng(width + height), height, width)
    assert np.array_equal(model.warp_frame(texels, fmt, None, model.IDENTITY, 16), texels)
    zero = np.zeros((-(-height // 8), -(-width // 8)), dtype=np.uint32) | np.uint32(0xA5 << 24)
    assert np.array_equal(model.warp_frame(texels, fmt, zero, model.IDENTITY, 16), texels)


@pytest.mark.parametrize("shift", [(3, -2), (-17, 40), (0, 1), (130, 0)])
def test_integer_translation_moves_exactly(shift):
    width, height = 130, 96
    texels = random_texels(np.random.default_rng(3), height, width)
    h = list(model.IDENTITY)
    h[2] = (shift[0] << 16) & 0xFFFF_FFFF
    h[5] = (shift[1] << 16) & 0xFFFF_FFFF
    rows = np.clip(np.arange(height) + shift[1], 0, height - 1)
    columns = np.clip(np.arange(width) + shift[0], 0, width - 1)
    out = model.warp_frame(texels, model.FMT_RGBA8, None, tuple(h), 32)
    assert np.array_equal(out, texels[rows][:, columns])


@pytest.mark.parametrize("vector", [(5, -7), (-32, 32), (31, 0)])
def test_uniform_integer_vectors_move_exactly(vector):
    width, height = 200, 136
    rng = np.random.default_rng(4)
    texels = random_texels(rng, height, width)
    shape = (-(-height // 8), -(-width // 8))
    field = model.pack_field(np.full(shape, 16 * vector[0]), np.full(shape, 16 * vector[1]),
                             rng.integers(0, 256, shape))
    rows = np.clip(np.arange(height) - vector[1], 0, height - 1)
    columns = np.clip(np.arange(width) - vector[0], 0, width - 1)
    out = model.warp_frame(texels, model.FMT_RGB10A2, field, model.IDENTITY, 48)
    assert np.array_equal(out, texels[rows][:, columns])


def test_strip_snapshots():
    width, height = 64, 40
    rng = np.random.default_rng(5)
    texels = random_texels(rng, height, width)
    first = random_pose(rng, width, height)
    second = random_pose(rng, width, height)
    out = model.warp_frame(texels, 0, None, None, 16, [first, first, second])
    assert np.array_equal(out[:32], model.warp_frame(texels, 0, None, first, 16)[:32])
    assert np.array_equal(out[32:], model.warp_frame(texels, 0, None, second, 16)[32:])


def test_stream_conversion():
    pixels = np.array([0x3FF | (0x3FE << 10) | (1 << 20) | (3 << 30), 2 | (2 << 30)], dtype=np.uint32)
    expected = [0xFF | (0xFF << 8) | (0 << 16) | (0xFF << 24), 1 | (170 << 24)]
    assert model.to_stream(pixels, model.FMT_RGB10A2).tolist() == expected


def test_tiled_layout():
    width, height = 20, 12
    texels = random_texels(np.random.default_rng(6), height, width)
    pitch = model.tiled_pitch(width)
    words = model.tiled_words(texels, pitch, np.random.default_rng(0))
    for x, y in [(0, 0), (7, 7), (8, 0), (19, 11), (13, 9)]:
        offset = (y // 8) * pitch + (x // 8) * 256 + ((y % 8) * 8 + x % 8) * 4
        assert words[offset // 4] == texels[y, x]


def test_descriptor_words():
    job = model.WarpJob(width=200, height=136, fmt=1, strip_rows=24, src_base=0x12_3456_7800,
                        src_pitch=0x1900, field_base=0x100, field_pitch=0x100, out_base=0xAB_0000_0000,
                        out_pitch=0x400, zero_field=True, wait=True, wait_value=3, irq=True,
                        deadline=0x1_2345_6789, strip_interval=77)
    words = job.words()
    assert words[0] == 4 | 1 << 4 | 1 << 5 | 1 << 6
    assert words[1:5] == [3, 0x2345_6789, 1, 77]
    assert words[8] == 200 | 136 << 16
    assert words[9] == 1 | 2 | 24 << 8
    assert words[10:13] == [0x3456_7800, 0x12, 0x1900]
    assert words[16:19] == [0, 0xAB, 0x400]


# Error against the float64 reference


def position_bounds(field):
    """Largest sample position error in pixels (x, y) for this field."""
    if field is None:
        return POSITION_ERROR, POSITION_ERROR
    bounds = []
    for component in model.unpack_field(field):
        pixels = component / 16.0
        step_x = np.abs(np.diff(pixels, axis=1)).max(initial=0.0)
        step_y = np.abs(np.diff(pixels, axis=0)).max(initial=0.0)
        bounds.append(POSITION_ERROR + (step_x + step_y) * (1 / 16 + POSITION_ERROR / 8) + 0.5 / 256)
    return bounds[0], bounds[1]


def check_against_float(texels, fmt, field, h):
    height, width = texels.shape
    detail = {}
    y, x = grid(height, width)
    out = model.warp_pixels(h, texels, fmt, field, x, y, detail)
    assert np.abs(detail["A"]).max() < (1 << 22) and np.abs(detail["B"]).max() < (1 << 22)
    assert detail["D"].min() >= model.D_MIN and detail["D"].max() <= model.D_MAX

    reference, sx, sy = model.float_warp(texels, fmt, field, h)
    bound_x, bound_y = position_bounds(field)
    error_x = np.abs(detail["Sx"] / 256.0 - sx)
    error_y = np.abs(detail["Sy"] / 256.0 - sy)
    assert error_x.max() <= bound_x and error_y.max() <= bound_y

    channels = model.unpack_channels(out, fmt)
    source = model.unpack_channels(texels, fmt)
    for index in range(len(channels)):
        lipschitz_x = np.abs(np.diff(source[index], axis=1)).max(initial=0)
        lipschitz_y = np.abs(np.diff(source[index], axis=0)).max(initial=0)
        limit = 1 + lipschitz_x * bound_x + lipschitz_y * bound_y
        assert np.abs(channels[index] - np.floor(reference[index] + 0.5)).max() <= limit
    return error_x.max(), error_y.max()


@pytest.mark.parametrize("seed", range(8))
def test_float_reference_zero_field(seed):
    rng = np.random.default_rng(200 + seed)
    width, height = [(128, 128), (200, 136), (130, 130), (256, 96)][seed % 4]
    fmt = seed % 2
    texels = random_texels(rng, height, width) if seed % 3 == 0 else smooth_texels(rng, height, width, fmt)
    check_against_float(texels, fmt, None, random_pose(rng, width, height))


@pytest.mark.parametrize("seed", range(8))
def test_float_reference_smooth_field(seed):
    rng = np.random.default_rng(300 + seed)
    width, height = [(128, 128), (200, 136), (130, 130), (256, 96)][seed % 4]
    fmt = seed % 2
    texels = smooth_texels(rng, height, width, fmt)
    field = smooth_field(rng, height, width, 32.0)
    check_against_float(texels, fmt, field, random_pose(rng, width, height))


@pytest.mark.parametrize("seed", range(4))
def test_float_reference_rough_field(seed):
    # Independent random vectors up to 32 pixels: only the position bound is informative.
    rng = np.random.default_rng(400 + seed)
    width, height = 128, 128
    texels = random_texels(rng, height, width)
    field = rough_field(rng, height, width, 512)
    check_against_float(texels, seed % 2, field, random_pose(rng, width, height))


def test_float_reference_identity():
    rng = np.random.default_rng(9)
    texels = random_texels(rng, 64, 72)
    reference, _, _ = model.float_warp(texels, 0, None, model.IDENTITY)
    assert np.array_equal(np.floor(reference + 0.5), model.unpack_channels(texels, 0))


# Deadlines, choice and blocking term


def test_strip_deadline_wraps():
    assert model.strip_deadline(1000, 250, 3) == 1750
    assert model.strip_deadline((1 << 64) - 1000, 1 << 20, 1) == (1 << 20) - 1000
    # The interval is an unsigned 32-bit word
    assert model.strip_deadline(0, 0xFFFF_FFFF, 2) == 2 * 0xFFFF_FFFF


def test_signed_deadline_order():
    # The specification's example: 2^64 - 16 is earlier than 16
    assert model.earlier((1 << 64) - 16, 16)
    assert not model.earlier(16, (1 << 64) - 16)
    assert model.is_late(0, (1 << 64) - 16)
    assert not model.is_late(1000, 1000)
    assert model.is_late(1001, 1000)
    assert not model.is_late(5000, (1 << 64) - 1000 + (1 << 20))


def test_deadline_choice():
    assert model.deadline_choice({2: 1000, 5: 1000}, holder=5) == 5
    assert model.deadline_choice({2: 1000, 5: 1000}, holder=7) == 2
    assert model.deadline_choice({5: 1000, 2: 1000}, holder=None) == 2
    assert model.deadline_choice({0: 16, 2: (1 << 64) - 16}, holder=0) == 2
    assert model.deadline_choice({1: 1 << 40, 6: (1 << 64) - 1000, 3: 1 << 41}, holder=1) == 6


def test_blocking_term_table():
    # Rows of the blocking term table for L = 200; a boosted context's own quotas do not matter
    for bursts, cycles, expected in ((132, 600, 2424), (780, 8640, 18_464), (1120, 13_000, 27_024),
                                     (211, 7000, 9824), (13, 300, 524)):
        for reads, writes in ((0, 0), (1, 1), (1, 0), (8, 8), (32, 16), (63, 31)):
            assert model.blocking_term(reads, writes, 200, bursts, cycles) == expected
    assert model.blocking_term(1, 1, 200) == 2424
    assert model.boosted_quota(0, 0) == 16


def test_shared_deficit_bounds():
    quantum = model.drr_quantum(0x1000, 1)
    assert quantum == 4096 and model.drr_quantum(0, 0) == 256 and model.drr_quantum(100, 4) == 1024
    # A round and a charge in one cycle at D_MAX are clamped once, as their sum
    assert model.deficit_step(16 * quantum, quantum, True, 512) == 16 * quantum
    assert model.deficit_step(-16 * quantum, quantum, False, 4096) == -16 * quantum
    # A lone candidate at D_MIN has credit after 17 rounds, 66 cycles
    assert model.refill_wait(-16 * quantum, quantum) == 66
    assert model.refill_wait(1, quantum) == 0


def test_give_up_wait():
    import cases_flow_order

    class Case:
        params = {"memory": {"latency": [100, 200]}}

    # At weight 1 and 200 cycles about 5,600 cycles after the turn began, drain included
    assert cases_flow_order.give_up_wait(Case, "warp", 1) == 4096 + 1024 + 200 + 256 + 24 == 5600
    assert cases_flow_order.give_up_wait(Case, "flow", 1) == 5600 + 2200
    assert cases_flow_order.give_up_wait(Case, "scatter", 4) == 5600 - 4096
    assert cases_flow_order.give_up_wait(Case, "pyramid", 2) == 5600 + 4096


# Surfaces shared between jobs


def test_linear_output_as_tiled_source():
    rng = np.random.default_rng(11)
    linear = random_texels(rng, 64, 256)
    texels = model.linear_as_tiled(linear, 128, 128)
    # The tiled words of the reinterpreted texels are the linear surface's bytes in order
    assert np.array_equal(model.tiled_words(texels, model.tiled_pitch(128)), linear.reshape(-1))
    assert np.array_equal(model.linear_words(linear, 1024), linear.reshape(-1))
    assert texels[0, 8] == linear[0, 64] and texels[1, 0] == linear[0, 8] and texels[8, 0] == linear[4, 0]


# Program timing


def test_program_cycles():
    program = model.Program()
    assert program.cycle == model.PROGRAM_START_CYCLE
    program.write(0x114, 1)
    program.read(0x124, 0)
    program.wait(100)
    program.frame(0)
    program.bytes_start()
    assert program.cycle == model.PROGRAM_START_CYCLE + 2 * model.APB_CYCLES + 100
    program.wait_until(program.cycle + 50)
    assert program.lines[-1] == "wait 50"
    program.bytes_within(10, [2, 3, 4])
    assert program.lines[-1] == "bytes_within 10 2 3 4"
    program.poll(0x124, 1, 1, 100)
    assert program.cycle is None
    with pytest.raises(AssertionError):
        program.wait_until(1000)


# Paced case deadlines


def doorbell_cycles(lines: list[str], address: int) -> list[int]:
    """Replays the program's time and returns the cycles of the writes to one register."""
    cycle = model.PROGRAM_START_CYCLE
    found = []
    for line in lines:
        words = line.split()
        if not words or words[0] == "#":
            continue
        if words[0] == "write" and int(words[1], 16) == address:
            found.append(cycle)
        if words[0] in ("write", "write_strb", "write_err", "read", "read_err"):
            cycle += model.APB_CYCLES
        elif words[0] == "wait":
            cycle += int(words[1])
        elif words[0] in ("poll", "wait_irq"):
            break
    return found


def test_blocking_case_deadlines():
    import json

    import gen_case

    params = json.loads((gen_case.CASE_DIR / "dr1_blocking.json").read_text())
    case = gen_case.Case("dr1_blocking", params)
    case.build()
    eyes = [c for c in case.contexts if c.params.get("role") == "eye"]
    overlay = next(c for c in case.contexts if c.params.get("role") == "overlay")

    # B at the boosted quota of 16, whatever the overlay's own, with the warp row of the table
    quota = min(overlay.params["quota"])
    latency = params["memory"]["latency"][1]
    blocking = 24 + 600 + -(-132 // 16) * 200
    assert (quota, latency, blocking) == (1, 200, 2424)

    # The eye strip's own work at 2 pixels a clock, and the descriptor fetch
    allowance = eyes[0].width * eyes[0].strip_rows // 2 + 2 * latency + 200
    lead = latency + 100 + blocking + allowance
    assert (allowance, lead) == (1624, 4348)

    # Each eye's strips are due from its own doorbell
    for index, eye in enumerate(eyes):
        doorbells = doorbell_cycles(case.program.lines, model.ctx_reg(eye.ctx, model.CTX_RING_TAIL))
        assert len(doorbells) == len(eye.runs) == params["eyes"]["frames"]
        for run, cycle in zip(eye.runs, doorbells):
            assert run.job.deadline == cycle + lead + index * allowance
            assert run.job.strip_interval == 2 * allowance


def test_time_wrap_case_deadlines():
    import json

    import gen_case

    params = json.loads((gen_case.CASE_DIR / "sched_time_wrap.json").read_text())
    case = gen_case.Case("sched_time_wrap", params)
    case.build()
    assert any(line.startswith("time_start ") for line in case.config_extra)
    by_role = {c.params["role"]: c for c in case.contexts}

    # The early job is due after the wrap, and its fence is read before it
    early = by_role["early"].runs[0].job
    assert 0 < early.deadline < 1 << 32

    # The late job's first strip was due before the wrap, its second after it
    late = by_role["late"].runs[0].job
    first, second = (model.strip_deadline(late.deadline, late.strip_interval, s) for s in range(2))
    assert first >> 63 and not second >> 63
    assert model.is_late(1000, first) and not model.is_late(1000, second)

    # The strips of the wrap frame are due on both sides of the wrap
    eye = by_role["eye"]
    wrap_run = eye.runs[params["wrap_frame"]].job
    due = [model.strip_deadline(wrap_run.deadline, wrap_run.strip_interval, s) for s in range(wrap_run.strips)]
    assert any(d >> 63 for d in due) and any(not d >> 63 for d in due)
