"""Self-tests of the pyramid and flow models."""

import math

import numpy as np
import pytest

import asw_flow_model as flow
import asw_model as model


def random_luma(rng, height, width):
    return rng.integers(0, 256, (height, width)).astype(np.int64)


def smooth_luma(rng, height, width, sigma=2.0):
    from scipy.ndimage import gaussian_filter

    image = gaussian_filter(rng.standard_normal((height, width)), sigma=sigma, mode="reflect")
    image = (image - image.min()) / (image.max() - image.min())
    return np.round(image * 255).astype(np.int64)


def signed_fits(values, bits):
    values = np.asarray(values)
    return values.min() >= -(1 << (bits - 1)) and values.max() < (1 << (bits - 1))


# Scalar re-implementation on Python integers


def clamp(value, low, high):
    return min(max(value, low), high)


def pixel(image, x, y):
    height, width = len(image), len(image[0])
    return image[clamp(y, 0, height - 1)][clamp(x, 0, width - 1)]


def scalar_block(newest, older, i, j, d):
    """Gxx, Gxy, Gyy, bx, by of block (i, j) for the vector d in 1/32 pixel."""
    gxx = gxy = gyy = bx = by = 0
    nx, fx = d[0] >> 5, d[0] & 31
    ny, fy = d[1] >> 5, d[1] & 31
    for y in range(4 * j, 4 * j + 5):
        for x in range(4 * i, 4 * i + 5):
            ix = pixel(newest, x + 1, y) - pixel(newest, x - 1, y)
            iy = pixel(newest, x, y + 1) - pixel(newest, x, y - 1)
            warped = ((32 - fx) * (32 - fy) * pixel(older, x + nx, y + ny)
                      + fx * (32 - fy) * pixel(older, x + nx + 1, y + ny)
                      + (32 - fx) * fy * pixel(older, x + nx, y + ny + 1)
                      + fx * fy * pixel(older, x + nx + 1, y + ny + 1))
            it = ((warped + 128) >> 8) - 4 * pixel(newest, x, y)
            gxx += ix * ix
            gxy += ix * iy
            gyy += iy * iy
            bx += ix * it
            by += iy * it
    return gxx, gxy, gyy, bx, by


def scalar_flow(newest_levels, older_levels, top, threshold):
    field = None
    for level in range(top, -1, -1):
        newest = newest_levels[level].tolist()
        older = older_levels[level].tolist()
        height, width = len(newest), len(newest[0])
        blocks_wide, blocks_high = -(-width // 4), -(-height // 4)
        if field is None:
            start = {(i, j): (0, 0) for i in range(blocks_wide) for j in range(blocks_high)}
        else:
            coarse_wide, coarse_high = max(i for i, _ in field) + 1, max(j for _, j in field) + 1
            start = {}
            for i in range(blocks_wide):
                for j in range(blocks_high):
                    near_i, near_j = i >> 1, j >> 1
                    far_i = near_i - 1 if i % 2 == 0 else near_i + 1
                    far_j = near_j - 1 if j % 2 == 0 else near_j + 1
                    taps = [(near_i, near_j, 9), (far_i, near_j, 3), (near_i, far_j, 3), (far_i, far_j, 1)]
                    vector = []
                    for axis in range(2):
                        total = sum(w * field[(clamp(a, 0, coarse_wide - 1), clamp(b, 0, coarse_high - 1))][axis]
                                    for a, b, w in taps)
                        vector.append(clamp((2 * total + 8) >> 4, -2048, 2047))
                    start[(i, j)] = tuple(vector)
        field = {}
        for (i, j), d in start.items():
            confidence = 0
            for _ in range(3):
                gxx, gxy, gyy, bx, by = scalar_block(newest, older, i, j, d)
                step = flow.solve_block(gxx, gxy, gyy, bx, by, d, threshold)
                d = step["d"]
                confidence = step["confidence"]
            field[(i, j)] = d
        last = {key: value for key, value in field.items()}
    words = {}
    for (i, j), (dx, dy) in last.items():
        vx, vy = clamp(-dx, -2048, 2047), clamp(-dy, -2048, 2047)
        words[(i, j)] = (vx & 0xFFF) | ((vy & 0xFFF) << 12)
    return words


# Solver


def random_tensors(rng, count):
    """Window sums from random gradient patches, both small and full range."""
    ix = rng.integers(-255, 256, (count, 25))
    iy = rng.integers(-255, 256, (count, 25))
    it = rng.integers(-1020, 1021, (count, 25))
    scale = rng.integers(0, 9, (count, 1))
    ix >>= scale
    iy >>= rng.integers(0, 9, (count, 1))
    return ((ix * ix).sum(1), (ix * iy).sum(1), (iy * iy).sum(1), (ix * it).sum(1), (iy * it).sum(1))


def test_solve_block_matches_vectorised():
    rng = np.random.default_rng(11)
    gxx, gxy, gyy, bx, by = random_tensors(rng, 4000)
    dx = rng.integers(-2048, 2048, 4000)
    dy = rng.integers(-2048, 2048, 4000)
    threshold = rng.integers(0, 1 << 16, 4000) * (rng.random(4000) < 0.3)
    for index in range(4000):
        new_x, new_y, lam, singular = flow.solve(gxx[index], gxy[index], gyy[index], bx[index], by[index],
                                                 dx[index], dy[index], int(threshold[index]))
        scalar = flow.solve_block(int(gxx[index]), int(gxy[index]), int(gyy[index]), int(bx[index]),
                                  int(by[index]), (int(dx[index]), int(dy[index])), int(threshold[index]))
        assert scalar["d"] == (int(new_x), int(new_y))
        assert scalar["lambda"] == int(lam)
        assert scalar["singular"] == bool(singular)


def test_solver_intermediate_widths():
    rng = np.random.default_rng(12)
    gxx, gxy, gyy, bx, by = random_tensors(rng, 20000)

    # Largest sums: every gradient at full scale, and It at its extremes
    worst = 25 * 255 * 255
    gxx = np.append(gxx, [worst, worst, 0])
    gyy = np.append(gyy, [worst, worst, worst])
    gxy = np.append(gxy, [worst, -worst, 0])
    bx = np.append(bx, [25 * 255 * 1020, -25 * 255 * 1020, 0])
    by = np.append(by, [-25 * 255 * 1020, 25 * 255 * 1020, 25 * 255 * 1020])
    zero = np.zeros_like(gxx)
    detail = {}
    flow.solve(gxx, gxy, gyy, bx, by, zero, zero, 0, detail)

    assert gxx.max() < 1 << flow.GXX_BITS and gyy.max() < 1 << flow.GXX_BITS and gxx.min() >= 0
    assert signed_fits(gxy, flow.GXY_BITS)
    assert signed_fits(bx, flow.B_BITS) and signed_fits(by, flow.B_BITS)
    assert detail["det"].min() >= 0 and detail["det"].max() < 1 << 42
    assert signed_fits(detail["Nx"], 46) and signed_fits(detail["Ny"], 46)
    regular = detail["det"] > 0
    assert np.all((detail["M"][regular] >= 1 << 23) & (detail["M"][regular] < 1 << 24))
    assert signed_fits(detail["Ax"], 24) and signed_fits(detail["Ay"], 24)
    assert detail["R"].max() <= 1 << 24
    assert signed_fits(detail["Ax"] * detail["R"], 48)


def test_zero_mismatch_gives_zero_step():
    for gxx, gxy, gyy in ((1000, 0, 1000), (5000, 4999, 5000), (1 << 20, -(1 << 19), 1 << 20)):
        assert flow.solve_block(gxx, gxy, gyy, 0, 0, (7, -9), 0)["d"] == (7, -9)


def test_singular_window_keeps_vector():
    # det zero: a straight edge
    assert flow.solve_block(400, 400, 400, 1000, 1000, (5, 6), 0)["singular"]
    assert flow.solve_block(400, 400, 400, 1000, 1000, (5, 6), 0)["d"] == (5, 6)

    # λ just below and at 16 · threshold
    step = flow.solve_block(2000, 0, 1600, 3000, 3000, (0, 0), 100)
    assert step["lambda"] == 1600 and not step["singular"] and step["d"] != (0, 0)
    assert flow.solve_block(2000, 0, 1600, 3000, 3000, (0, 0), 101)["singular"]


def test_step_matches_least_squares():
    # For a diagonal G the step is -16 · b / G in 1/32 pixel. A keeps about one unit of the
    # step, because det is only normalized to its leading one, and the rounding adds half a unit.
    rng = np.random.default_rng(13)
    for _ in range(500):
        g = int(rng.integers(1000, 1 << 20))
        b = int(rng.integers(-(1 << 22), 1 << 22))
        step = flow.solve_block(g, 0, g, b, 0, (0, 0), 0)["step"][0]
        assert abs(step - (-16 * b / g)) <= 1.5 + abs(16 * b / g) * 2 ** -20


def test_isqrt():
    rng = np.random.default_rng(14)
    values = np.concatenate([rng.integers(0, 1 << 45, 5000), np.arange(0, 2000),
                             np.array([(1 << 22) ** 2 - 1, (1 << 22) ** 2, (1 << 22) ** 2 + 1])])
    roots = flow.isqrt(values)
    assert all(int(root) == math.isqrt(int(value)) for root, value in zip(roots, values))


# Gradient unit and whole flow


def test_block_sums_match_scalar():
    rng = np.random.default_rng(15)
    newest = random_luma(rng, 21, 30)
    older = random_luma(rng, 21, 30)
    gxx, gxy, gyy = flow.structure_tensor(newest)
    dx = rng.integers(-200, 200, gxx.shape)
    dy = rng.integers(-200, 200, gxx.shape)
    bx, by = flow.mismatch(newest, older, dx, dy)
    listed_new, listed_old = newest.tolist(), older.tolist()
    for j in range(gxx.shape[0]):
        for i in range(gxx.shape[1]):
            expected = scalar_block(listed_new, listed_old, i, j, (int(dx[j, i]), int(dy[j, i])))
            assert expected == (gxx[j, i], gxy[j, i], gyy[j, i], bx[j, i], by[j, i])


@pytest.mark.parametrize("size,top", [((30, 22), 2), ((17, 40), 3), ((8, 8), 0)])
def test_flow_matches_scalar(size, top):
    rng = np.random.default_rng(16 + top)
    width, height = size
    texture = smooth_luma(rng, 2 * height + 16, 2 * width + 16)
    newest = [texture[5:5 + height, 3:3 + width]]
    older = [texture[8:8 + height, 1:1 + width]]
    for _ in range(top):
        newest.append(flow.reduce(newest[-1]))
        older.append(flow.reduce(older[-1]))
    result = flow.flow(newest, older, top, 1)
    scalar = scalar_flow(newest, older, top, 1)
    rows, columns = result.output.shape
    vectors = result.output & 0xFF_FFFF
    assert {(i, j): int(vectors[j, i]) for j in range(rows) for i in range(columns)} == scalar


def test_gradient_sum_widths():
    # A checkerboard of 0 and 255 columns and rows gives the largest gradients
    y, x = np.meshgrid(np.arange(40), np.arange(40), indexing="ij")
    for image in (((x // 1) % 2) * 255, ((x % 2) ^ (y % 2)) * 255, ((x // 2 + y // 2) % 2) * 255):
        gxx, gxy, gyy = flow.structure_tensor(image)
        assert gxx.max() < 1 << flow.GXX_BITS and gyy.max() < 1 << flow.GXX_BITS
        assert signed_fits(gxy, flow.GXY_BITS)
        for older in (np.zeros_like(image), np.full_like(image, 255), 255 - image):
            bx, by = flow.mismatch(image, older, np.zeros(gxx.shape, int), np.zeros(gxx.shape, int))
            assert signed_fits(bx, flow.B_BITS) and signed_fits(by, flow.B_BITS)


def test_zero_motion_gives_zero_field():
    rng = np.random.default_rng(17)
    texels = rng.integers(0, 1 << 32, (200, 136), dtype=np.uint64).astype(np.uint32)
    levels = flow.pyramid(texels, model.FMT_RGBA8)
    result = flow.flow(levels, levels, 3, 0)
    assert np.all(result.output & 0xFF_FFFF == 0)
    for level in (1, 2, 3):
        assert np.all(result.scratch(level) & 0xFF_FFFF == 0)


def test_textureless_is_singular():
    flat = [np.full((34, 50), 90, dtype=np.int64)]
    flat.append(flow.reduce(flat[0]))
    result = flow.flow(flat, [image + 7 for image in flat], 1, 0)
    assert np.all(result.levels[0].singular) and np.all(result.output == 0)


def test_translation_is_found():
    rng = np.random.default_rng(18)
    texture = flow.random_texture(rng)
    shift = (6.25, -3.5)
    older = flow.texture_frame(texture, 256, 256)
    newest = flow.texture_frame(texture, 256, 256, shift=shift)
    result = flow.flow(flow.pyramid(newest, 0), flow.pyramid(older, 0), 3, 0)
    vx, vy = flow.output_vectors(result.output)
    inner = (slice(6, -6), slice(6, -6))
    assert abs(np.median(vx[inner]) - shift[0]) <= 0.125 and abs(np.median(vy[inner]) - shift[1]) <= 0.125


def test_upsample_uniform_and_clamp():
    dx = np.full((3, 5), 100)
    dy = np.full((3, 5), -37)
    up_x, up_y = flow.upsample(dx, dy, 10, 6)
    assert np.all(up_x == 200) and np.all(up_y == -74)
    up_x, _ = flow.upsample(np.full((2, 2), 2047), dy[:2, :2], 4, 4)
    assert np.all(up_x == 2047)


def test_output_negated_and_clamped():
    # Unrelated textures drive level-0 vectors to -2048, whose negation is clamped to 2047
    rng = np.random.default_rng(1)
    newest = flow.texture_frame(flow.random_texture(rng), 256, 256)
    older = flow.texture_frame(flow.random_texture(rng), 256, 256)
    result = flow.flow(flow.pyramid(newest, 0), flow.pyramid(older, 0), 3, 0)
    vx, vy = model.unpack_field(result.output)
    level0 = result.levels[0]
    assert np.any(level0.dx == -2048) and np.any(level0.dy == -2048)
    assert np.array_equal(vx, np.minimum(-level0.dx, 2047)) and np.array_equal(vy, np.minimum(-level0.dy, 2047))
    assert np.array_equal(result.output >> 24, np.minimum(level0.lam >> 10, 255))


# Pyramid


def test_luma_examples():
    white = np.array([0xFFFF_FFFF], dtype=np.uint32)
    assert flow.luma(white, model.FMT_RGBA8)[0] == 255
    # (77 + 150 + 29) · 1023 + 512 >> 10 is 256, which the model saturates to 255
    assert flow.luma(white, model.FMT_RGB10A2)[0] == 255
    pure = np.array([0x0000_00FF, 0x0000_FF00, 0x00FF_0000], dtype=np.uint32)
    assert list(flow.luma(pure, model.FMT_RGBA8)) == [(77 * 255 + 128) >> 8, (150 * 255 + 128) >> 8,
                                                       (29 * 255 + 128) >> 8]
    ten = np.array([1023, 1023 << 10, 1023 << 20], dtype=np.uint32)
    assert list(flow.luma(ten, model.FMT_RGB10A2)) == [(77 * 1023 + 512) >> 10, (150 * 1023 + 512) >> 10,
                                                        (29 * 1023 + 512) >> 10]


def test_reduce_scalar():
    rng = np.random.default_rng(19)
    image = random_luma(rng, 13, 9)
    out = flow.reduce(image)
    assert out.shape == (7, 5)
    kernel = flow.KERNEL
    for j in range(7):
        for i in range(5):
            total = sum(kernel[a] * kernel[b] * int(image[clamp(2 * j + b - 2, 0, 12), clamp(2 * i + a - 2, 0, 8)])
                        for a in range(5) for b in range(5))
            assert out[j, i] == (total + 128) >> 8


def test_constant_frame_stays_constant():
    texels = np.full((45, 37), 0x0040_8020, dtype=np.uint32)
    value = flow.luma(texels[:1, :1], model.FMT_RGBA8)[0, 0]
    for level in flow.pyramid(texels, model.FMT_RGBA8):
        assert np.all(level == value)


def test_layout_full_eye():
    places = flow.pyramid_layout(1080, 1080)
    assert [(p.width, p.height) for p in places] == [(1080, 1080), (540, 540), (270, 270), (135, 135)]
    assert [p.pitch for p in places] == [8704, 4352, 2304, 1280]
    assert places[1].offset == 8704 * 135 and places[2].offset == places[1].offset + 4352 * 68
    assert flow.pyramid_segments(2160, 3) == 254 and flow.flow_segments(1080, 3) == 507


def test_layout_odd_sizes():
    assert flow.level_sizes(69, 33) == [(69, 33), (35, 17), (18, 9), (9, 5)]
    layout = flow.scratch_layout(69, 33)
    # 9 blocks, 5 blocks and 3 blocks wide, each row in one 256-byte pitch
    assert layout == {1: (0, 256), 2: (256 * 5, 256), 3: (256 * 8, 256)}


def test_level_words_round_trip():
    rng = np.random.default_rng(20)
    levels = [random_luma(rng, 37, 45)]
    for _ in range(3):
        levels.append(flow.reduce(levels[-1]))
    words, masks = flow.pyramid_words(levels)
    for image, place in zip(levels, flow.pyramid_layout(45, 37)):
        assert np.array_equal(flow.read_level(words, place), image)
    assert (masks.view(np.uint8) == 0xFF).sum() == sum(image.size for image in levels)


# Cases


def flow_case_names():
    import json

    import gen_case

    names = []
    for path in sorted(gen_case.CASE_DIR.glob("*.json")):
        params = json.loads(path.read_text())
        if params.get("scenario") in ("flow_steps", "flow_order") and params.get("ci", True):
            names.append(path.stem)
    return names


@pytest.mark.parametrize("name", flow_case_names())
def test_flow_case_builds(name):
    import json

    import gen_case

    case = gen_case.Case(name, json.loads((gen_case.CASE_DIR / f"{name}.json").read_text()))
    case.build()
    windows = [line.split() for line in case.config_extra if line.startswith("window")]
    for context in case.flow_contexts:
        # The save area lies in a read-write window of its context
        assert any(int(w[1]) == context.ctx and int(w[3], 16) <= context.save_base
                   and context.save_base + flow.SAVE_BYTES - 1 <= int(w[4], 16) and w[5] == "rw" for w in windows)
    assert case.max_cycles > 0


def test_segment_counts_of_the_command_table():
    import cases_flow

    assert cases_flow.PyramidJob(width=2160, height=2160, last_level=3).segments() == 135 + 68 + 34 + 17
    assert cases_flow.FlowJob(width=1080, height=1080, top_level=3).segments() == 270 + 135 + 68 + 34
