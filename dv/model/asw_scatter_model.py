"""Bit-exact model of the vector scatter: splat, collision rule, hole fill and destination words."""

from __future__ import annotations

import dataclasses

import numpy as np

import asw_depth_model as depth_model
import asw_model as model

PHASE_MIN = -256
PHASE_MAX = 256
ROW_REACH = 16
FILL_REACH = 4
SCALED_MAX = 2047
FLAG_FILLED = 0x40
FLAG_EMPTY = 0x80
EMPTY_WORD = FLAG_EMPTY << 24
# Z + tz below 100 mm, in 1/256 mm
NEAR_LIMIT = 25_600
PARALLAX_HOLD = 4095

@dataclasses.dataclass
class Grid:
    """Destination entries after every splat, before hole fill (rows x columns each)."""
    sx: np.ndarray
    sy: np.ndarray
    depth: np.ndarray
    valid: np.ndarray
    source: np.ndarray

    @property
    def motion(self) -> np.ndarray:
        return np.abs(self.sx) + np.abs(self.sy)


def scale(vector, phase: int):
    # Only -2048 at phase -256 reaches 2048, which is held at 2047 to fit the vector word
    return np.minimum((np.asarray(vector, dtype=np.int64) * phase + 128) >> 8, SCALED_MAX)


def destination(scaled, block_index):
    centre = 128 * np.asarray(block_index, dtype=np.int64) + 64 + scaled
    return centre >> 7


def splat(field: np.ndarray, phase: int, depth: np.ndarray | None = None) -> Grid:
    """Forward splat of a source field of words; depth None means depth disabled."""
    assert PHASE_MIN <= phase <= PHASE_MAX
    vx, vy = model.unpack_field(field)
    return place(scale(vx, phase), scale(vy, phase), depth)


def place(sx, sy, depth: np.ndarray | None = None, keep: np.ndarray | None = None) -> Grid:
    """Splat of every kept block by its displacement (sx, sy), with the collision rule."""
    sx = np.asarray(sx, dtype=np.int64)
    sy = np.asarray(sy, dtype=np.int64)
    rows, columns = sx.shape
    by, bx = np.meshgrid(np.arange(rows), np.arange(columns), indexing="ij")
    dx = destination(sx, bx)
    dy = destination(sy, by)
    inside = (dx >= 0) & (dx < columns) & (dy >= 0) & (dy < rows)
    if keep is not None:
        inside &= keep
    weight = np.zeros((rows, columns), dtype=np.int64) if depth is None else np.asarray(depth, dtype=np.int64)

    # Winner per entry: nearest, then fastest, then first in source raster order
    order = np.arange(rows * columns)[inside.reshape(-1)]
    target = (dy * columns + dx).reshape(-1)[order]
    motion = (np.abs(sx) + np.abs(sy)).reshape(-1)[order]
    key = np.lexsort((order, -motion, weight.reshape(-1)[order], target))
    _, first = np.unique(target[key], return_index=True)
    winners = order[key[first]]
    places = target[key[first]]

    grid = Grid(sx=np.zeros(rows * columns, dtype=np.int64), sy=np.zeros(rows * columns, dtype=np.int64),
                depth=np.zeros(rows * columns, dtype=np.int64), valid=np.zeros(rows * columns, dtype=bool),
                source=np.full(rows * columns, -1, dtype=np.int64))
    grid.sx[places] = sx.reshape(-1)[winners]
    grid.sy[places] = sy.reshape(-1)[winners]
    grid.depth[places] = weight.reshape(-1)[winners]
    grid.valid[places] = True
    grid.source[places] = winners
    for name in ("sx", "sy", "depth", "valid", "source"):
        setattr(grid, name, getattr(grid, name).reshape(rows, columns))
    return grid


def row_fill(grid: Grid, depth_enabled: bool):
    """Hole fill along every row; returns sx, sy, depth and flags per entry."""
    rows, columns = grid.valid.shape
    column = np.broadcast_to(np.arange(columns), (rows, columns))

    # Nearest valid entry on each side, from the row before filling
    left = np.maximum.accumulate(np.where(grid.valid, column, -1), axis=1)
    right = np.minimum.accumulate(np.where(grid.valid, column, columns)[:, ::-1], axis=1)[:, ::-1]
    run = right - left - 1
    has_left = left >= 0
    has_right = right < columns
    hole = ~grid.valid & (run <= FILL_REACH) & (has_left | has_right)

    row = np.broadcast_to(np.arange(rows)[:, None], (rows, columns))
    left_at = (row, np.clip(left, 0, columns - 1))
    right_at = (row, np.clip(right, 0, columns - 1))
    motion = grid.motion
    if depth_enabled:
        take_right = grid.depth[right_at] > grid.depth[left_at]
    else:
        take_right = motion[right_at] < motion[left_at]
    take_right = np.where(has_left & has_right, take_right, has_right)
    source = tuple(np.where(take_right, r, l) for r, l in zip(right_at, left_at))

    # A filled entry carries its neighbour's depth, which the fill between rows compares
    sx = np.where(grid.valid, grid.sx, np.where(hole, grid.sx[source], 0))
    sy = np.where(grid.valid, grid.sy, np.where(hole, grid.sy[source], 0))
    depth = np.where(grid.valid, grid.depth, np.where(hole, grid.depth[source], 0))
    flags = np.where(grid.valid, 0, np.where(hole, FLAG_FILLED, FLAG_EMPTY))
    return sx, sy, depth, flags


def fill(grid: Grid, depth_enabled: bool):
    """Row fill, then the fill between rows; returns sx, sy and flags per entry."""
    sx, sy, depth, flags = row_fill(grid, depth_enabled)
    rows, columns = flags.shape
    if rows < 2:
        return sx, sy, flags

    # Neighbours as they stand after their own row fill
    def shifted(values, down: bool, pad):
        out = np.full_like(values, pad)
        if down:
            out[1:] = values[:-1]
        else:
            out[:-1] = values[1:]
        return out

    filled = flags != FLAG_EMPTY
    has_upper = shifted(filled, True, False)
    has_lower = shifted(filled, False, False)
    if depth_enabled:
        take_lower = shifted(depth, False, 0) > shifted(depth, True, 0)
    else:
        motion = np.abs(sx) + np.abs(sy)
        take_lower = shifted(motion, False, 0) < shifted(motion, True, 0)
    take_lower = np.where(has_upper & has_lower, take_lower, has_lower)
    closed = (flags == FLAG_EMPTY) & (has_upper | has_lower)

    fill_sx = np.where(take_lower, shifted(sx, False, 0), shifted(sx, True, 0))
    fill_sy = np.where(take_lower, shifted(sy, False, 0), shifted(sy, True, 0))
    return (np.where(closed, fill_sx, sx), np.where(closed, fill_sy, sy),
            np.where(closed, FLAG_FILLED, flags))


def pack(sx, sy, flags) -> np.ndarray:
    """Destination words of scaled vectors and flags."""
    sx = np.asarray(sx, dtype=np.int64)
    sy = np.asarray(sy, dtype=np.int64)
    words = (sx & 0xFFF) | ((sy & 0xFFF) << 12) | (np.asarray(flags, dtype=np.int64) << 24)
    return words.astype(np.uint32)


def scatter(field: np.ndarray, phase: int, depth: np.ndarray | None = None) -> np.ndarray:
    """Destination field words (rows x columns) of one scatter job."""
    grid = splat(field, phase, depth)
    return pack(*fill(grid, depth is not None))


def held(field: np.ndarray, phase: int) -> int:
    """Scaled components that are held at 2047."""
    vx, vy = model.unpack_field(field)
    raw = [(np.asarray(v, dtype=np.int64) * phase + 128) >> 8 for v in (vx, vy)]
    return int(sum(np.count_nonzero(r > SCALED_MAX) for r in raw))


def left_ties(field: np.ndarray, phase: int, depth: np.ndarray | None) -> int:
    """Filled entries whose two neighbours have equal depth and different vectors."""
    if depth is None:
        return 0
    grid = splat(field, phase, depth)
    rows, columns = grid.valid.shape
    count = 0
    for row in range(rows):
        valid = np.flatnonzero(grid.valid[row])
        for left, right in zip(valid[:-1], valid[1:]):
            run = right - left - 1
            if 1 <= run <= FILL_REACH and grid.depth[row, left] == grid.depth[row, right] and \
                    (grid.sx[row, left], grid.sy[row, left]) != (grid.sx[row, right], grid.sy[row, right]):
                count += run
    return count


# Parallax


@dataclasses.dataclass
class Parallax:
    """Translation (1/16 mm), focal length and principal point (1/16 pixel) of a scatter job."""
    tx: int = 0
    ty: int = 0
    tz: int = 0
    focal: int = 0
    cx: int = 0
    cy: int = 0
    motion: bool = True


@dataclasses.dataclass
class ParallaxResult:
    sx: np.ndarray
    sy: np.ndarray
    du: np.ndarray
    dv: np.ndarray
    near: np.ndarray
    saturated: np.ndarray

    @property
    def near_count(self) -> int:
        return int(np.count_nonzero(self.near))

    @property
    def saturated_count(self) -> int:
        return int(np.count_nonzero(self.saturated))


def decode_depth(codes) -> np.ndarray:
    """Depth of codes other than the far code, in 1/256 mm rounded down."""
    codes = np.asarray(codes, dtype=np.int64)
    exponent = codes >> depth_model.MANT_BITS
    mantissa = codes & 2047
    wide = 2048 + mantissa
    return np.where(exponent >= 8, wide << np.maximum(exponent - 8, 0),
                    np.where(exponent >= 1, wide >> np.clip(8 - exponent, 0, 7), mantissa >> 7))


def numerators(rows: int, columns: int, job: Parallax):
    """Nx and Ny of every block in 1/256 pixel mm."""
    by, bx = np.meshgrid(np.arange(rows, dtype=np.int64), np.arange(columns, dtype=np.int64), indexing="ij")
    nx = job.focal * job.tx - (128 * bx + 64 - job.cx) * job.tz
    ny = job.focal * job.ty - (128 * by + 64 - job.cy) * job.tz
    return nx, ny


def parallax_component(n, k_s, m_r, k_r):
    """du in 1/16 pixel before the hold, rounded half up in magnitude."""
    n = np.asarray(n, dtype=np.int64)
    k_x, m_x = depth_model.normalize(np.maximum(np.abs(n), 1), 16)
    h = k_s + 50 - k_x - k_r
    q = depth_model.round_shift(m_x * m_r, h)
    return np.where(n == 0, 0, np.where(n < 0, -q, q))


def parallax(codes: np.ndarray, job: Parallax, sx=None, sy=None) -> ParallaxResult:
    """Displacements of every block from its depth code and its scaled motion (zero when None)."""
    codes = np.asarray(codes, dtype=np.int64)
    rows, columns = codes.shape
    sx = np.zeros((rows, columns), dtype=np.int64) if sx is None else np.asarray(sx, dtype=np.int64)
    sy = np.zeros((rows, columns), dtype=np.int64) if sy is None else np.asarray(sy, dtype=np.int64)
    far = codes == depth_model.CODE_FAR
    s = decode_depth(np.where(far, 0, codes)) + 16 * job.tz
    near = ~far & (s < NEAR_LIMIT)

    k_s, m_r, k_r = depth_model.reciprocal_mantissa(np.where(far | near, 1 << 23, s))
    nx, ny = numerators(rows, columns, job)
    components = []
    held = np.zeros((rows, columns), dtype=bool)
    for n, scaled in ((nx, sx), (ny, sy)):
        raw = np.where(far | near, 0, parallax_component(n, k_s, m_r, k_r))
        held |= np.abs(raw) > PARALLAX_HOLD
        du = np.clip(raw, -PARALLAX_HOLD, PARALLAX_HOLD)
        total = scaled + du
        held |= (total < -2048) | (total > SCALED_MAX)
        components.append((np.clip(total, -2048, SCALED_MAX), du))
    (dx, du), (dy, dv) = components
    return ParallaxResult(sx=dx, sy=dy, du=du, dv=dv, near=near, saturated=held & ~near)


def scatter_parallax(field: np.ndarray | None, phase: int, codes: np.ndarray, job: Parallax):
    """Destination words and the parallax result of a scatter job with parallax; field None or
    motion disabled means no source field."""
    if job.motion:
        vx, vy = model.unpack_field(field)
        result = parallax(codes, job, scale(vx, phase), scale(vy, phase))
    else:
        result = parallax(codes, job)
    grid = place(result.sx, result.sy, codes, ~result.near)
    return pack(*fill(grid, True)), result


def float_parallax(depth_mm, rows: int, columns: int, job: Parallax):
    """du and dv in pixels of float64 depths; infinite depths give zero."""
    by, bx = np.meshgrid(np.arange(rows, dtype=np.float64), np.arange(columns, dtype=np.float64), indexing="ij")
    u = 8 * bx + 4
    v = 8 * by + 4
    f, tx, ty, tz = job.focal / 16, job.tx / 16, job.ty / 16, job.tz / 16
    z = np.asarray(depth_mm, dtype=np.float64)
    finite = np.isfinite(z)
    denominator = np.where(finite, z + tz, 1.0)
    du = np.where(finite, (f * tx - (u - job.cx / 16) * tz) / denominator, 0.0)
    dv = np.where(finite, (f * ty - (v - job.cy / 16) * tz) / denominator, 0.0)
    return du, dv


# Memory images


def depth_words(depth: np.ndarray, pitch: int) -> np.ndarray:
    """Depth surface words: two 16-bit depths a word, the lower address in the low half."""
    rows, columns = depth.shape
    halves = np.zeros((rows, pitch // 2), dtype=np.uint32)
    halves[:, :columns] = depth
    words = halves[:, 0::2] | (halves[:, 1::2] << 16)
    return words.reshape(-1)[: ((rows - 1) * pitch + model.round_up(columns * 2, model.ALIGN)) // 4]


def field_span(columns: int, rows: int, pitch: int, bytes_per_entry: int = 4) -> int:
    """Bytes from the base to the end of the 256-byte block holding the last entry."""
    return (rows - 1) * pitch + model.round_up(columns * bytes_per_entry, model.ALIGN)


def scatter_cycles(columns: int, rows: int, latency: int = 80, quota: int = 8) -> int:
    """Generous cycle budget of one scatter job, for polls and the watchdog."""
    bursts = 3 * -(-columns * 4 // 256)
    per_row = 8 * columns + 4 * latency * -(-bursts // max(quota, 1))
    return 20_000 + rows * per_row


# Descriptor


@dataclasses.dataclass
class ScatterJob:
    columns: int
    rows: int
    phase: int
    src_base: int
    src_pitch: int
    dst_base: int
    dst_pitch: int
    depth_base: int = 0
    depth_pitch: int = 0
    depth_enable: bool = False
    parallax: Parallax | None = None
    wait: bool = False
    wait_value: int = 0
    signal: bool = True
    irq: bool = False
    deadline: int = 0
    job_type: int = 3

    def words(self) -> list[int]:
        words = [0] * model.DESC_WORDS
        words[0] = self.job_type | (self.wait << 4) | (self.signal << 5) | (self.irq << 6)
        words[1] = self.wait_value & 0xFFFF_FFFF
        words[2] = self.deadline & 0xFFFF_FFFF
        words[3] = (self.deadline >> 32) & 0xFFFF_FFFF
        words[8] = self.columns | (self.rows << 16)
        words[9] = (self.phase & 0x3FF) | (self.depth_enable << 16)
        words[10], words[11] = self.src_base & 0xFFFF_FFFF, self.src_base >> 32
        words[12] = self.src_pitch
        words[13], words[14] = self.depth_base & 0xFFFF_FFFF, self.depth_base >> 32
        words[15] = self.depth_pitch
        words[16], words[17] = self.dst_base & 0xFFFF_FFFF, self.dst_base >> 32
        words[18] = self.dst_pitch
        if self.parallax is not None:
            job = self.parallax
            words[9] |= (1 << 17) | (job.motion << 18)
            words[19] = (job.tx & 0xFFFF) | ((job.ty & 0xFFFF) << 16)
            words[20] = job.tz & 0xFFFF
            words[21] = job.focal & 0xFFFF
            words[22] = (job.cx & 0xFFFF) | ((job.cy & 0xFFFF) << 16)
        return words
