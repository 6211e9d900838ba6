#!/usr/bin/env python3
# ============================================================================
# check_model.py : lul_model_pkg scores against lul_fixed.py
# ============================================================================

import argparse
import os
import sys

import numpy as np

REPO = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
sys.path.insert(0, os.path.join(REPO, "dv", "accuracy"))
import lul_fixed  # noqa: E402

SEED  = 31
ROADS = 4000

# ============================================================================
# Inputs
# ============================================================================


def weight_sets(rng):
    """Parameter images that reach the clips, the rounding ties and the trained range."""
    sets = []
    trained = os.path.join(REPO, "dv", "tests", "cases", "weights.hex")
    if os.path.exists(trained):
        sets.append(lul_fixed.read_image(trained))

    # full byte range, gates mostly clipped
    sets.append(rng.integers(0, 256, lul_fixed.IMAGE_BYTES).astype(np.uint8))

    # small and moderate weights, mostly linear
    for limit in (8, 24, 64):
        sets.append((rng.integers(-limit, limit, lul_fixed.IMAGE_BYTES) & 0xFF).astype(np.uint8))

    # no recurrent weights, so gate values are coarse and rounding ties are common
    coarse = rng.integers(-32, 32, lul_fixed.IMAGE_BYTES)
    rows = coarse[:448].reshape(8, 56)
    rows[:, 16:48] = 0
    rows[:, 48:52] = rng.integers(-4, 4, (8, 4)) * 8
    sets.append((coarse & 0xFF).astype(np.uint8))

    # -128 in every weight, biases near the top so that some gates stay linear
    minimum = np.full(lul_fixed.IMAGE_BYTES, -128, dtype=np.int64)
    rows = minimum[:448].reshape(8, 56)
    rows[:, 48:52] = 127 - (3 * np.arange(8)[:, None] + np.arange(4)[None, :])
    rows[2, 49] = rows[5, 48] = rows[7, 51] = -128
    minimum[456] = 0
    sets.append((minimum & 0xFF).astype(np.uint8))

    # -128 on a rotating sixth of the lanes (4k + q) of each row, moderate values beside
    rotating = rng.integers(-30, 31, lul_fixed.IMAGE_BYTES)
    rows = rotating[:448].reshape(8, 56)
    for unit in range(8):
        lanes = np.arange(unit, 48, 8)
        rows[unit, 4 * (lanes // 4) + lanes % 4] = -128
    rotating[448:456:3] = -128
    rows[4, 50] = -128
    sets.append((rotating & 0xFF).astype(np.uint8))
    return sets


def random_roads(rng, count):
    density = rng.uniform(0.03, 1.0, (count, 1))
    present = rng.random((count, lul_fixed.LAYERS)) < density
    present[~present.any(axis=1), rng.integers(0, lul_fixed.LAYERS)] = True
    drift = rng.integers(0, 32, present.shape)
    tot = rng.integers(0, 64, present.shape)
    ht = (rng.random(present.shape) < rng.uniform(0.0, 1.0, (count, 1))).astype(np.int64)

    # extremes
    present[0], drift[0], tot[0], ht[0] = True, 31, 63, 1
    present[1], drift[1], tot[1], ht[1] = True, 0, 0, 0
    present[2] = False
    present[2, 31] = True
    return present, drift, tot, ht


def write(directory):
    rng = np.random.default_rng(SEED)
    os.makedirs(directory, exist_ok=True)
    sets = weight_sets(rng)
    for index, image in enumerate(sets):
        lul_fixed.write_image(os.path.join(directory, f"weights_{index}.hex"), image)
        with open(os.path.join(directory, f"threshold_{index}.txt"), "w") as handle:
            handle.write(f"{int(rng.integers(0, 256))}\n")
    lul_fixed.write_roads(os.path.join(directory, "roads.txt"), *random_roads(rng, ROADS))
    print(f"{len(sets)} parameter sets and {ROADS} roads in {directory}")
    print(f"run tb_model with +dir={directory} +sets={len(sets)}")
    return 0


# ============================================================================
# Comparison
# ============================================================================


def check(directory):
    roads = lul_fixed.read_roads(os.path.join(directory, "roads.txt"))
    count = roads[0].shape[0]
    index = 0
    failures = 0
    while os.path.exists(os.path.join(directory, f"weights_{index}.hex")):
        image = lul_fixed.read_image(os.path.join(directory, f"weights_{index}.hex"))
        with open(os.path.join(directory, f"threshold_{index}.txt")) as handle:
            threshold = int(handle.read())
        expected, decisions = lul_fixed.score(image, *roads, threshold)

        path = os.path.join(directory, f"scores_{index}.txt")
        if not os.path.exists(path):
            print(f"set {index}: {path} is missing")
            return 1
        lines = [line.split() for line in open(path) if line.strip()]
        rows = np.array(lines, dtype=np.int64).reshape(-1, 3)
        wrong = 0
        if rows.shape[0] != count or np.any(rows[:, 0] != np.arange(count)):
            print(f"set {index}: {rows.shape[0]} scores for {count} roads")
            wrong = count
        else:
            for road in np.nonzero((rows[:, 1] != expected) | (rows[:, 2] != decisions))[0]:
                if wrong < 20:
                    print(f"set {index} road {road}: model {rows[road, 1]} {rows[road, 2]}, "
                          f"lul_fixed {expected[road]} {decisions[road]}")
                wrong += 1
        spread = f"scores {expected.min()} to {expected.max()}, {len(np.unique(expected))} values"
        print(f"set {index}: {count - wrong} of {count} agree ({spread})")
        failures += wrong
        index += 1

    if index == 0:
        print(f"no parameter sets in {directory}")
        return 1
    print(f"{index * count - failures} passed, {failures} failed")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description="Cross-check the SV model against lul_fixed.py.")
    parser.add_argument("action", choices=("write", "check"))
    parser.add_argument("directory", nargs="?", default=os.path.join(REPO, "build", "model", "check"))
    args = parser.parse_args()
    return write(args.directory) if args.action == "write" else check(args.directory)


if __name__ == "__main__":
    sys.exit(main())
