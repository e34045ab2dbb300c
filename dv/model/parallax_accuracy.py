#!/usr/bin/env python3
"""Parallax error of the bit-exact depth code and scatter against float64 from each block's nearest sample."""

from __future__ import annotations

import argparse
import dataclasses
import itertools
import sys
import time

import numpy as np

import asw_depth_model as depth
import asw_scatter_model as scatter

TARGET_MEAN = 1 / 16
TARGET_WORST = 1 / 4
DEPTH_RANGE = (250.0, 50_000.0)
MAX_TRANSLATION = 50.0
FOCAL_RANGE = (600.0, 1200.0)
# Samples of a block lie up to this fraction behind its nearest one
SPREAD = 0.2
EYE_CENTRE = 1080.0


@dataclasses.dataclass
class Setting:
    label: str
    fmt: int
    projection: depth.Projection
    focal: float
    translation: tuple[float, float, float]
    depth: str
    # Principal point in pixels, None for the frame centre
    centre: float | None = None


def block_depths(rng: np.random.Generator, kind: str, rows: int, columns: int) -> np.ndarray:
    low, high = DEPTH_RANGE
    if kind == "near":
        return np.full((rows, columns), low)
    if kind == "far":
        return np.full((rows, columns), high)
    return np.exp(rng.uniform(np.log(low), np.log(high), (rows, columns)))


def run(setting: Setting, rng: np.random.Generator, width: int, height: int) -> dict:
    rows, columns = -(-height // 8), -(-width // 8)
    projection = setting.projection

    # Each block's nearest depth, and its other samples up to SPREAD behind it, within the range
    nearest = block_depths(rng, setting.depth, rows, columns)
    behind = 1 + SPREAD * rng.random((rows * 8, columns * 8))
    pixels = np.minimum(np.repeat(np.repeat(nearest, 8, 0), 8, 1) * behind, DEPTH_RANGE[1])
    samples, values = depth.store(projection.fraction_of(pixels), setting.fmt)

    codes = depth.depth_codes(samples, width, height, setting.fmt, projection)

    # The float64 reference takes the true value of the same nearest sample
    grid = depth.block_grid(depth.fraction(samples, setting.fmt, projection.reversed_z), width, height)
    pick = grid.argmax(axis=2) if projection.reversed_z else grid.argmin(axis=2)
    true_values = np.take_along_axis(depth.block_grid(values, width, height), pick[..., None], 2)[..., 0]
    reference_depth = projection.depth_of(true_values)

    tx, ty, tz = setting.translation
    parallax = scatter.Parallax(tx=round(16 * tx), ty=round(16 * ty), tz=round(16 * tz),
                                focal=round(16 * setting.focal), motion=False,
                                cx=8 * width if setting.centre is None else round(16 * setting.centre),
                                cy=8 * height if setting.centre is None else round(16 * setting.centre))
    result = scatter.parallax(codes, parallax)
    reference_u, reference_v = scatter.float_parallax(reference_depth, rows, columns, parallax)

    live = ~result.saturated & ~result.near
    error = np.concatenate([np.abs(result.du / 16 - reference_u)[live], np.abs(result.dv / 16 - reference_v)[live]])
    return {"error": error, "blocks": rows * columns, "saturated": result.saturated_count,
            "near": result.near_count, "far": int(np.count_nonzero(codes == depth.CODE_FAR)),
            "depth_range": (float(reference_depth.min()), float(reference_depth.max()))}


def settings(rng: np.random.Generator, random_count: int) -> list[Setting]:
    out = []
    formats = {"d16": depth.D16, "d32f": depth.D32F}
    every = list(itertools.product(formats.items(), depth.projections()))

    # Corners of the envelope, with the translation signs that add and that cancel
    signs = [(1, 1, 1), (-1, -1, -1), (1, -1, -1), (-1, 1, 1)]
    # The principal point of a full eye beyond the frame's far corner puts the blocks 568 to
    # 1080 pixels from it, as at the edge of a 2160x2160 eye
    for (name, fmt), projection in every:
        for focal, kind, sign, centre in itertools.product(FOCAL_RANGE, ("near", "far"), signs, (None, EYE_CENTRE)):
            translation = tuple(MAX_TRANSLATION * value for value in sign)
            where = "centre" if centre is None else "edge"
            out.append(Setting(f"corner {name} {projection.name} f={focal:.0f} Z={kind} t={sign} {where}", fmt,
                               projection, focal, translation, kind, centre))

    # Random points inside it
    for index in range(random_count):
        (name, fmt), projection = every[index % len(every)]
        focal = float(rng.uniform(*FOCAL_RANGE))
        translation = tuple(float(value) for value in rng.uniform(-MAX_TRANSLATION, MAX_TRANSLATION, 3))
        out.append(Setting(f"random {name} {projection.name} f={focal:.0f}", fmt, projection, focal, translation,
                           "random"))
    return out


def main(argv: list[str]) -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--size", type=int, default=512, help="frame width and height in pixels")
    parser.add_argument("--random", type=int, default=16, help="random settings inside the envelope")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)

    rng = np.random.default_rng(args.seed)
    errors = []
    failed = False
    started = time.time()
    print(f"{'setting':<70} {'blocks':>7} {'satur.':>7} {'mean px':>8} {'worst px':>9}")
    for setting in settings(rng, args.random):
        result = run(setting, rng, args.size, args.size)
        error = result["error"]
        low, high = result["depth_range"]
        if result["near"] or result["far"] or low < DEPTH_RANGE[0] * 0.99 or high > DEPTH_RANGE[1] * 1.01:
            print(f"{setting.label}: a block left the envelope (near {result['near']}, far {result['far']}, "
                  f"depths {low:.1f} to {high:.1f} mm)")
            failed = True
        if error.size == 0:
            print(f"{setting.label:<70} {result['blocks']:>7} {result['saturated']:>7} {'every block saturated':>18}")
            continue
        verdict = "" if error.mean() <= TARGET_MEAN and error.max() <= TARGET_WORST else "  MISS"
        failed |= bool(verdict)
        errors.append(error)
        print(f"{setting.label:<70} {result['blocks']:>7} {result['saturated']:>7} {error.mean():8.4f} "
              f"{error.max():9.4f}{verdict}")

    if not errors:
        print("PARALLAX_ACCURACY no block without saturation, so no figure FAIL")
        return 1
    error = np.concatenate(errors)
    if not np.all(np.isfinite(error)):
        print("PARALLAX_ACCURACY an error that is not finite FAIL")
        return 1
    print(f"{error.size} components of blocks without saturation, {time.time() - started:.0f} s")
    for key, value, target in (("mean", error.mean(), TARGET_MEAN), ("worst", error.max(), TARGET_WORST)):
        verdict = "PASS" if value <= target and not failed else "FAIL"
        print(f"PARALLAX_ACCURACY {key}={value:.4f} target<={target:.4f} {verdict}")
    return 1 if failed or error.mean() > TARGET_MEAN or error.max() > TARGET_WORST else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
