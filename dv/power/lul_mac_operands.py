#!/usr/bin/env python3
# ============================================================================
# lul_mac_operands.py : lane inputs of generated roads for the MAC power run
# ============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "accuracy"))
import lul_fixed  # noqa: E402
import tracks  # noqa: E402

ACT_MASK = (1 << 10) - 1


def bundles(image, present, drift, tot, ht):
    """Per road, x and h of every step, then the final h for the head."""
    params = lul_fixed.unpack(image)
    by_input = params["weights"].transpose(1, 0, 2).reshape(12, 32)
    bias = params["bias"].reshape(32) << 9
    roads = []
    for road in range(present.shape[0]):
        h = np.zeros(8, dtype=np.int64)
        c = np.zeros(8, dtype=np.int64)
        steps = []
        for layer in np.nonzero(present[road])[0]:
            x = np.array([drift[road, layer] << 4, tot[road, layer] << 3, ht[road, layer] << 8,
                          layer << 4], dtype=np.int64)
            steps.append((False, x, h.copy()))
            z = (np.concatenate([x, h]) @ by_input + bias).reshape(8, 4)
            gate_i = np.clip(z[:, 0] + 32768, 0, 65536)
            gate_f = np.clip(z[:, 1] + 32768, 0, 65536)
            gate_g = np.clip(z[:, 2], -16384, 16384)
            gate_o = np.clip(z[:, 3] + 32768, 0, 65536)
            c = np.clip(lul_fixed.rhe(gate_f * c * 16 + gate_i * gate_g, 20), -2048, 2047)
            h = np.clip(lul_fixed.rhe(gate_o * np.clip(c, -1024, 1024), 17), -512, 511)
        steps.append((True, np.zeros(4, dtype=np.int64), h.copy()))
        roads.append(steps)
    return roads


def interleave(roads):
    """Two slots take steps in turn, and a slot takes the next road after its head."""
    waiting = list(range(len(roads)))
    slots = {slot: [waiting.pop(0), 0] for slot in range(min(2, len(roads)))}
    order = []
    while slots:
        for slot in sorted(slots):
            road, step = slots[slot]
            order.append((slot, roads[road][step]))
            if step + 1 < len(roads[road]):
                slots[slot][1] += 1
            elif waiting:
                slots[slot] = [waiting.pop(0), 0]
            else:
                del slots[slot]
    return order


def main():
    parser = argparse.ArgumentParser(description="Write the lane inputs of generated roads.")
    parser.add_argument("--weights", required=True)
    parser.add_argument("--roads", type=int, default=8)
    parser.add_argument("--seed", type=int, default=2024)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    image = lul_fixed.read_image(args.weights)
    rng = np.random.default_rng(args.seed)
    _, present, drift, tot, ht = tracks.roads(rng, args.roads)
    order = interleave(bundles(image, present, drift, tot, ht))
    with open(args.out, "w") as handle:
        for slot, (head, x, h) in order:
            values = [int(v) & ACT_MASK for v in list(x) + list(h)]
            handle.write(f"{slot} {int(head)} " + " ".join(f"{v:03x}" for v in values) + "\n")
    print(f"{len(order)} bundles of {args.roads} roads in {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
