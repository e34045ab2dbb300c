#!/usr/bin/env python3
"""Mean endpoint error of the bit-exact flow against the float64 flow and against ground truth."""

from __future__ import annotations

import argparse
import sys
import time

import numpy as np

import asw_flow_model as flow
import asw_model as model

TARGET_FLOAT = 0.1
TARGET_TRUTH = 0.3
MAX_SHIFT = 24.0
# Blocks whose centre lies closer than this to an edge see content that the other frame lacks
MARGIN = 32
TOP_LEVEL = 3
THRESHOLD = 0


def inner_blocks(shape: tuple[int, int], width: int, height: int) -> np.ndarray:
    rows, columns = shape
    centre_y = (8 * np.arange(rows) + 4)[:, None]
    centre_x = (8 * np.arange(columns) + 4)[None, :]
    inside = (centre_x >= MARGIN) & (centre_x < width - MARGIN) & (centre_y >= MARGIN) & (centre_y < height - MARGIN)
    return np.broadcast_to(inside, shape)


def run_texture(rng: np.random.Generator, width: int, height: int, fmt: int) -> dict:
    texture = flow.random_texture(rng)
    shift = rng.uniform(-MAX_SHIFT, MAX_SHIFT, 2)
    older = flow.texture_frame(texture, width, height, fmt=fmt)
    newest = flow.texture_frame(texture, width, height, shift=shift, fmt=fmt)

    exact = flow.flow(flow.pyramid(newest, fmt), flow.pyramid(older, fmt), TOP_LEVEL, THRESHOLD)
    vx, vy = flow.output_vectors(exact.output)
    float_dx, float_dy = flow.float_flow(flow.float_pyramid(newest, fmt), flow.float_pyramid(older, fmt),
                                         TOP_LEVEL, THRESHOLD)

    # Level 0 is half resolution and the output is anchored to the newest frame
    reference_x, reference_y = -2 * float_dx, -2 * float_dy
    inside = inner_blocks(vx.shape, width, height)
    return {
        "shift": shift,
        "float": np.hypot(vx - reference_x, vy - reference_y)[inside],
        "truth": np.hypot(vx - shift[0], vy - shift[1])[inside],
        "float_truth": np.hypot(reference_x - shift[0], reference_y - shift[1])[inside],
    }


def main(argv: list[str]) -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--size", type=int, nargs="+", default=[256, 512],
                        help="full-resolution frame sizes (square)")
    parser.add_argument("--textures", type=int, default=6, help="textures per size")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)

    rng = np.random.default_rng(args.seed)
    errors = {"float": [], "truth": [], "float_truth": []}
    print(f"{'frame':>10} {'format':>8} {'shift x':>8} {'shift y':>8} {'vs float':>9} {'vs truth':>9} "
          f"{'float vs truth':>15}")
    for size in args.size:
        for index in range(args.textures):
            fmt = model.FMT_RGBA8 if index % 2 == 0 else model.FMT_RGB10A2
            started = time.time()
            result = run_texture(rng, size, size, fmt)
            for key in errors:
                errors[key].append(result[key])
            print(f"{size:>4}x{size:<5} {'rgba8' if fmt == model.FMT_RGBA8 else 'rgb10a2':>8} "
                  f"{result['shift'][0]:8.2f} {result['shift'][1]:8.2f} {result['float'].mean():9.4f} "
                  f"{result['truth'].mean():9.4f} {result['float_truth'].mean():15.4f}   "
                  f"({time.time() - started:.1f} s)")

    mean = {key: float(np.concatenate(values).mean()) for key, values in errors.items()}
    blocks = sum(len(values) for values in errors["float"])
    print(f"mean endpoint error over {blocks} blocks, full-resolution pixels:")
    failed = False
    for key, target in (("float", TARGET_FLOAT), ("truth", TARGET_TRUTH)):
        verdict = "PASS" if mean[key] <= target else "FAIL"
        failed |= verdict == "FAIL"
        print(f"FLOW_ACCURACY {key} mean={mean[key]:.4f} target<={target} {verdict}")
    print(f"float64 model against truth mean={mean['float_truth']:.4f} (no target)")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
