"""Bit-exact reference model of the Anandpur-ASW warp path, its memory images and register programs."""

from __future__ import annotations

import dataclasses
from pathlib import Path

import numpy as np

# Global registers
REG_ID = 0x000
REG_CONFIG = 0x004
REG_CONTROL = 0x008
REG_STATUS = 0x00C
REG_IRQ_STATUS = 0x010
REG_IRQ_ENABLE = 0x014
REG_BE_CAP = 0x018
REG_DRR_QUANTUM = 0x01C
REG_STREAM_WATCHDOG = 0x020
REG_FLOW_QUANTUM = 0x024
ID_VALUE = 0x4153_0100

# Context registers
CTX_BLOCK = 0x100
CTX_RING_BASE_LO = 0x00
CTX_RING_BASE_HI = 0x04
CTX_RING_SIZE = 0x08
CTX_RING_HEAD = 0x0C
CTX_RING_TAIL = 0x10
CTX_CONTROL = 0x14
CTX_STATUS = 0x18
CTX_EVENT = 0x1C
CTX_EVENT_ENABLE = 0x20
CTX_FENCE = 0x24
CTX_FENCE_ADDR_LO = 0x28
CTX_FENCE_ADDR_HI = 0x2C
CTX_FAULT_CAUSE = 0x30
CTX_FAULT_ADDR_LO = 0x34
CTX_FAULT_ADDR_HI = 0x38
CTX_MISS_COUNT = 0x3C
CTX_CLASS = 0x40
CTX_WEIGHT = 0x44
CTX_QUOTA = 0x48
CTX_BUCKET_RATE = 0x4C
CTX_BUCKET_DEPTH = 0x50
CTX_SAVE_BASE_LO = 0x54
CTX_SAVE_BASE_HI = 0x58
CTX_FLOW_THRESHOLD = 0x5C
CTX_WINDOW = 0x60
CTX_WINDOW_STRIDE = 0x10
CTX_HOMOGRAPHY = 0xA0

CONTROL_ENABLE = 1 << 0
CONTROL_ABORT = 1 << 1
CONTROL_RESET = 1 << 2
CONTROL_COMMIT = 1 << 3

STATE_IDLE = 0
STATE_RUN = 1
STATE_STOPPING = 2
STATE_STOPPED = 3
STATUS_COMMIT_PENDING = 1 << 4
STATUS_JOBS = 1 << 8
# Cycles after COMMIT at which the register block loads a commit that no segment start has taken
COMMIT_WAIT_CYCLES = 1024

EVENT_FENCE = 1 << 0
EVENT_FAULT = 1 << 1
EVENT_STOPPED = 1 << 2
EVENT_MISS = 1 << 3
IRQ_AXI_PROTOCOL = 1 << 9

FAULT_NONE = 0
FAULT_WINDOW_RD = 1
FAULT_WINDOW_WR = 2
FAULT_RESP_RD = 3
FAULT_RESP_WR = 4
FAULT_DESC_TYPE = 5
FAULT_DESC_ALIGN = 6
FAULT_DESC_SIZE = 7

NUM_WINDOWS = 4

# Formats
FMT_RGBA8 = 0
FMT_RGB10A2 = 1
FORMAT_NAMES = {"rgba8": FMT_RGBA8, "rgb10a2": FMT_RGB10A2}
CHANNELS = {
    FMT_RGBA8: ((0, 8), (8, 8), (16, 8), (24, 8)),
    FMT_RGB10A2: ((0, 10), (10, 10), (20, 10), (30, 2)),
}
JOB_WARP = 4
TILE = 8
TILE_BYTES = 256
DESC_BYTES = 128
DESC_WORDS = 32
ALIGN = 256

# Homography fixed point
H_LINEAR_FRAC = 28
H_SHIFT_FRAC = 16
H_PERSPECTIVE_FRAC = 40
IDENTITY = (1 << 28, 0, 0, 0, 1 << 28, 0, 0, 0, 1 << 28)
D_MIN = 1 << 37
D_MAX = (1 << 47) - 1
A_MIN = -(1 << 23)
A_MAX = (1 << 23) - 1

# Time base and scheduling
TIME_MASK = (1 << 64) - 1
CHOICE_CYCLES = 24
# Give-up of a stalled best-effort segment: the stall count, a turn per weight unit, and the
# flow unit's sweep in progress at level 0
GIVE_UP_CYCLES = 1024
TURN_CYCLES = 4096
FLOW_SWEEP_CYCLES = 2200
WARP_STRIP_BURSTS = 132
WARP_STRIP_CYCLES = 600
MAX_READS = 32
MAX_WRITES = 16

# Program timing: the first command runs in the first cycle after the testbench's initial reset,
# and an APB access without wait states takes its setup and access cycles.
PROGRAM_START_CYCLE = 8
APB_CYCLES = 2


def round_up(value: int, step: int) -> int:
    return -(-value // step) * step


def to_signed32(value: int) -> int:
    value &= 0xFFFF_FFFF
    return value - (1 << 32) if value & 0x8000_0000 else value


def sign_extend12(field: np.ndarray) -> np.ndarray:
    field = field.astype(np.int64) & 0xFFF
    return field - ((field & 0x800) << 1)


# Reciprocal


def _seed_table() -> np.ndarray:
    index = np.arange(256, dtype=np.int64)
    return ((1 << 26) // (513 + 2 * index) + 1) // 2


RECIP_SEED = _seed_table()


def reciprocal(mantissa, stages: bool = False):
    """R with R / 2^24 close to 2^23 / M, for 24-bit mantissas with bit 23 set."""
    # R1*E2 is the widest product of the warp at 50 bits, so int64 holds every step.
    m = np.asarray(mantissa, dtype=np.int64)
    seed = RECIP_SEED[(m >> 15) & 255]
    e1 = ((1 << 40) - m * seed) >> 16
    r1 = (seed * e1) >> 15
    e2 = ((1 << 48) - m * r1) >> 23
    r = (r1 * e2 + (1 << 23)) >> 24
    if stages:
        return r, {"seed": seed, "e1": e1, "r1": r1, "e2": e2}
    return r


def leading_one(d: np.ndarray) -> np.ndarray:
    k = np.full(np.shape(d), 37, dtype=np.int64)
    for bit in range(38, 47):
        k += d >= (1 << bit)
    return k


# Warp arithmetic


def homography_sums(h, x: np.ndarray, y: np.ndarray):
    c = [np.int64(to_signed32(value)) for value in h]
    u = 2 * np.asarray(x, dtype=np.int64) + 1
    v = 2 * np.asarray(y, dtype=np.int64) + 1
    big_x = c[0] * u + c[1] * v + c[2] * (1 << 13)
    big_y = c[3] * u + c[4] * v + c[5] * (1 << 13)
    big_d = c[6] * u + c[7] * v + c[8] * (1 << 13)
    return big_x, big_y, big_d


def project(h, x: np.ndarray, y: np.ndarray, detail: dict | None = None):
    """Source position (Px, Py) in 1/256 pixel of output pixels (x, y)."""
    big_x, big_y, big_d = homography_sums(h, x, y)
    d = np.clip(big_d, D_MIN, D_MAX)
    k = leading_one(d)
    m = d >> (k - 23)
    r = reciprocal(m)
    a = np.clip(big_x >> (k - 20), A_MIN, A_MAX)
    b = np.clip(big_y >> (k - 20), A_MIN, A_MAX)
    px = (a * r + (1 << 23)) >> 24
    py = (b * r + (1 << 23)) >> 24
    if detail is not None:
        detail.update(X=big_x, Y=big_y, D=big_d, k=k, M=m, R=r, A=a, B=b)
    return px, py


def unpack_field(words: np.ndarray):
    words = np.asarray(words, dtype=np.int64)
    return sign_extend12(words), sign_extend12(words >> 12)


def vector_lookup(field: np.ndarray | None, px, py, width: int, height: int):
    """Bilinear lookup of the block field (rows x columns of words) in 1/256 pixel."""
    if field is None:
        return np.zeros_like(px), np.zeros_like(py)
    blocks_wide = -(-width // TILE)
    blocks_high = -(-height // TILE)
    assert field.shape == (blocks_high, blocks_wide)
    field_x = px - 1024
    field_y = py - 1024
    bx = field_x >> 11
    by = field_y >> 11
    fx = (field_x >> 7) & 15
    fy = (field_y >> 7) & 15
    col0 = np.clip(bx, 0, blocks_wide - 1)
    col1 = np.clip(bx + 1, 0, blocks_wide - 1)
    row0 = np.clip(by, 0, blocks_high - 1)
    row1 = np.clip(by + 1, 0, blocks_high - 1)
    vx, vy = unpack_field(field)
    w00 = (16 - fx) * (16 - fy)
    w10 = fx * (16 - fy)
    w01 = (16 - fx) * fy
    w11 = fx * fy

    def blend(component):
        total = (w00 * component[row0, col0] + w10 * component[row0, col1]
                 + w01 * component[row1, col0] + w11 * component[row1, col1])
        return (total + 8) >> 4

    return blend(vx), blend(vy)


def sample_position(px, py, vx, vy, width: int, height: int):
    sx = np.clip(px - vx - 128, 0, 256 * (width - 1))
    sy = np.clip(py - vy - 128, 0, 256 * (height - 1))
    return sx, sy


def texel_filter(texels: np.ndarray, fmt: int, sx, sy) -> np.ndarray:
    """Bilinear filter of the source (rows x columns of packed texels) at (Sx, Sy)."""
    height, width = texels.shape
    x0 = sx >> 8
    y0 = sy >> 8
    x1 = np.minimum(x0 + 1, width - 1)
    y1 = np.minimum(y0 + 1, height - 1)
    ax = sx & 255
    ay = sy & 255
    source = texels.astype(np.int64)
    t00 = source[y0, x0]
    t10 = source[y0, x1]
    t01 = source[y1, x0]
    t11 = source[y1, x1]
    out = np.zeros(np.shape(sx), dtype=np.int64)
    for shift, bits in CHANNELS[fmt]:
        mask = (1 << bits) - 1
        top = ((t00 >> shift) & mask) * (256 - ax) + ((t10 >> shift) & mask) * ax
        bottom = ((t01 >> shift) & mask) * (256 - ax) + ((t11 >> shift) & mask) * ax
        value = (top * (256 - ay) + bottom * ay + (1 << 15)) >> 16
        out |= value << shift
    return out.astype(np.uint32)


def warp_pixels(h, texels, fmt, field, x, y, detail: dict | None = None):
    height, width = texels.shape
    px, py = project(h, x, y, detail)
    vx, vy = vector_lookup(field, px, py, width, height)
    sx, sy = sample_position(px, py, vx, vy, width, height)
    if detail is not None:
        detail.update(Px=px, Py=py, Vx=vx, Vy=vy, Sx=sx, Sy=sy)
    return texel_filter(texels, fmt, sx, sy)


def warp_frame(texels, fmt, field, homography, strip_rows: int = 64, strip_homographies=None):
    """Output frame of one warp job; strip_homographies[s], if given, is the snapshot of strip s."""
    height, width = texels.shape
    out = np.empty((height, width), dtype=np.uint32)
    columns = np.arange(width, dtype=np.int64)
    for strip, first in enumerate(range(0, height, strip_rows)):
        last = min(first + strip_rows, height)
        h = homography if strip_homographies is None else strip_homographies[strip]
        y, x = np.meshgrid(np.arange(first, last, dtype=np.int64), columns, indexing="ij")
        out[first:last] = warp_pixels(h, texels, fmt, field, x, y)
    return out


def to_stream(pixels: np.ndarray, fmt: int) -> np.ndarray:
    """RGBA8 pixels as carried on the stream."""
    if fmt == FMT_RGBA8:
        return pixels.astype(np.uint32)
    source = pixels.astype(np.int64)
    out = np.zeros(source.shape, dtype=np.int64)
    for index, (shift, bits) in enumerate(CHANNELS[FMT_RGB10A2][:3]):
        channel = (source >> shift) & ((1 << bits) - 1)
        out |= np.minimum((channel + 2) >> 2, 255) << (8 * index)
    out |= ((source >> 30) & 3) * 85 << 24
    return out.astype(np.uint32)


# Deadlines and the segment choice


def strip_deadline(deadline: int, interval: int, strip: int) -> int:
    """Deadline of a warp strip of a job, modulo 2^64."""
    return (deadline + strip * (interval & 0xFFFF_FFFF)) & TIME_MASK


def signed64(value: int) -> int:
    value &= TIME_MASK
    return value - (1 << 64) if value >> 63 else value


def earlier(a: int, b: int) -> bool:
    """Deadline a is earlier than b when a - b is negative as a signed 64-bit number."""
    return signed64(a - b) < 0


def is_late(time: int, deadline: int) -> bool:
    """A segment completing at time is late when time - deadline is above zero, signed."""
    return signed64(time - deadline) > 0


def deadline_choice(candidates: dict[int, int], holder: int | None) -> int:
    """Context that wins a unit among deadline candidates {context: deadline}."""
    best = None
    for ctx in sorted(candidates):
        if best is None or earlier(candidates[ctx], candidates[best]):
            best = ctx
        elif candidates[ctx] == candidates[best] and ctx == holder:
            best = ctx
    return best


def boosted_quota(read_quota: int, write_quota: int) -> int:
    """Smaller quota of a boosted context: its own, raised to the global limits."""
    reads = max(min(read_quota, MAX_READS), MAX_READS)
    writes = max(min(write_quota, MAX_WRITES), MAX_WRITES)
    return min(reads, writes)


def boostable(deadline_classes: list[bool]) -> bool:
    """Whether a best-effort context of the case can be boosted: deadline work can wait for its unit,
    or another context can run on a unit where its leftovers drain."""
    return len(deadline_classes) > 1 or any(deadline_classes)


def memory_quota(quota: list[int], deadline_class: bool, boostable: bool) -> list[int]:
    """Quotas that the memory model checks. A boostable best-effort context is served at the global
    limits while boosted, and the memory cannot see the boost."""
    if boostable and not deadline_class:
        return [MAX_READS, MAX_WRITES]
    return list(quota)


def drr_quantum(drr_quantum: int, weight: int) -> int:
    """Q[c], with DRR_QUANTUM at least 256 and a weight of 0 counted as 1."""
    return max(drr_quantum, 256) * max(weight, 1)


def deficit_step(deficit: int, quantum: int, round_applied: bool, charge: int) -> int:
    """One cycle of a best-effort context's shared deficit: the round and the charge of the cycle
    are summed and clamped once to the bounds latched at the last round, 16 quanta either side."""
    return min(max(deficit + (quantum if round_applied else 0) - charge, -16 * quantum), 16 * quantum)


def refill_wait(deficit: int, quantum: int) -> int:
    """Cycles that refill rounds add to a choice that finds every candidate of a unit in debt:
    a round is applied 2 cycles after it is asked for and the next one 4 cycles later."""
    rounds = 0
    while deficit <= 0:
        deficit = deficit_step(deficit, quantum, True, 0)
        rounds += 1
    return 0 if rounds == 0 else 2 + 4 * (rounds - 1)


def blocking_term(read_quota: int, write_quota: int, latency: int, bursts: int = WARP_STRIP_BURSTS,
                  cycles: int = WARP_STRIP_CYCLES) -> int:
    """Longest wait of a deadline segment for a unit held by best-effort work, in cycles.

    The best-effort context is boosted while it blocks, so its own quotas do not change the result."""
    quota = boosted_quota(read_quota, write_quota)
    return CHOICE_CYCLES + cycles + -(-bursts // quota) * latency


# Float64 reference


def float_warp(texels, fmt, field, homography):
    """The same warp in float64 with map_coordinates; returns channels and sample positions in pixels."""
    from scipy.ndimage import map_coordinates

    height, width = texels.shape
    matrix = homography_matrix(homography)
    y, x = np.meshgrid(np.arange(height) + 0.5, np.arange(width) + 0.5, indexing="ij")
    denominator = matrix[2, 0] * x + matrix[2, 1] * y + matrix[2, 2]
    px = (matrix[0, 0] * x + matrix[0, 1] * y + matrix[0, 2]) / denominator
    py = (matrix[1, 0] * x + matrix[1, 1] * y + matrix[1, 2]) / denominator

    vx = np.zeros_like(px)
    vy = np.zeros_like(py)
    if field is not None:
        field_x, field_y = unpack_field(field)
        block = [(py - 4.0) / 8.0, (px - 4.0) / 8.0]
        vx = map_coordinates(field_x / 16.0, block, order=1, mode="nearest")
        vy = map_coordinates(field_y / 16.0, block, order=1, mode="nearest")

    sx = np.clip(px - vx - 0.5, 0.0, width - 1.0)
    sy = np.clip(py - vy - 0.5, 0.0, height - 1.0)
    source = texels.astype(np.int64)
    channels = []
    for shift, bits in CHANNELS[fmt]:
        plane = ((source >> shift) & ((1 << bits) - 1)).astype(np.float64)
        channels.append(map_coordinates(plane, [sy, sx], order=1, mode="nearest"))
    return np.stack(channels), sx, sy


def unpack_channels(pixels, fmt) -> np.ndarray:
    source = np.asarray(pixels, dtype=np.int64)
    return np.stack([(source >> shift) & ((1 << bits) - 1) for shift, bits in CHANNELS[fmt]])


# Fixed-point homography from a float matrix


def quantize_homography(matrix) -> tuple:
    """Coefficients of a float 3x3 matrix mapping (x+0.5, y+0.5, 1) of the output to the source."""
    matrix = np.asarray(matrix, dtype=np.float64)
    matrix = matrix / matrix[2, 2]
    fracs = (H_LINEAR_FRAC, H_LINEAR_FRAC, H_SHIFT_FRAC,
             H_LINEAR_FRAC, H_LINEAR_FRAC, H_SHIFT_FRAC,
             H_PERSPECTIVE_FRAC, H_PERSPECTIVE_FRAC, H_LINEAR_FRAC)
    coefficients = []
    for value, frac in zip(matrix.reshape(-1), fracs):
        code = int(round(value * (1 << frac)))
        assert -(1 << 31) <= code < (1 << 31), "coefficient out of range"
        coefficients.append(code & 0xFFFF_FFFF)
    return tuple(coefficients)


def homography_matrix(h) -> np.ndarray:
    """Float matrix that the fixed-point coefficients stand for."""
    fracs = (H_LINEAR_FRAC, H_LINEAR_FRAC, H_SHIFT_FRAC,
             H_LINEAR_FRAC, H_LINEAR_FRAC, H_SHIFT_FRAC,
             H_PERSPECTIVE_FRAC, H_PERSPECTIVE_FRAC, H_LINEAR_FRAC)
    values = [to_signed32(c) / float(1 << frac) for c, frac in zip(h, fracs)]
    return np.array(values, dtype=np.float64).reshape(3, 3)


def pose_matrix(width, height, degrees=0.0, shift=(0.0, 0.0), perspective=(0.0, 0.0), scale=1.0):
    """Rotation about the frame centre, then a shift and a small perspective term."""
    theta = np.deg2rad(degrees)
    cx = width / 2.0
    cy = height / 2.0
    cos = np.cos(theta) * scale
    sin = np.sin(theta) * scale
    centre = np.array([[1, 0, cx], [0, 1, cy], [0, 0, 1]], dtype=np.float64)
    back = np.array([[1, 0, -cx], [0, 1, -cy], [0, 0, 1]], dtype=np.float64)
    rotate = np.array([[cos, -sin, shift[0]], [sin, cos, shift[1]],
                       [perspective[0], perspective[1], 1.0]], dtype=np.float64)
    return centre @ rotate @ back


# Surfaces


def tiled_pitch(width: int) -> int:
    return -(-width // TILE) * TILE_BYTES


def field_pitch(width: int) -> int:
    return round_up(-(-width // TILE) * 4, ALIGN)


def linear_pitch(width: int) -> int:
    return round_up(width * 4, ALIGN)


def tiled_words(texels: np.ndarray, pitch: int, rng: np.random.Generator | None = None) -> np.ndarray:
    """Words of a tiled colour surface; texels of partial tiles and pitch padding are filled from rng."""
    height, width = texels.shape
    tile_rows = -(-height // TILE)
    count = tile_rows * pitch // 4
    if rng is None:
        words = np.zeros(count, dtype=np.uint32)
    else:
        words = rng.integers(0, 1 << 32, count, dtype=np.uint64).astype(np.uint32)
    y, x = np.meshgrid(np.arange(height), np.arange(width), indexing="ij")
    offset = (y // TILE) * pitch + (x // TILE) * TILE_BYTES + ((y % TILE) * TILE + x % TILE) * 4
    words[offset // 4] = texels
    return words


def field_words(field: np.ndarray, pitch: int) -> np.ndarray:
    rows, columns = field.shape
    words = np.zeros((rows, pitch // 4), dtype=np.uint32)
    words[:, :columns] = field
    return words.reshape(-1)[: ((rows - 1) * pitch + round_up(columns * 4, ALIGN)) // 4]


def pack_field(vx: np.ndarray, vy: np.ndarray, flags: np.ndarray | None = None) -> np.ndarray:
    """Field words from signed 1/16-pixel components."""
    vx = np.asarray(vx, dtype=np.int64)
    vy = np.asarray(vy, dtype=np.int64)
    assert np.all((vx >= -2048) & (vx < 2048)) and np.all((vy >= -2048) & (vy < 2048))
    words = (vx & 0xFFF) | ((vy & 0xFFF) << 12)
    if flags is not None:
        words |= (np.asarray(flags, dtype=np.int64) & 0xFF) << 24
    return words.astype(np.uint32)


def linear_as_tiled(pixels: np.ndarray, width: int, height: int) -> np.ndarray:
    """Texels that a tiled surface of width x height sees when it overlays a linear surface
    whose pitch is its row length, so that both are one run of bytes."""
    assert width % TILE == 0 and height % TILE == 0 and pixels.shape[1] % 64 == 0
    assert pixels.size == width * height, "the two surfaces must cover the same bytes"
    words = np.asarray(pixels, dtype=np.uint32).reshape(-1)
    y, x = np.meshgrid(np.arange(height), np.arange(width), indexing="ij")
    offset = (y // TILE) * (width // TILE) * 64 + (x // TILE) * 64 + (y % TILE) * TILE + x % TILE
    return words[offset]


def linear_span(width: int, height: int, pitch: int) -> int:
    """Bytes from the base of a linear surface to the end of the 256-byte block of its last pixel."""
    return (height - 1) * pitch + round_up(width * 4, ALIGN)


def linear_words(pixels: np.ndarray, pitch: int, padding: np.ndarray | int = 0) -> np.ndarray:
    height, width = pixels.shape
    words = np.empty((height, pitch // 4), dtype=np.uint32)
    words[:] = padding if np.isscalar(padding) else np.asarray(padding).reshape(height, -1)
    words[:, :width] = pixels
    return words.reshape(-1)[: linear_span(width, height, pitch) // 4]


# Descriptors


@dataclasses.dataclass
class WarpJob:
    width: int
    height: int
    fmt: int
    strip_rows: int
    src_base: int
    src_pitch: int
    field_base: int
    field_pitch: int
    out_base: int
    out_pitch: int
    zero_field: bool = False
    to_stream: bool = False
    channel: int = 0
    wait: bool = False
    wait_value: int = 0
    signal: bool = True
    irq: bool = False
    deadline: int = 0
    strip_interval: int = 0
    job_type: int = JOB_WARP

    @property
    def strips(self) -> int:
        return -(-self.height // self.strip_rows)

    def words(self) -> list[int]:
        words = [0] * DESC_WORDS
        words[0] = self.job_type | (self.wait << 4) | (self.signal << 5) | (self.irq << 6)
        words[1] = self.wait_value & 0xFFFF_FFFF
        words[2] = self.deadline & 0xFFFF_FFFF
        words[3] = (self.deadline >> 32) & 0xFFFF_FFFF
        words[4] = self.strip_interval & 0xFFFF_FFFF
        words[8] = self.width | (self.height << 16)
        words[9] = (self.fmt | (self.zero_field << 1) | (self.to_stream << 2)
                    | (self.channel << 4) | (self.strip_rows << 8))
        words[10], words[11] = self.src_base & 0xFFFF_FFFF, self.src_base >> 32
        words[12] = self.src_pitch
        words[13], words[14] = self.field_base & 0xFFFF_FFFF, self.field_base >> 32
        words[15] = self.field_pitch
        words[16], words[17] = self.out_base & 0xFFFF_FFFF, self.out_base >> 32
        words[18] = self.out_pitch
        return words


def ring_words(descriptors: list[list[int]], ring_log2: int) -> np.ndarray:
    entries = 1 << ring_log2
    assert len(descriptors) < entries, "a ring holds its size minus one descriptors"
    words = np.zeros(entries * DESC_WORDS, dtype=np.uint32)
    for index, descriptor in enumerate(descriptors):
        words[index * DESC_WORDS:(index + 1) * DESC_WORDS] = descriptor
    return words


# Memory images


class MemoryImage:
    """Sparse word memory built from dense blocks; later blocks must not overlap earlier ones."""

    def __init__(self):
        self.blocks: list[tuple[int, np.ndarray, np.ndarray | None]] = []

    def add(self, base: int, words, masks=None):
        assert base % 4 == 0
        words = np.asarray(words, dtype=np.uint32).reshape(-1)
        if masks is not None:
            masks = np.broadcast_to(np.asarray(masks, dtype=np.uint32), words.shape)
        end = base + 4 * len(words)
        for other, other_words, _ in self.blocks:
            assert end <= other or base >= other + 4 * len(other_words), f"overlap at {base:#x}"
        self.blocks.append((base, words, masks))

    def write(self, path: Path, skip_zero: bool = True):
        with open(path, "w") as stream:
            for base, all_words, all_masks in sorted(self.blocks, key=lambda block: block[0]):
                for start in range(0, len(all_words), 1 << 16):
                    words = all_words[start:start + (1 << 16)]
                    addresses = base + 4 * (start + np.arange(len(words), dtype=np.int64))
                    if all_masks is None:
                        keep = words != 0 if skip_zero else np.ones(len(words), bool)
                        lines = [f"{a:010x} {w:08x}\n"
                                 for a, w in zip(addresses[keep].tolist(), words[keep].tolist())]
                    else:
                        masks = all_masks[start:start + (1 << 16)]
                        lines = [f"{a:010x} {w:08x} {m:08x}\n" if m != 0xFFFF_FFFF else f"{a:010x} {w:08x}\n"
                                 for a, w, m in zip(addresses.tolist(), words.tolist(), masks.tolist())]
                    stream.writelines(lines)


# Register programs


class Program:
    """Command list for the top-level testbench.

    cycle follows the time of the next command while every command so far has a fixed length,
    and is None after a poll or an interrupt wait."""

    def __init__(self):
        self.lines: list[str] = []
        self.cycle: int | None = PROGRAM_START_CYCLE

    def advance(self, cycles: int | None):
        if self.cycle is not None:
            self.cycle = None if cycles is None else self.cycle + cycles

    def comment(self, text: str):
        self.lines.append(f"# {text}")

    def write(self, address: int, data: int):
        self.lines.append(f"write {address:x} {data & 0xFFFF_FFFF:x}")
        self.advance(APB_CYCLES)

    def write_strb(self, address: int, data: int, strobe: int):
        self.lines.append(f"write_strb {address:x} {data & 0xFFFF_FFFF:x} {strobe:x}")
        self.advance(APB_CYCLES)

    def write_err(self, address: int, data: int):
        self.lines.append(f"write_err {address:x} {data & 0xFFFF_FFFF:x}")
        self.advance(APB_CYCLES)

    def read(self, address: int, expect: int, mask: int = 0xFFFF_FFFF):
        self.lines.append(f"read {address:x} {expect & mask:x} {mask:x}")
        self.advance(APB_CYCLES)

    def read_err(self, address: int):
        self.lines.append(f"read_err {address:x}")
        self.advance(APB_CYCLES)

    def poll(self, address: int, value: int, mask: int, max_cycles: int):
        self.lines.append(f"poll {address:x} {value & mask:x} {mask:x} {max_cycles}")
        self.advance(None)

    def wait(self, cycles: int):
        self.lines.append(f"wait {cycles}")
        self.advance(cycles)

    def wait_until(self, cycle: int):
        """Idle until the given program cycle; the time must be known."""
        assert self.cycle is not None, "program time is unknown after a poll"
        if cycle > self.cycle:
            self.wait(cycle - self.cycle)

    def wait_irq(self, max_cycles: int):
        self.lines.append(f"wait_irq {max_cycles}")
        self.advance(None)

    def mem_write(self, address: int, word: int):
        self.lines.append(f"mem_write {address:x} {word:x}")

    def stray_b(self, axi_id: int):
        self.lines.append(f"stray_b {axi_id:x}")

    def miss_preset(self, ctx: int, value: int):
        self.lines.append(f"miss_preset {ctx} {value:x}")
        self.advance(1)

    def mem_mode(self, key: str, *values):
        self.lines.append("mem_mode " + " ".join([key] + [str(v) for v in values]))

    def block_reset(self, cycles: int):
        self.lines.append(f"block_reset {cycles}")
        self.advance(cycles)

    def frame(self, ctx: int):
        self.lines.append(f"frame {ctx}")

    def perf_start(self):
        self.lines.append("perf_start")

    def perf_stop(self, label: str, pixels: int, target: tuple[str, float] | None = None):
        """target is ("min_rate" or "max_rate", count a clock) or ("max_cycles", cycles)."""
        line = f"perf_stop {label} {pixels}"
        if target is not None:
            kind, value = target
            assert kind in ("min_rate", "max_rate", "max_cycles"), kind
            line += f" {kind} {value}"
        self.lines.append(line)

    def flow_window_start(self, contexts: list[int]):
        self.lines.append(f"flow_window_start {sum(1 << ctx for ctx in contexts):x}")

    def flow_window_stop(self, label: str):
        self.lines.append(f"flow_window_stop {label}")

    def switch_check(self, label: str, rows: int, percent: float):
        self.lines.append(f"switch_check {label} {rows} {percent}")

    def bytes_start(self):
        self.lines.append("bytes_start")

    def bytes_within(self, percent: int, contexts: list[int]):
        self.lines.append(f"bytes_within {percent} " + " ".join(str(ctx) for ctx in contexts))

    def bytes_share(self, percent: int, weights: dict[int, int]):
        self.lines.append(f"bytes_share {percent} " + " ".join(f"{ctx} {weight}" for ctx, weight in weights.items()))

    def bytes_report(self, label: str, contexts: list[int]):
        self.lines.append(f"bytes_report {label} " + " ".join(str(ctx) for ctx in contexts))

    def rate_start(self, ctx: int, read_streams: list[int], write_streams: list[int], rate: int, depth: int):
        read_mask = sum(1 << stream for stream in read_streams)
        write_mask = sum(1 << stream for stream in write_streams)
        self.lines.append(f"rate_start {ctx} {read_mask:x} {write_mask:x} {rate} {depth}")

    def rate_check(self, label: str):
        self.lines.append(f"rate_check {label}")

    def report(self, label: str, address: int):
        """Prints a register's value in the log without checking it."""
        self.lines.append(f"report {label} {address:x}")
        self.advance(APB_CYCLES)

    def end(self):
        self.lines.append("end")

    def text(self) -> str:
        return "\n".join(self.lines) + "\n"


def ctx_reg(ctx: int, offset: int) -> int:
    return CTX_BLOCK * (ctx + 1) + offset


@dataclasses.dataclass
class Window:
    base: int
    limit: int
    read: bool
    write: bool

    def perm(self) -> str:
        return ("r" if self.read else "") + ("w" if self.write else "")


@dataclasses.dataclass
class ContextSetup:
    ctx: int
    ring_base: int
    ring_log2: int
    fence_addr: int
    windows: list[Window]
    homography: tuple = IDENTITY
    deadline_class: bool = False
    bucket_enable: bool = False
    weight: int = 1
    read_quota: int = 16
    write_quota: int = 8
    bucket_rate: int = 0
    bucket_depth: int = 0
    event_enable: int = 0


def program_windows(program: Program, ctx: int, windows: list[Window]):
    for index in range(NUM_WINDOWS):
        window = windows[index] if index < len(windows) else Window(0, 0xFF, False, False)
        offset = CTX_WINDOW + CTX_WINDOW_STRIDE * index
        program.write(ctx_reg(ctx, offset + 0x0), window.base & 0xFFFF_FF00)
        program.write(ctx_reg(ctx, offset + 0x4),
                      ((window.base >> 32) & 0xFF) | (window.read << 16) | (window.write << 17))
        program.write(ctx_reg(ctx, offset + 0x8), window.limit & 0xFFFF_FF00)
        program.write(ctx_reg(ctx, offset + 0xC), (window.limit >> 32) & 0xFF)


def program_homography(program: Program, ctx: int, homography):
    for index, coefficient in enumerate(homography):
        program.write(ctx_reg(ctx, CTX_HOMOGRAPHY + 4 * index), coefficient)


def program_context(program: Program, setup: ContextSetup):
    """Shadow registers, a context reset that loads them into the active copy, ring and enable."""
    ctx = setup.ctx
    program.comment(f"context {ctx} set-up")
    program.write(ctx_reg(ctx, CTX_CLASS), setup.deadline_class | (setup.bucket_enable << 1))
    program.write(ctx_reg(ctx, CTX_WEIGHT), setup.weight)
    program.write(ctx_reg(ctx, CTX_QUOTA), setup.read_quota | (setup.write_quota << 16))
    program.write(ctx_reg(ctx, CTX_BUCKET_RATE), setup.bucket_rate)
    program.write(ctx_reg(ctx, CTX_BUCKET_DEPTH), setup.bucket_depth)
    program_windows(program, ctx, setup.windows)
    program_homography(program, ctx, setup.homography)

    # The ring fetch uses the active copy before any segment has started, so the
    # shadow copy is loaded by a context reset rather than by COMMIT.
    program.write(ctx_reg(ctx, CTX_CONTROL), CONTROL_RESET)
    program.read(ctx_reg(ctx, CTX_STATUS), STATE_IDLE, 0x13)

    program.write(ctx_reg(ctx, CTX_FENCE_ADDR_LO), setup.fence_addr & 0xFFFF_FFFC)
    program.write(ctx_reg(ctx, CTX_FENCE_ADDR_HI), (setup.fence_addr >> 32) & 0xFF)
    program.write(ctx_reg(ctx, CTX_EVENT_ENABLE), setup.event_enable)
    program.write(ctx_reg(ctx, CTX_RING_BASE_LO), setup.ring_base & 0xFFFF_FF00)
    program.write(ctx_reg(ctx, CTX_RING_BASE_HI), (setup.ring_base >> 32) & 0xFF)
    program.write(ctx_reg(ctx, CTX_RING_SIZE), setup.ring_log2)
    program.write(ctx_reg(ctx, CTX_CONTROL), CONTROL_ENABLE)


def program_commit(program: Program, ctx: int, enable: bool = True):
    program.write(ctx_reg(ctx, CTX_CONTROL), (CONTROL_ENABLE if enable else 0) | CONTROL_COMMIT)


def program_doorbell(program: Program, ctx: int, tail: int):
    program.write(ctx_reg(ctx, CTX_RING_TAIL), tail)


def program_wait_fence(program: Program, ctx: int, value: int, max_cycles: int):
    program.poll(ctx_reg(ctx, CTX_FENCE), value, 0xFFFF_FFFF, max_cycles)


def program_wait_idle(program: Program, max_cycles: int):
    program.poll(REG_STATUS, 1, 1, max_cycles)


def program_disable(program: Program, ctx: int, max_cycles: int):
    """Clears the context's ENABLE and waits until it is idle with no job left."""
    program.write(ctx_reg(ctx, CTX_CONTROL), 0)
    program.poll(ctx_reg(ctx, CTX_STATUS), STATE_IDLE, STATUS_JOBS | 3, max_cycles)


def warp_cycles(width: int, height: int, factor: int = 12) -> int:
    """Generous cycle budget for one warp job, for polls and the watchdog."""
    return factor * width * height // 4 + 20_000
