"""Bit-exact model of the depth unit: depth samples, the nearest sample of each block and its code."""

from __future__ import annotations

import dataclasses

import numpy as np

import asw_model as model

D16 = 0
D32F = 1
FORMAT_NAMES = {"d16": D16, "d32f": D32F}
SAMPLE_BYTES = {D16: 2, D32F: 4}
TILE_BYTES = {D16: 128, D32F: 256}
FRACTION_BITS = 24
FULL_SCALE = 1 << FRACTION_BITS
CODE_FAR = 0xFFFF
CODE_MAX = 0xFFFE
EXP_BITS = 5
MANT_BITS = 11
FLOAT_ONE = 0x3F80_0000
FLOAT_EXP_MASK = 0x7F80_0000
FLOAT_SIGN = 0x8000_0000


# Samples


def d16_fraction(samples) -> np.ndarray:
    """D16 samples as 2^-24 fractions of full scale."""
    x = np.asarray(samples, dtype=np.int64) & 0xFFFF
    return (x << 8) + (x >> 8)


def d32f_clean(bits, reversed_z: bool) -> np.ndarray:
    """D32F bit patterns after the cleaning table, in its order."""
    bits = np.asarray(bits, dtype=np.int64) & 0xFFFF_FFFF
    far = 0 if reversed_z else FLOAT_ONE
    exponent = bits & FLOAT_EXP_MASK
    out = np.where(bits >= FLOAT_SIGN, 0, bits)
    out = np.where(exponent == 0, 0, out)
    out = np.where(out > FLOAT_ONE, FLOAT_ONE, out)
    return np.where(exponent == FLOAT_EXP_MASK, far, out)


def d32f_fraction(clean_bits) -> np.ndarray:
    """Cleaned D32F bit patterns (+0.0 to 1.0) as 2^-24 fractions, rounded half up."""
    bits = np.asarray(clean_bits, dtype=np.int64)
    exponent = (bits >> 23) & 0xFF
    mantissa = (bits & 0x7F_FFFF) | (1 << 23)
    shift = 126 - exponent
    shifted = (mantissa + (1 << np.clip(shift - 1, 0, 62))) >> np.clip(shift, 0, 62)
    d = np.where(shift == 0, mantissa, np.where(shift > 24, 0, shifted))
    d = np.where(bits == FLOAT_ONE, FULL_SCALE, d)
    return np.where(bits == 0, 0, d)


def fraction(samples, fmt: int, reversed_z: bool) -> np.ndarray:
    if fmt == D16:
        return d16_fraction(samples)
    return d32f_fraction(d32f_clean(samples, reversed_z))


def far_fraction(fmt: int, reversed_z: bool) -> int:
    """The 2^-24 fraction of a sample at the far value of the direction."""
    if reversed_z:
        return 0
    return int(d16_fraction(0xFFFF)) if fmt == D16 else FULL_SCALE


# Reduction


def block_grid(values: np.ndarray, width: int, height: int) -> np.ndarray:
    """Samples of a height x width frame as blocks x 64, padded by edge replication."""
    rows, columns = -(-height // 8), -(-width // 8)
    padded = np.pad(values[:height, :width], ((0, rows * 8 - height), (0, columns * 8 - width)), mode="edge")
    return padded.reshape(rows, 8, columns, 8).transpose(0, 2, 1, 3).reshape(rows, columns, 64)


def nearest_fraction(samples: np.ndarray, fmt: int, reversed_z: bool, width: int, height: int) -> np.ndarray:
    """Nearest cleaned sample of each block, as a 2^-24 fraction; samples outside the frame are ignored."""
    grid = block_grid(fraction(samples, fmt, reversed_z), width, height)
    return grid.max(axis=2) if reversed_z else grid.min(axis=2)


# Code


def code_value(code) -> np.ndarray:
    """Millimetres of block depth codes; the far code gives infinity."""
    code = np.asarray(code, dtype=np.int64)
    exponent = code >> MANT_BITS
    mantissa = code & ((1 << MANT_BITS) - 1)
    value = np.where(exponent == 0, mantissa * 2.0 ** -15,
                     (2048 + mantissa) * np.exp2(exponent.astype(np.float64) - 16))
    return np.where(code == CODE_FAR, np.inf, value)


# Conversion of the nearest sample


def leading_one(values) -> np.ndarray:
    """Index of the leading one of positive integers below 2^62 (0 for 0)."""
    values = np.asarray(values, dtype=np.int64)
    index = np.zeros(values.shape, dtype=np.int64)
    for bit in range(1, 62):
        index += values >= (1 << bit)
    return index


def normalize(values, bits: int):
    """Leading-one index k and the truncated mantissa with its leading one at bit bits-1."""
    values = np.asarray(values, dtype=np.int64)
    k = leading_one(values)
    shift = k - (bits - 1)
    mantissa = np.where(shift >= 0, values >> np.maximum(shift, 0), values << np.maximum(-shift, 0))
    return k, mantissa


def reciprocal_mantissa(n):
    """kN, and MR and kR of the reciprocal of the 24-bit mantissa of n, as in the depth conversion."""
    k, mantissa = normalize(n, 24)
    r = model.reciprocal(mantissa)
    full = r == 1 << 24
    return k, np.where(full, 1 << 15, r >> 8), np.where(full, 24, 23)


def round_shift(value, shift):
    """(value + 2^(shift-1)) >> shift for shifts of 1 to 62."""
    value = np.asarray(value, dtype=np.int64)
    shift = np.clip(shift, 1, 62)
    return (value + (np.int64(1) << (shift - 1))) >> shift


def convert(nearest, fmt: int, reversed_z: bool, a: int, b: int, negative: bool) -> np.ndarray:
    """Block depth codes of the nearest fractions for Z = A / (B + s*d)."""
    d = np.asarray(nearest, dtype=np.int64)
    n = b - d if negative else b + d
    far = (d == far_fraction(fmt, reversed_z)) | (n <= 0)
    if a == 0:
        return np.where(far, CODE_FAR, 0).astype(np.int64)

    k_a, m_a = normalize(a, 16)
    k_n, m_r, k_r = reciprocal_mantissa(np.where(far, 1, n))
    product = m_a * m_r
    j = np.where(product >= 1 << 31, 31, 30)
    exponent = j + k_a + k_r - k_n - 33

    # Normal codes, with the carry of the rounding into the exponent
    t = round_shift(product, j - 11)
    carry = t == 4096
    exponent_normal = np.where(carry, exponent + 1, exponent)
    t = np.where(carry, 2048, t)
    normal = np.minimum(exponent_normal * 2048 + t - 2048, CODE_MAX)
    normal = np.where(exponent_normal >= 32, CODE_MAX, normal)

    # Below 1/16 mm the rounded product is the code itself
    g = j - exponent - 10
    small = np.where(g > 40, 0, round_shift(product, g))
    code = np.where(exponent >= 1, normal, small)
    return np.where(far, CODE_FAR, code).astype(np.int64)


def depth_codes(samples: np.ndarray, width: int, height: int, fmt: int, projection: "Projection") -> np.ndarray:
    """Block depth codes of a depth surface's samples."""
    nearest = nearest_fraction(samples, fmt, projection.reversed_z, width, height)
    return convert(nearest, fmt, projection.reversed_z, projection.a, projection.b, projection.negative)


# Float64 reference


def float_depth(nearest, fmt: int, reversed_z: bool, a: int, b: int, negative: bool) -> np.ndarray:
    """Millimetres of the nearest fractions in float64; far blocks give infinity."""
    d = np.asarray(nearest, dtype=np.float64)
    q = b - d if negative else b + d
    far = (np.asarray(nearest) == far_fraction(fmt, reversed_z)) | (q <= 0)
    with np.errstate(divide="ignore"):
        z = (a / 256.0) / (np.where(far, 1.0, q) / FULL_SCALE)
    return np.where(far, np.inf, z)


# Projections and samples


@dataclasses.dataclass
class Projection:
    """Descriptor words A, B and s of one way of storing depth, and its float64 inverse."""
    name: str
    reversed_z: bool
    a: int
    b: int
    negative: bool

    def fraction_of(self, z: np.ndarray) -> np.ndarray:
        """Float64 sample value that stores the depth z (mm)."""
        value = (self.a / 256.0) / z - self.b / FULL_SCALE
        return -value if self.negative else value

    def depth_of(self, value: np.ndarray) -> np.ndarray:
        """Float64 depth (mm) of true sample values."""
        n = self.b / FULL_SCALE + (-value if self.negative else value)
        with np.errstate(divide="ignore"):
            return np.where(n > 0, (self.a / 256.0) / np.where(n > 0, n, 1.0), np.inf)


def projections(near: float = 100.0, far: float = 60_000.0) -> list[Projection]:
    """Reversed and forward depth, each with an infinite far plane and with a far plane at far mm."""
    ratio = far / (far - near)
    return [
        Projection("reversed, infinite far", True, round(256 * near), 0, False),
        Projection("reversed, far plane", True, round(256 * near * ratio), round(FULL_SCALE * near / (far - near)),
                   False),
        Projection("forward, far plane", False, round(256 * near * ratio), round(FULL_SCALE * ratio), True),
        Projection("forward, infinite far", False, round(256 * near), FULL_SCALE, True),
    ]


def store(value: np.ndarray, fmt: int):
    """Samples of float64 values, and the true values they hold."""
    value = np.clip(value, 0.0, 1.0)
    if fmt == D16:
        samples = np.round(value * 65535).astype(np.int64)
        return samples, samples / 65535.0
    stored = value.astype(np.float32)
    return stored.view(np.uint32).astype(np.int64), stored.astype(np.float64)


# Memory images


def surface_pitch(width: int, fmt: int, pad: int = 0) -> int:
    return model.round_up(-(-width // 8) * TILE_BYTES[fmt], model.ALIGN) + pad


def surface_words(samples: np.ndarray, fmt: int, pitch: int) -> np.ndarray:
    """Words of a tiled depth surface; samples is tile rows*8 x tile columns*8 (pad included)."""
    rows, columns = samples.shape[0] // 8, samples.shape[1] // 8
    tiles = samples.reshape(rows, 8, columns, 8).transpose(0, 2, 1, 3).reshape(rows, columns * 64)
    if fmt == D16:
        halves = tiles.astype(np.uint32) & 0xFFFF
        words = halves[:, 0::2] | (halves[:, 1::2] << 16)
    else:
        words = tiles.astype(np.uint32)
    out = np.zeros((rows, pitch // 4), dtype=np.uint32)
    out[:, :words.shape[1]] = words
    used = model.round_up(columns * TILE_BYTES[fmt], model.ALIGN) // 4
    return out.reshape(-1)[: (rows - 1) * pitch // 4 + used]


def code_pitch(width: int, pad: int = 0) -> int:
    return model.round_up(2 * -(-width // 8), model.ALIGN) + pad


def code_words(codes: np.ndarray, pitch: int, canary: np.ndarray):
    """Expected words and bit masks of a block depth surface over its canary image."""
    rows, columns = codes.shape
    halves = np.zeros((rows, pitch // 2), dtype=np.uint32)
    halves[:, :columns] = codes
    keep = np.zeros((rows, pitch // 2), dtype=np.uint32)
    keep[:, :columns] = 0xFFFF
    words = (halves[:, 0::2] | (halves[:, 1::2] << 16)).reshape(-1)[:len(canary)]
    masks = (keep[:, 0::2] | (keep[:, 1::2] << 16)).reshape(-1)[:len(canary)]
    # Bytes outside the blocks keep the canary, and are checked as such
    words = np.where(masks == 0xFFFF_FFFF, words, (words & masks) | (canary & ~masks))
    return words.astype(np.uint32)


def code_span(width: int, height: int, pitch: int) -> int:
    return (-(-height // 8) - 1) * pitch + model.round_up(2 * -(-width // 8), model.ALIGN)
