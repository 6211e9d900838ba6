#!/usr/bin/env python3
# ============================================================================
# power.py : energy per road and idle power from the power reports
# ============================================================================

import argparse
import collections
import json
import re
import sys
from pathlib import Path

# Targets of the requirements. The energy target is that of a 32-hit road of
# the barrel build at the back-to-back rate.
ROAD_ENERGY_TARGET = {"barrel": 50e-9}
IDLE_POWER_TARGET = 0.4e-3

GROUPS_SHOWN = 15


def fail(message):
    sys.exit(f"power.py: {message}")


def read_json(path):
    if not path.is_file():
        fail(f"{path}: missing")
    # The reporter escapes brackets in names, which JSON does not allow.
    try:
        entries = json.loads(path.read_text().replace("\\", ""))
    except json.JSONDecodeError as error:
        fail(f"{path}: {error}")
    if not entries:
        fail(f"{path}: empty")
    return {entry["name"]: entry for entry in entries}


def read_window(log, kind):
    text = log.read_text() if log.is_file() else fail(f"{log}: missing")
    match = re.search(rf"^POWER {kind} window closes at \d+ after ([\d.]+) ns, (\d+) cycles"
                      rf"(?:, (\d+) roads)?$", text, re.M)
    if not match or float(match.group(1)) <= 0:
        fail(f"{log}: no closed {kind} window")
    return float(match.group(1)) * 1e-9, int(match.group(2)), int(match.group(3) or 0)


def unit_of(name):
    """lul_ingest for u_top/u_ingest/..., top for lul_top's own cells and the wrapper's."""
    parts = name.split("/")
    if len(parts) < 3 or parts[1].endswith("_clock_gate"):
        return "top"
    return "lul_" + re.sub(r"^g_copy\[\d+\]\.", "", parts[1])[2:]


def group_of(name):
    parts = name.split("/")
    register = re.sub(r"\$.*$", "", "/".join(parts[1:]))
    return re.sub(r"\[\d+\]", "", register)


def window_power(directory, window):
    units = read_json(directory / f"{window}.units.json")
    whole = read_json(directory / f"{window}.top.json")
    flops = read_json(directory / f"{window}.flops.json")
    if "u_top" not in whole:
        fail(f"{window}.top.json: no instance of lul_top")
    total = sum(entry["total"] for entry in whole.values())
    by_unit = collections.Counter()
    for name, entry in units.items():
        by_unit[unit_of(name + "/cell")] += entry["total"]
    by_unit["top"] += total - sum(by_unit.values())
    flop_unit = collections.Counter()
    groups = collections.defaultdict(lambda: [0, 0.0])
    for name, entry in flops.items():
        flop_unit[unit_of(name)] += entry["total"]
        group = groups[(unit_of(name), group_of(name))]
        group[0] += 1
        group[1] += entry["total"]
    return total, by_unit, flop_unit, groups


def verdict(value, target, unit, scale):
    if target is None:
        return f"{'none':>10}      not judged"
    return f"{target * scale:>7.2f} {unit:<3}   {'met' if value <= target else 'MISSED'}"


def main():
    parser = argparse.ArgumentParser(description="Energy per road and idle power of one build.")
    parser.add_argument("--build", required=True, choices=("barrel", "endcap"))
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("--windows", nargs="+", default=["idle", "roads"], choices=("idle", "roads"))
    args = parser.parse_args()

    log = args.dir / "gate.log"
    idle_time, idle_cycles, _ = read_window(log, "idle")
    idle_total, idle_units, idle_flops, idle_groups = window_power(args.dir, "idle")
    if "roads" in args.windows:
        road_time, road_cycles, roads = read_window(log, "roads")
        if roads <= 0:
            fail(f"{log}: no roads in the roads window")
        road_total, road_units, road_flops, road_groups = window_power(args.dir, "roads")
        per_road = road_time / roads
    else:
        road_cycles = roads = 0
        road_total, per_road = 0.0, 0.0
        road_units, road_flops, road_groups = collections.Counter(), collections.Counter(), {}

    energy = road_total * per_road
    target = ROAD_ENERGY_TARGET.get(args.build)
    out = [
        f"Power of lul_{args.build}, slow corner, synthesized netlist",
        "",
        f"{'Window':<8} {'cycles':>8} {'roads':>6} {'power':>12}",
        f"{'idle':<8} {idle_cycles:8d} {'':>6} {idle_total * 1e3:9.3f} mW",
    ]
    if roads:
        out.append(f"{'roads':<8} {road_cycles:8d} {roads:6d} {road_total * 1e3:9.3f} mW")
    out += ["", f"{'Figure':<22} {'value':>12} {'target':>11}   result"]
    if roads:
        out.append(f"{'energy per road':<22} {energy * 1e9:9.2f} nJ "
                   f"{verdict(energy, target, 'nJ', 1e9)}")
    out += [
        f"{'idle power' if roads else 'power after reset':<22} {idle_total * 1e3:9.3f} mW "
        f"{verdict(idle_total, IDLE_POWER_TARGET, 'mW', 1e3)}",
        "",
        f"{'Unit':<22} {'road nJ':>9} {'in flops':>9} {'idle uW':>9} {'in flops':>9}",
    ]
    for unit in sorted(set(road_units) | set(idle_units), key=lambda u: -idle_units[u]):
        out.append(f"{unit:<22} {road_units[unit] * per_road * 1e9:9.2f} "
                   f"{road_flops[unit] * per_road * 1e9:9.2f} {idle_units[unit] * 1e6:9.1f} "
                   f"{idle_flops[unit] * 1e6:9.1f}")
    out.append(f"{'total':<22} {energy * 1e9:9.2f} {sum(road_flops.values()) * per_road * 1e9:9.2f} "
               f"{idle_total * 1e6:9.1f} {sum(idle_flops.values()) * 1e6:9.1f}")
    out += ["", "Register groups with the highest idle power", "",
            f"{'Unit':<22} {'flops':>6} {'idle uW':>9} {'road nJ':>9}  group"]
    ranked = sorted(idle_groups.items(), key=lambda item: -item[1][1])[:GROUPS_SHOWN]
    for (unit, group), (count, power) in ranked:
        road = road_groups.get((unit, group), [0, 0.0])[1] * per_road
        out.append(f"{unit:<22} {count:6d} {power * 1e6:9.1f} {road * 1e9:9.2f}  {group}")
    text = "\n".join(out) + "\n"
    (args.dir / "summary.txt").write_text(text)
    print(text, end="")
    return 0


if __name__ == "__main__":
    sys.exit(main())
