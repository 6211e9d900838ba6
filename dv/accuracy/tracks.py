#!/usr/bin/env python3
# ============================================================================
# tracks.py : electron-like and pion-like roads with noise
# ============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import lul_fixed  # noqa: E402

REPO = os.path.abspath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
LAYERS = lul_fixed.LAYERS
STRAWS = 256

# ============================================================================
# Distributions
# ============================================================================

EFFICIENCY       = 0.90   # track hit on a crossed layer
FULL_LENGTH      = 0.75   # track crosses all 32 layers
SHORTEST         = 12     # last layer of a short track, lowest
NOISE            = 0.04   # noise hit on a layer without a track hit
HT_PION          = 0.04
HT_ELECTRON      = 0.20
TOT_PION         = (10.0, 22.0)   # offset and chord slope
TOT_ELECTRON     = (13.0, 24.0)
TOT_SIGMA        = 7.0


def road_straws(road, layer):
    """First and last straw that match the road at a layer, empty when first > last."""
    center = road[0] * 16 + road[1] * layer
    first = max(0, -((-(center - road[2] * 16)) // 16))
    last = min(STRAWS - 1, (center + road[2] * 16) // 16)
    return first, last


def matches(road, layer, straw):
    first, last = road_straws(road, layer)
    return first <= straw <= last


def event(rng, road, electron):
    """Hits of one crossing, a list of 32 entries of (straw, drift, tot, ht) or None."""
    hits = [None] * LAYERS
    last_layer = LAYERS - 1 if rng.random() < FULL_LENGTH else int(rng.integers(SHORTEST, LAYERS - 1))
    offset, slope = TOT_ELECTRON if electron else TOT_PION

    for layer in range(LAYERS):
        first, last = road_straws(road, layer)
        width = max(0, last - first + 1)
        if layer <= last_layer and width and rng.random() < EFFICIENCY:
            drift = int(rng.integers(0, 32))
            chord = np.sqrt(1.0 - ((drift + 0.5) / 32.0) ** 2)
            tot = int(np.clip(np.rint(offset + slope * chord + rng.normal(0.0, TOT_SIGMA)), 0, 63))
            ht = int(rng.random() < (HT_ELECTRON if electron else HT_PION))
            hits[layer] = (first + int(rng.integers(0, width)), drift, tot, ht)
        elif width < STRAWS and rng.random() < NOISE:
            straw = int(rng.integers(0, STRAWS - width))
            if width and straw >= first:
                straw += width
            hits[layer] = (straw, int(rng.integers(0, 32)), int(rng.integers(0, 64)),
                           int(rng.random() < HT_PION))
    return hits


def roads(rng, count, road=(100, 0, 0)):
    """Kinds and matched layer arrays of count roads, each from one event."""
    electron = rng.random(count) < 0.5
    present = np.zeros((count, LAYERS), dtype=bool)
    drift = np.zeros((count, LAYERS), dtype=np.int64)
    tot = np.zeros((count, LAYERS), dtype=np.int64)
    ht = np.zeros((count, LAYERS), dtype=np.int64)

    # an event without a matched layer is drawn again
    for index in range(count):
        while not present[index].any():
            hits = event(rng, road, bool(electron[index]))
            for layer, hit in enumerate(hits):
                if hit is not None and matches(road, layer, hit[0]):
                    present[index, layer] = True
                    _, drift[index, layer], tot[index, layer], ht[index, layer] = hit
    return electron, present, drift, tot, ht


# ============================================================================
# Roads files
# ============================================================================


def main():
    parser = argparse.ArgumentParser(description="Write a roads file and its kinds file.")
    parser.add_argument("--count", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=2024)
    parser.add_argument("--out", default=os.path.join(REPO, "build", "model"))
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    electron, present, drift, tot, ht = roads(rng, args.count)

    os.makedirs(args.out, exist_ok=True)
    roads_path = os.path.join(args.out, "roads.txt")
    kinds_path = os.path.join(args.out, "kinds.txt")
    lul_fixed.write_roads(roads_path, present, drift, tot, ht)
    with open(kinds_path, "w") as handle:
        handle.writelines("e\n" if kind else "p\n" for kind in electron)
    print(f"{args.count} roads ({int(electron.sum())} e, {int((~electron).sum())} p) "
          f"in {roads_path} and {kinds_path}")


if __name__ == "__main__":
    main()
