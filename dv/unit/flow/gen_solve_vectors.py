#!/usr/bin/env python3
"""Solver test vectors from the flow model's one-block step, for tb_asw_flow_solve."""
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "..", "model"))
import asw_flow_model as flow  # noqa: E402

SEED = 9
COUNT = 4000


def window(rng, kind):
    """Gradients and temporal differences of one 5x5 window."""
    spread = 3 if kind == "flat" else int(rng.choice([255, rng.integers(1, 256)]))
    ix = rng.integers(-spread, spread + 1, 25)
    iy = rng.integers(-spread, spread + 1, 25)
    it = rng.integers(-1020, 256, 25)
    if kind in ("rank_one", "near_singular"):
        iy = np.clip(ix * int(rng.integers(-4, 5)) // int(rng.integers(1, 5)), -255, 255)
        if kind == "near_singular":
            iy[12] = np.clip(iy[12] + int(rng.integers(-2, 3)), -255, 255)
    if kind == "extreme":
        ix = rng.choice([-255, 255], 25)
        iy = rng.choice([-255, 255], 25)
        it = rng.choice([-1020, 255], 25)
    return ix, iy, it


def vector(rng):
    choice = rng.integers(0, 4)
    if choice == 0:
        return int(rng.choice([flow.VECTOR_MIN, flow.VECTOR_MAX]))
    if choice == 1:
        return int(rng.integers(1900, 2048)) * int(rng.choice([-1, 1]))
    return int(rng.integers(flow.VECTOR_MIN, flow.VECTOR_MAX + 1))


def main():
    out = sys.argv[1]
    os.makedirs(out, exist_ok=True)
    rng = np.random.default_rng(SEED)
    kinds = ["textured", "rank_one", "near_singular", "flat", "extreme"]
    with open(os.path.join(out, "vectors.txt"), "w") as handle:
        for number in range(COUNT):
            kind = kinds[number % len(kinds)]
            ix, iy, it = window(rng, kind)
            gxx, gxy, gyy = int(ix @ ix), int(ix @ iy), int(iy @ iy)
            bx, by = int(ix @ it), int(iy @ it)
            d = (vector(rng), vector(rng))
            threshold = int(rng.choice([0, rng.integers(0, 17), rng.integers(0, 65536)]))
            result = flow.solve_block(gxx, gxy, gyy, bx, by, d, threshold)
            confidence = max(result["confidence"], 0)
            handle.write(f"{gxx} {gxy} {gyy} {bx} {by} {d[0]} {d[1]} {threshold} "
                         f"{result['d'][0]} {result['d'][1]} {confidence} {int(result['singular'])}\n")


if __name__ == "__main__":
    main()
