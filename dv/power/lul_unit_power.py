#!/usr/bin/env python3
# ============================================================================
# lul_unit_power.py : energy per product of the lanes and trees of a MAC array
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

    def energy(power):
        return power * seconds / issues

    lanes = []
    for lane in range(LANES):
        multiplier = top.get(f"g_lane[{lane}].u_multiplier")
        if multiplier is None:
            fail(f"run.top.json: no multiplier of lane {lane}")
        registers = sum(entry["total"] for name, entry in flops.items()
                        if re.match(rf"(lane_weight_q|product_q(_\w+)?)\[{lane}\]\[", name))
        if registers == 0:
            fail(f"run.flops.json: no register of lane {lane}")
        lanes.append((multiplier["total"], registers))
    trees = []
    for tree in range(TREES):
        adder = top.get(f"g_tree[{tree}].u_sum")
        if adder is None:
            fail(f"run.top.json: no adder tree {tree}")
        trees.append(adder["total"])
    total = sum(entry["total"] for entry in top.values())

    out = [f"MAC array run: {cycles} cycles, {issues} issues, typical corner", "",
           f"{'per issue, pJ':<34} {'lane 0':>8} {'mean':>8}"]
    rows = [("lane multiplier", [m for m, _ in lanes]),
            ("lane registers (weight, product)", [r for _, r in lanes]),
            ("lane, both", [m + r for m, r in lanes]),
            ("adder tree", trees)]
    for label, values in rows:
        out.append(f"{label:<34} {energy(values[0]) * 1e12:8.3f} "
                   f"{energy(sum(values) / len(values)) * 1e12:8.3f}")
    out.append(f"{'whole unit':<34} {'':>8} {energy(total) * 1e12:8.3f}")
    out.append(f"{'48 lanes and 4 trees':<34} {'':>8} "
               f"{energy(sum(m + r for m, r in lanes) + sum(trees)) * 1e12:8.3f}")
    text = "\n".join(out) + "\n"
    (args.dir / "summary.txt").write_text(text)
    print(text, end="")
    return 0


if __name__ == "__main__":
    sys.exit(main())
