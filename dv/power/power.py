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

# The limits are judged at the typical corner, and the slow one is printed.
CORNERS = {"typ": "typical corner, 1.20 V, 25 C", "slow": "slow corner, 1.08 V, 125 C"}
JUDGED_CORNER = "typ"

GROUPS_SHOWN = 15

# Routed energy budget of a barrel road by unit (architecture, section 6.5).
# Units not named here count in the last row.
BUDGET = [
    ("MAC arrays", ("lul_mac_array",), 21.0e-9),
    ("parameter store", ("lul_param_store",), 6.0e-9),
    ("clock tree", ("clock tree",), 6.0e-9),
    ("activation", ("lul_activation",), 4.0e-9),
    ("buffers, top level", ("top",), 4.0e-9),
    ("ingest", ("lul_ingest",), 3.0e-9),
    ("fault manager", ("lul_fault_manager",), 3.0e-9),
    ("road builder, pool", ("lul_road_builder", "lul_candidate_queue"), 2.0e-9),
    ("sequencer, control", (), 1.0e-9),
]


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


# cells that the layout adds to the clock nets
CLOCK_TREE = re.compile(r"^(clkbuf|clkload|clone|delaybuf)_?\d*")


def unit_of(name):
    """lul_ingest for u_top/u_ingest/..., top for lul_top's own cells and the wrapper's."""
    parts = name.split("/")
    if len(parts) == 1 and CLOCK_TREE.match(name):
        return "clock tree"
    if len(parts) < 3 or parts[1].endswith("_clock_gate"):
        return "top"
    return "lul_" + re.sub(r"^g_copy\[\d+\]\.", "", parts[1])[2:]


def group_of(name):
    parts = name.split("/")
    register = re.sub(r"\$.*$", "", "/".join(parts[1:]))
    return re.sub(r"\[\d+\]", "", register)


def window_power(directory, window, corner, routed):
    stem = f"{window}.{corner}"
    whole = read_json(directory / f"{stem}.top.json")
    flops = read_json(directory / f"{stem}.flops.json")
    total = sum(entry["total"] for entry in whole.values())
    by_unit = collections.Counter()
    if routed:
        # flat netlist: every cell is an entry of its own
        if not any(name.startswith("u_top/") for name in whole):
            fail(f"{stem}.top.json: no cell of lul_top")
        for name, entry in whole.items():
            by_unit[unit_of(name)] += entry["total"]
    else:
        units = read_json(directory / f"{stem}.units.json")
        if "u_top" not in whole:
            fail(f"{stem}.top.json: no instance of lul_top")
        for name, entry in units.items():
            by_unit[unit_of(name + "/cell")] += entry["total"]
        by_unit["top"] += total - sum(by_unit.values())
    groups = collections.defaultdict(lambda: [0, 0.0])
    for name, entry in flops.items():
        group = groups[(unit_of(name), group_of(name))]
        group[0] += 1
        group[1] += entry["total"]
    return total, by_unit, groups


def annotation(directory, window):
    """Share of pins annotated from the dump, as the analysis reported it."""
    path = directory / f"{window}.annotation.txt"
    text = path.read_text() if path.is_file() else fail(f"{path}: missing")
    counts = dict(re.findall(r"^(\w+)\s+(\d+)$", text, re.M))
    if "vcd" not in counts:
        fail(f"{path}: no annotation count")
    pins = sum(int(count) for count in counts.values())
    return f"{counts['vcd']} of {pins} pins from the dump"


def verdict(value, target, unit, scale):
    if target is None:
        return f"{'none':>10}      not judged"
    return f"{target * scale:>7.2f} {unit:<3}   {'met' if value <= target else 'MISSED'}"


def main():
    parser = argparse.ArgumentParser(description="Energy per road and idle power of one build.")
    parser.add_argument("--build", required=True, choices=("barrel", "endcap"))
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("--windows", nargs="+", default=["idle", "roads"], choices=("idle", "roads"))
    parser.add_argument("--routed", action="store_true",
                        help="flat routed netlist with extracted wires and a clock tree")
    parser.add_argument("--random-dir", type=Path,
                        help="run whose idle window had random lines on idle layers")
    args = parser.parse_args()

    log = args.dir / "gate.log"
    _, idle_cycles, _ = read_window(log, "idle")
    if "roads" in args.windows:
        road_time, road_cycles, roads = read_window(log, "roads")
        if roads <= 0:
            fail(f"{log}: no roads in the roads window")
        per_road = road_time / roads
    else:
        road_cycles = roads = 0
        per_road = 0.0

    idle, road = {}, {}
    for corner in CORNERS:
        idle[corner] = window_power(args.dir, "idle", corner, args.routed)
        road[corner] = (window_power(args.dir, "roads", corner, args.routed) if roads
                        else (0.0, collections.Counter(), {}))

    target = ROAD_ENERGY_TARGET.get(args.build)
    idle_name = "idle power" if roads else "power after reset"
    netlist = "routed netlist" if args.routed else "synthesized netlist"
    out = [f"Power of lul_{args.build}, {netlist}", ""]
    for window in args.windows:
        out.append(f"  activity of the {window} window: {annotation(args.dir, window)}")
    out.append("")
    for corner in CORNERS:
        idle_total = idle[corner][0]
        energy = road[corner][0] * per_road
        judged = corner == JUDGED_CORNER
        out.append(f"{CORNERS[corner]}{'' if judged else ', not judged'}")
        out.append(f"  {'window':<20} {'cycles':>8} {'roads':>6} {'power':>12}")
        out.append(f"  {'idle':<20} {idle_cycles:8d} {'':>6} {idle_total * 1e3:9.3f} mW")
        if roads:
            out.append(f"  {'roads':<20} {road_cycles:8d} {roads:6d} "
                       f"{road[corner][0] * 1e3:9.3f} mW")
            out.append(f"  {'energy per road':<20} {energy * 1e9:9.2f} nJ "
                       + (verdict(energy, target, 'nJ', 1e9) if judged else ""))
        out.append(f"  {idle_name:<20} {idle_total * 1e3:9.3f} mW "
                   + (verdict(idle_total, IDLE_POWER_TARGET, 'mW', 1e3) if judged else ""))
        if args.random_dir:
            random_total = window_power(args.random_dir, "idle", corner, args.routed)[0]
            out.append(f"  {'random hit lines':<20} {random_total * 1e3:9.3f} mW      not judged")
            # Both runs share the seed, so an equal figure means the same stimulus.
            if random_total == idle_total:
                out.append("  the idle runs are equal, so the judged run did not hold the lines steady")
        out.append("")

    out.append(f"{'Unit':<22}" + "".join(f" {'road nJ':>9} {'idle uW':>9}" for _ in CORNERS))
    out.append(f"{'':<22}" + "".join(f" {corner:>19}" for corner in CORNERS))
    units = set(idle[JUDGED_CORNER][1]) | set(road[JUDGED_CORNER][1])
    for unit in sorted(units, key=lambda u: -idle[JUDGED_CORNER][1][u]):
        out.append(f"{unit:<22}" + "".join(
            f" {road[c][1][unit] * per_road * 1e9:9.2f} {idle[c][1][unit] * 1e6:9.1f}"
            for c in CORNERS))
    out.append(f"{'total':<22}" + "".join(
        f" {road[c][0] * per_road * 1e9:9.2f} {idle[c][0] * 1e6:9.1f}" for c in CORNERS))

    if roads and target is not None:
        named = {unit for _, members, _ in BUDGET for unit in members}
        by_unit = road[JUDGED_CORNER][1]
        out += ["", f"Energy per road against the budget, {JUDGED_CORNER}", "",
                f"{'Budget line':<22} {'road nJ':>9} {'budget':>9}"]
        for name, members, budget in BUDGET:
            share = sum(value for unit, value in by_unit.items()
                        if (unit in members) or (not members and unit not in named))
            energy = share * per_road
            out.append(f"{name:<22} {energy * 1e9:9.2f} {budget * 1e9:9.2f}  "
                       + ("met" if energy <= budget else "MISSED"))

    idle_groups, road_groups = idle[JUDGED_CORNER][2], road[JUDGED_CORNER][2]
    out += ["", f"Register groups with the highest idle power, {JUDGED_CORNER}", "",
            f"{'Unit':<22} {'flops':>6} {'idle uW':>9} {'road nJ':>9}  group"]
    ranked = sorted(idle_groups.items(), key=lambda item: -item[1][1])[:GROUPS_SHOWN]
    for (unit, group), (count, power) in ranked:
        energy = road_groups.get((unit, group), [0, 0.0])[1] * per_road
        out.append(f"{unit:<22} {count:6d} {power * 1e6:9.1f} {energy * 1e9:9.2f}  {group}")
    text = "\n".join(out) + "\n"
    (args.dir / "summary.txt").write_text(text)
    print(text, end="")
    return 0


if __name__ == "__main__":
    sys.exit(main())
