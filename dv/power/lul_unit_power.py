#!/usr/bin/env python3
# ============================================================================
# lul_unit_power.py : energy per issue of the lanes and trees of a MAC array
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from power import fail, read_json  # noqa: E402

LANES = 48
TREES = 4


def main():
    parser = argparse.ArgumentParser(description="Lane and tree energy of a MAC array run.")
    parser.add_argument("--dir", required=True, type=Path)
    args = parser.parse_args()

    log = (args.dir / "gate.log").read_text() if (args.dir / "gate.log").is_file() else ""
    window = re.search(r"^POWER window of ([\d.]+) ns, (\d+) cycles, (\d+) issues$", log, re.M)
    if not window or int(window.group(3)) == 0:
        fail(f"{args.dir / 'gate.log'}: no window")
    seconds, cycles, issues = float(window.group(1)) * 1e-9, int(window.group(2)), \
        int(window.group(3))
    top = read_json(args.dir / "run.top.json")
    flops = read_json(args.dir / "run.flops.json")

    def instance(name):
        if name not in top:
            fail(f"run.top.json: no instance {name}")
        return top[name]["total"]

    def registers(pattern):
        total = sum(entry["total"] for name, entry in flops.items() if re.match(pattern, name))
        if total == 0:
            fail(f"run.flops.json: no register matches {pattern}")
        return total

    # A lane is its Booth rows and weight register. A tree is the carry-save tree of its lane
    # group, the register of that tree's two words and the adder after it.
    lane_rows = [instance(f"g_lane[{lane}].u_rows") for lane in range(LANES)]
    lane_weights = [registers(rf"lane_weight_q\[{lane}\]\[") for lane in range(LANES)]
    tree_csa = [instance(f"g_group[{tree}].u_csa") for tree in range(TREES)]
    tree_pairs = [registers(rf"csa_pair_q\[{tree}\]\[") for tree in range(TREES)]
    tree_sums = [instance(f"g_tree[{tree}].u_sum") for tree in range(TREES)]
    lanes = [r + w for r, w in zip(lane_rows, lane_weights)]
    trees = [c + p + s for c, p, s in zip(tree_csa, tree_pairs, tree_sums)]
    total = sum(entry["total"] for entry in top.values())

    def energy(power):
        return power * seconds / issues * 1e12

    out = [f"MAC array run: {cycles} cycles, {issues} issues, typical corner", "",
           f"{'per issue, pJ':<36} {'first':>8} {'mean':>8}"]
    rows = [("lane Booth rows", lane_rows), ("lane weight register", lane_weights),
            ("lane", lanes), ("tree carry-save adders", tree_csa),
            ("tree carry-save register", tree_pairs), ("tree final adder", tree_sums),
            ("tree", trees)]
    for label, values in rows:
        out.append(f"{label:<36} {energy(values[0]):8.3f} {energy(sum(values) / len(values)):8.3f}")
    out.append(f"{'48 lanes and 4 trees':<36} {'':>8} {energy(sum(lanes) + sum(trees)):8.3f}")
    out.append(f"{'whole unit':<36} {'':>8} {energy(total):8.3f}")
    text = "\n".join(out) + "\n"
    (args.dir / "summary.txt").write_text(text)
    print(text, end="")
    return 0


if __name__ == "__main__":
    sys.exit(main())
