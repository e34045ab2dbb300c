"""Bit-exact model of the pyramid builder and the Lucas-Kanade flow of ASW_FLOW."""

from __future__ import annotations

import dataclasses
import math

import numpy as np

import asw_model as model

LEVELS = 4
ITERATIONS = 3
KERNEL = (1, 4, 6, 4, 1)
LUMA_WEIGHTS = (77, 150, 29)
BLOCK = 4
WINDOW = 5
FRACTION_BITS = 5
VECTOR_MIN = -2048
VECTOR_MAX = 2047
A_MIN = -(1 << 23)
A_MAX = (1 << 23) - 1
LUMA_TILE = 8
LUMA_TILE_BYTES = 64
SAVE_BYTES = 256

# Widths of the solver's inputs
GXX_BITS = 21
GXY_BITS = 22
B_BITS = 24


# Level geometry


def half_up(size: int) -> int:
    return -(-size // 2)


def level_sizes(width0: int, height0: int, levels: int = LEVELS) -> list[tuple[int, int]]:
    """Level sizes from the size of level 0."""
    sizes = [(width0, height0)]
    for _ in range(1, levels):
        width, height = sizes[-1]
        sizes.append((half_up(width), half_up(height)))
    return sizes


def blocks(width: int, height: int) -> tuple[int, int]:
    return -(-width // BLOCK), -(-height // BLOCK)


def luma_pitch(width: int) -> int:
    return model.round_up(-(-width // LUMA_TILE) * LUMA_TILE_BYTES, model.ALIGN)


@dataclasses.dataclass
class LevelPlace:
    offset: int
    pitch: int
    width: int
    height: int

    @property
    def size(self) -> int:
        return self.pitch * -(-self.height // LUMA_TILE)


def pyramid_layout(width0: int, height0: int) -> list[LevelPlace]:
    """Offsets of levels 0 to 3 of a pyramid surface from the size of its level 0."""
    places = []
    offset = 0
    for width, height in level_sizes(width0, height0):
        place = LevelPlace(offset, luma_pitch(width), width, height)
        places.append(place)
        offset += place.size
    return places


def field_pitch(blocks_wide: int) -> int:
    return model.round_up(blocks_wide * 4, model.ALIGN)


def scratch_layout(width0: int, height0: int) -> dict[int, tuple[int, int]]:
    """Offset and pitch of the stored fields of levels 1 to 3 from the scratch base."""
    layout = {}
    offset = 0
    for level, (width, height) in enumerate(level_sizes(width0, height0)):
        if level == 0:
            continue
        blocks_wide, blocks_high = blocks(width, height)
        pitch = field_pitch(blocks_wide)
        layout[level] = (offset, pitch)
        offset += pitch * blocks_high
    return layout


def scratch_span(width0: int, height0: int) -> int:
    offset, pitch = scratch_layout(width0, height0)[LEVELS - 1]
    width, height = level_sizes(width0, height0)[LEVELS - 1]
    return offset + pitch * blocks(width, height)[1]


# Pyramid


def luma(texels: np.ndarray, fmt: int) -> np.ndarray:
    source = np.asarray(texels, dtype=np.int64)
    if fmt == model.FMT_RGBA8:
        bits, rounding, shift = 8, 128, 8
    else:
        bits, rounding, shift = 10, 512, 10
    mask = (1 << bits) - 1
    red = source & mask
    green = (source >> bits) & mask
    blue = (source >> (2 * bits)) & mask
    red_w, green_w, blue_w = LUMA_WEIGHTS
    # Near-white RGB10A2 gives 256, so we saturate to keep luma in 8 bits.
    return np.minimum((red_w * red + green_w * green + blue_w * blue + rounding) >> shift, 255)


def reduce(image: np.ndarray) -> np.ndarray:
    """One pass: 5x5 binomial filter with edge replication, every second sample kept."""
    height, width = image.shape
    source = np.asarray(image, dtype=np.int64)
    out_rows = np.arange(half_up(height))
    out_columns = np.arange(half_up(width))
    total = np.zeros((len(out_rows), len(out_columns)), dtype=np.int64)
    for b, weight_y in enumerate(KERNEL):
        rows = np.clip(2 * out_rows + b - 2, 0, height - 1)
        for a, weight_x in enumerate(KERNEL):
            columns = np.clip(2 * out_columns + a - 2, 0, width - 1)
            total += weight_x * weight_y * source[rows][:, columns]
    return (total + 128) >> 8


def pyramid(texels: np.ndarray, fmt: int, last_level: int = LEVELS - 1) -> list[np.ndarray]:
    """Luma levels 0 to last_level of a full-resolution colour frame."""
    levels = [reduce(luma(texels, fmt))]
    for _ in range(last_level):
        levels.append(reduce(levels[-1]))
    return levels


def level_words(image: np.ndarray, pitch: int) -> tuple[np.ndarray, np.ndarray]:
    """Words of one tiled luma level and the byte mask of its pixels (padding unmasked)."""
    height, width = image.shape
    tile_rows = -(-height // LUMA_TILE)
    data = np.zeros(tile_rows * pitch, dtype=np.uint8)
    mask = np.zeros(tile_rows * pitch, dtype=np.uint8)
    y, x = np.meshgrid(np.arange(height), np.arange(width), indexing="ij")
    offset = (y // LUMA_TILE) * pitch + (x // LUMA_TILE) * LUMA_TILE_BYTES + (y % LUMA_TILE) * LUMA_TILE + x % LUMA_TILE
    data[offset] = image
    mask[offset] = 0xFF
    return data.view("<u4").copy(), mask.view("<u4").copy()


def pyramid_words(levels: list[np.ndarray]) -> tuple[np.ndarray, np.ndarray]:
    """Words and byte masks of a pyramid surface holding the given levels from level 0."""
    height0, width0 = levels[0].shape
    layout = pyramid_layout(width0, height0)
    span = layout[len(levels) - 1].offset + layout[len(levels) - 1].size
    words = np.zeros(span // 4, dtype=np.uint32)
    masks = np.zeros(span // 4, dtype=np.uint32)
    for image, place in zip(levels, layout):
        assert image.shape == (place.height, place.width)
        level, mask = level_words(image, place.pitch)
        words[place.offset // 4:(place.offset + place.size) // 4] = level
        masks[place.offset // 4:(place.offset + place.size) // 4] = mask
    return words, masks


def read_level(words: np.ndarray, place: LevelPlace) -> np.ndarray:
    data = np.asarray(words, dtype=np.uint32)[place.offset // 4:(place.offset + place.size) // 4].view(np.uint8)
    y, x = np.meshgrid(np.arange(place.height), np.arange(place.width), indexing="ij")
    offset = (y // LUMA_TILE) * place.pitch + (x // LUMA_TILE) * LUMA_TILE_BYTES + (y % LUMA_TILE) * LUMA_TILE + x % LUMA_TILE
    return data[offset].astype(np.int64)


# Solver


def isqrt(value) -> np.ndarray:
    """Integer square root rounded down, for values below 2^52."""
    value = np.asarray(value, dtype=np.int64)
    root = np.floor(np.sqrt(value.astype(np.float64))).astype(np.int64)
    root = np.where(root * root > value, root - 1, root)
    root = np.where((root + 1) * (root + 1) <= value, root + 1, root)
    return root


def bit_length(value) -> np.ndarray:
    """Index of the leading one plus one, for non-negative values below 2^62."""
    value = np.asarray(value, dtype=np.int64)
    length = np.zeros(value.shape, dtype=np.int64)
    for bit in range(62):
        length += value >= (np.int64(1) << bit)
    return length


def shift_right(value, amount):
    """value >>> amount, or a left shift by -amount where amount is negative."""
    value = np.asarray(value, dtype=np.int64)
    amount = np.asarray(amount, dtype=np.int64)
    return np.where(amount >= 0, value >> np.maximum(amount, 0), value << np.maximum(-amount, 0))


def solve(gxx, gxy, gyy, bx, by, dx, dy, threshold: int, detail: dict | None = None):
    """One iteration of every block: the new (dx, dy), the confidence λ and the singular flag."""
    gxx, gxy, gyy, bx, by, dx, dy = (np.asarray(v, dtype=np.int64) for v in (gxx, gxy, gyy, bx, by, dx, dy))
    det = gxx * gyy - gxy * gxy
    lam = (gxx + gyy - isqrt((gxx - gyy) ** 2 + 4 * gxy * gxy)) >> 1
    singular = (det == 0) | (lam < 16 * threshold)

    # Normalized reciprocal of det
    positive = np.maximum(det, 1)
    k = bit_length(positive) - 1
    mantissa = shift_right(positive, k - 23)
    recip = model.reciprocal(mantissa)

    # Update
    nx = gyy * bx - gxy * by
    ny = gxx * by - gxy * bx
    ax = np.clip(shift_right(nx, k - 4), A_MIN, A_MAX)
    ay = np.clip(shift_right(ny, k - 4), A_MIN, A_MAX)
    # The rounding applies before the negation, so a zero mismatch gives a zero step.
    step_x = -((ax * recip + (1 << 23)) >> 24)
    step_y = -((ay * recip + (1 << 23)) >> 24)
    new_x = np.where(singular, dx, np.clip(dx + step_x, VECTOR_MIN, VECTOR_MAX))
    new_y = np.where(singular, dy, np.clip(dy + step_y, VECTOR_MIN, VECTOR_MAX))
    if detail is not None:
        detail.update(det=det, lam=lam, singular=singular, k=k, M=mantissa, R=recip, Nx=nx, Ny=ny,
                      Ax=ax, Ay=ay, step_x=step_x, step_y=step_y)
    return new_x, new_y, lam, singular


def solve_block(gxx: int, gxy: int, gyy: int, bx: int, by: int, d: tuple[int, int],
                threshold: int) -> dict:
    """One solver step of one block on Python integers, written apart from solve().

    d is the block's vector (dx, dy) in 1/32 level pixel. The result holds the new vector,
    λ, the singular flag and the intermediates, for the solver's unit-test vectors."""
    dx, dy = d
    det = gxx * gyy - gxy * gxy
    lam = (gxx + gyy - math.isqrt((gxx - gyy) ** 2 + 4 * gxy * gxy)) >> 1
    result = {"det": det, "lambda": lam, "singular": det == 0 or lam < 16 * threshold,
              "confidence": min(lam >> 10, 255)}
    if det <= 0:
        result.update(d=(dx, dy))
        return result

    k = det.bit_length() - 1
    mantissa = det >> (k - 23) if k >= 23 else det << (23 - k)
    recip = int(model.reciprocal(mantissa))
    nx = gyy * bx - gxy * by
    ny = gxx * by - gxy * bx
    steps = []
    for n in (nx, ny):
        a = n >> (k - 4) if k >= 4 else n << (4 - k)
        a = min(max(a, A_MIN), A_MAX)
        steps.append(-((a * recip + (1 << 23)) >> 24))
    result.update(k=k, M=mantissa, R=recip, Nx=nx, Ny=ny, step=tuple(steps))
    if result["singular"]:
        result.update(d=(dx, dy))
    else:
        result.update(d=tuple(min(max(v + s, VECTOR_MIN), VECTOR_MAX) for v, s in zip((dx, dy), steps)))
    return result


# Gradient unit


def window_coordinates(blocks_wide: int, blocks_high: int):
    """Unclamped window pixels, shaped (rows, columns, 5, 5) after broadcasting."""
    offsets = np.arange(WINDOW) - WINDOW // 2
    ys = (BLOCK * np.arange(blocks_high) + 2)[:, None, None, None] + offsets[None, None, :, None]
    xs = (BLOCK * np.arange(blocks_wide) + 2)[None, :, None, None] + offsets[None, None, None, :]
    return xs, ys


def sample(image: np.ndarray, xs, ys) -> np.ndarray:
    height, width = image.shape
    return image[np.clip(ys, 0, height - 1), np.clip(xs, 0, width - 1)]


def gradients(image: np.ndarray, xs, ys):
    ix = sample(image, xs + 1, ys) - sample(image, xs - 1, ys)
    iy = sample(image, xs, ys + 1) - sample(image, xs, ys - 1)
    return ix, iy


def structure_tensor(image: np.ndarray):
    height, width = image.shape
    xs, ys = window_coordinates(*blocks(width, height))
    ix, iy = gradients(np.asarray(image, dtype=np.int64), xs, ys)
    return (ix * ix).sum(axis=(2, 3)), (ix * iy).sum(axis=(2, 3)), (iy * iy).sum(axis=(2, 3))


def temporal_difference(newest: np.ndarray, older: np.ndarray, dx, dy):
    """It over every block window for the block vectors (dx, dy) in 1/32 pixel."""
    height, width = newest.shape
    xs, ys = window_coordinates(*blocks(width, height))
    dx = np.asarray(dx, dtype=np.int64)[:, :, None, None]
    dy = np.asarray(dy, dtype=np.int64)[:, :, None, None]
    nx, fx = dx >> FRACTION_BITS, dx & 31
    ny, fy = dy >> FRACTION_BITS, dy & 31
    jx, jy = xs + nx, ys + ny
    older = np.asarray(older, dtype=np.int64)
    warped = ((32 - fx) * (32 - fy) * sample(older, jx, jy) + fx * (32 - fy) * sample(older, jx + 1, jy)
              + (32 - fx) * fy * sample(older, jx, jy + 1) + fx * fy * sample(older, jx + 1, jy + 1))
    return ((warped + 128) >> 8) - 4 * sample(np.asarray(newest, dtype=np.int64), xs, ys)


def mismatch(newest: np.ndarray, older: np.ndarray, dx, dy):
    height, width = newest.shape
    xs, ys = window_coordinates(*blocks(width, height))
    ix, iy = gradients(np.asarray(newest, dtype=np.int64), xs, ys)
    it = temporal_difference(newest, older, dx, dy)
    return (ix * it).sum(axis=(2, 3)), (iy * it).sum(axis=(2, 3))


# Levels and the whole job


def upsample(dx: np.ndarray, dy: np.ndarray, blocks_wide: int, blocks_high: int):
    """Start of a finer level from the coarser field, weights 3/4 and 1/4, doubled and clamped."""

    def taps(count: int, coarse: int):
        index = np.arange(count)
        near = index >> 1
        far = np.where(index % 2 == 0, near - 1, near + 1)
        return np.clip(near, 0, coarse - 1), np.clip(far, 0, coarse - 1)

    rows_near, rows_far = taps(blocks_high, dx.shape[0])
    columns_near, columns_far = taps(blocks_wide, dx.shape[1])
    out = []
    for component in (np.asarray(dx, dtype=np.int64), np.asarray(dy, dtype=np.int64)):
        total = (9 * component[rows_near][:, columns_near] + 3 * component[rows_near][:, columns_far]
                 + 3 * component[rows_far][:, columns_near] + component[rows_far][:, columns_far])
        out.append(np.clip((2 * total + 8) >> 4, VECTOR_MIN, VECTOR_MAX))
    return out[0], out[1]


@dataclasses.dataclass
class LevelResult:
    dx: np.ndarray
    dy: np.ndarray
    lam: np.ndarray
    singular: np.ndarray
    start: tuple[np.ndarray, np.ndarray]
    tensor: tuple[np.ndarray, np.ndarray, np.ndarray]
    iterations: list[dict]

    def confidence(self) -> np.ndarray:
        return np.minimum(self.lam >> 10, 255)


def flow_level(newest: np.ndarray, older: np.ndarray, start_x, start_y, threshold: int) -> LevelResult:
    gxx, gxy, gyy = structure_tensor(newest)
    dx, dy = np.asarray(start_x, dtype=np.int64), np.asarray(start_y, dtype=np.int64)
    iterations = []
    lam = singular = None
    for _ in range(ITERATIONS):
        bx, by = mismatch(newest, older, dx, dy)
        iterations.append({"dx": dx, "dy": dy, "bx": bx, "by": by})
        dx, dy, lam, singular = solve(gxx, gxy, gyy, bx, by, dx, dy, threshold)
    return LevelResult(dx, dy, lam, singular, (start_x, start_y), (gxx, gxy, gyy), iterations)


def pack_vectors(vx, vy, flags) -> np.ndarray:
    """Vector words from signed 12-bit components (-2048 included) and a flags byte."""
    vx = np.asarray(vx, dtype=np.int64)
    vy = np.asarray(vy, dtype=np.int64)
    assert np.all((vx >= VECTOR_MIN) & (vx <= VECTOR_MAX) & (vy >= VECTOR_MIN) & (vy <= VECTOR_MAX))
    words = (vx & 0xFFF) | ((vy & 0xFFF) << 12) | ((np.asarray(flags, dtype=np.int64) & 0xFF) << 24)
    return words.astype(np.uint32)


@dataclasses.dataclass
class FlowResult:
    levels: dict[int, LevelResult]
    output: np.ndarray

    def scratch(self, level: int) -> np.ndarray:
        result = self.levels[level]
        return pack_vectors(result.dx, result.dy, result.confidence())


def flow(newest: list[np.ndarray], older: list[np.ndarray], top_level: int, threshold: int) -> FlowResult:
    """Flow job over luma levels 0 to top_level of the newest (I) and older (J) pyramids."""
    results = {}
    dx = dy = None
    for level in range(top_level, -1, -1):
        image = np.asarray(newest[level], dtype=np.int64)
        blocks_wide, blocks_high = blocks(image.shape[1], image.shape[0])
        if dx is None:
            dx = np.zeros((blocks_high, blocks_wide), dtype=np.int64)
            dy = np.zeros_like(dx)
        else:
            dx, dy = upsample(dx, dy, blocks_wide, blocks_high)
        result = flow_level(image, older[level], dx, dy, threshold)
        results[level] = result
        dx, dy = result.dx, result.dy
    level0 = results[0]
    output = pack_vectors(np.clip(-level0.dx, VECTOR_MIN, VECTOR_MAX), np.clip(-level0.dy, VECTOR_MIN, VECTOR_MAX),
                          level0.confidence())
    return FlowResult(results, output)


def output_vectors(field: np.ndarray) -> tuple[np.ndarray, np.ndarray]:
    """Full-resolution motion in pixels of the output field words."""
    vx, vy = model.unpack_field(field)
    return vx / 16.0, vy / 16.0


# Segments


def pyramid_segments(height: int, last_level: int) -> int:
    return sum(-(-height // (1 << (level + 4))) for level in range(last_level + 1))


def flow_segments(height0: int, top_level: int) -> int:
    return sum(-(-height0 // (1 << (level + 2))) for level in range(top_level + 1))


# float64 reference of the same pyramid and algorithm


def float_luma(texels: np.ndarray, fmt: int) -> np.ndarray:
    source = np.asarray(texels, dtype=np.int64)
    bits = 8 if fmt == model.FMT_RGBA8 else 10
    mask = (1 << bits) - 1
    channels = [(source >> (index * bits)) & mask for index in range(3)]
    total = sum(weight * channel.astype(np.float64) for weight, channel in zip(LUMA_WEIGHTS, channels))
    return np.minimum(total / (1 << bits), 255.0)


def float_reduce(image: np.ndarray) -> np.ndarray:
    height, width = image.shape
    out_rows = np.arange(half_up(height))
    out_columns = np.arange(half_up(width))
    total = np.zeros((len(out_rows), len(out_columns)))
    for b, weight_y in enumerate(KERNEL):
        rows = np.clip(2 * out_rows + b - 2, 0, height - 1)
        for a, weight_x in enumerate(KERNEL):
            columns = np.clip(2 * out_columns + a - 2, 0, width - 1)
            total += weight_x * weight_y * image[rows][:, columns]
    return total / 256.0


def float_pyramid(texels: np.ndarray, fmt: int, last_level: int = LEVELS - 1) -> list[np.ndarray]:
    levels = [float_reduce(float_luma(texels, fmt))]
    for _ in range(last_level):
        levels.append(float_reduce(levels[-1]))
    return levels


def float_bilinear(image: np.ndarray, x, y) -> np.ndarray:
    x0 = np.floor(x)
    y0 = np.floor(y)
    fx = x - x0
    fy = y - y0
    x0 = x0.astype(np.int64)
    y0 = y0.astype(np.int64)
    return ((1 - fx) * (1 - fy) * sample(image, x0, y0) + fx * (1 - fy) * sample(image, x0 + 1, y0)
            + (1 - fx) * fy * sample(image, x0, y0 + 1) + fx * fy * sample(image, x0 + 1, y0 + 1))


def float_flow(newest: list[np.ndarray], older: list[np.ndarray], top_level: int, threshold: float):
    """Level-0 flow in level-0 pixels, (dx, dy) with J(x + d) matching I(x), without rounding.

    Central differences are halved here, so G is a quarter of the fixed-point G and the
    singular test compares λ with 4 · FLOW_THRESHOLD."""
    limit = VECTOR_MAX / 32.0
    dx = dy = None
    for level in range(top_level, -1, -1):
        image = np.asarray(newest[level], dtype=np.float64)
        previous = np.asarray(older[level], dtype=np.float64)
        height, width = image.shape
        blocks_wide, blocks_high = blocks(width, height)
        xs, ys = window_coordinates(blocks_wide, blocks_high)
        if dx is None:
            dx = np.zeros((blocks_high, blocks_wide))
            dy = np.zeros_like(dx)
        else:
            dx, dy = float_upsample(dx, dy, blocks_wide, blocks_high)
        ix = (sample(image, xs + 1, ys) - sample(image, xs - 1, ys)) / 2
        iy = (sample(image, xs, ys + 1) - sample(image, xs, ys - 1)) / 2
        gxx = (ix * ix).sum(axis=(2, 3))
        gxy = (ix * iy).sum(axis=(2, 3))
        gyy = (iy * iy).sum(axis=(2, 3))
        det = gxx * gyy - gxy * gxy
        lam = (gxx + gyy - np.sqrt((gxx - gyy) ** 2 + 4 * gxy * gxy)) / 2
        singular = (det <= 1e-9 * np.maximum(gxx + gyy, 1) ** 2) | (lam < 4 * threshold)
        safe = np.where(singular, 1.0, det)
        base = sample(image, xs, ys)
        for _ in range(ITERATIONS):
            it = float_bilinear(previous, xs + dx[:, :, None, None], ys + dy[:, :, None, None]) - base
            bx = (ix * it).sum(axis=(2, 3))
            by = (iy * it).sum(axis=(2, 3))
            step_x = -(gyy * bx - gxy * by) / safe
            step_y = -(gxx * by - gxy * bx) / safe
            dx = np.where(singular, dx, np.clip(dx + step_x, -limit - 1 / 32, limit))
            dy = np.where(singular, dy, np.clip(dy + step_y, -limit - 1 / 32, limit))
    return dx, dy


def float_upsample(dx, dy, blocks_wide: int, blocks_high: int):
    def taps(count: int, coarse: int):
        index = np.arange(count)
        near = index >> 1
        far = np.where(index % 2 == 0, near - 1, near + 1)
        return np.clip(near, 0, coarse - 1), np.clip(far, 0, coarse - 1)

    rows_near, rows_far = taps(blocks_high, dx.shape[0])
    columns_near, columns_far = taps(blocks_wide, dx.shape[1])
    limit = VECTOR_MAX / 32.0
    out = []
    for component in (dx, dy):
        total = (9 * component[rows_near][:, columns_near] + 3 * component[rows_near][:, columns_far]
                 + 3 * component[rows_far][:, columns_near] + component[rows_far][:, columns_far])
        out.append(np.clip(total / 8, -limit - 1 / 32, limit))
    return out[0], out[1]


# Synthetic textures


def texture_frame(params: dict, width: int, height: int, shift=(0.0, 0.0), fmt: int = model.FMT_RGBA8):
    """Colour frame of a sum of sinusoids, sampled at pixel (x, y) as the texture at (x, y) - shift."""
    y, x = np.meshgrid(np.arange(height, dtype=np.float64), np.arange(width, dtype=np.float64), indexing="ij")
    x = x - shift[0]
    y = y - shift[1]
    bits = 8 if fmt == model.FMT_RGBA8 else 10
    top = (1 << bits) - 1
    words = np.zeros((height, width), dtype=np.int64)
    for channel in range(3):
        value = np.full((height, width), 0.5)
        for fx, fy, amplitude, phase in params["waves"][channel]:
            value += amplitude * np.cos(2 * np.pi * (fx * x + fy * y) + phase)
        words |= np.clip(np.round(value * top), 0, top).astype(np.int64) << (channel * bits)
    words |= (3 if fmt == model.FMT_RGB10A2 else 255) << (3 * bits)
    return words.astype(np.uint32)


def random_texture(rng: np.random.Generator, waves: int = 32, shortest: float = 8.0, longest: float = 256.0,
                   exponent: float = 0.5, contrast: float = 0.2) -> dict:
    """Random waves with wavelengths between shortest and longest full-resolution pixels,
    amplitudes growing with the wavelength to the given exponent, and a standard deviation of
    contrast times the channel's range before clipping."""
    base = []
    for _ in range(waves):
        wavelength = np.exp(rng.uniform(np.log(shortest), np.log(longest)))
        angle = rng.uniform(0, np.pi)
        base.append((np.cos(angle) / wavelength, np.sin(angle) / wavelength,
                     rng.uniform(0.3, 1.0) * wavelength ** exponent, rng.uniform(0, 2 * np.pi)))
    channels = []
    for _ in range(3):
        channel = [(fx, fy, amplitude * rng.uniform(0.8, 1.2), phase + rng.uniform(-0.3, 0.3))
                   for fx, fy, amplitude, phase in base]
        scale = contrast / np.sqrt(sum(amplitude ** 2 for _, _, amplitude, _ in channel) / 2)
        channels.append([(fx, fy, amplitude * scale, phase) for fx, fy, amplitude, phase in channel])
    return {"waves": channels}
