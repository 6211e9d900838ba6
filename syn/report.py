#!/usr/bin/env python3
# ============================================================================
# report.py : synthesis reports gathered into one checked summary
# ============================================================================

import argparse
import collections
import re
import sys
from pathlib import Path

# ----------------------------------------------------------------------------
# Expected structure
# ----------------------------------------------------------------------------

COPIES = {"barrel": 2, "endcap": 1}

UNITS = [
    "u_ingest",
    "u_road_builder",
    "u_candidate_queue",
    "u_sequencer",
    "u_param_store",
    "g_copy[*].u_mac_array",
    "g_copy[*].u_activation",
    "u_fault_manager",
    "u_output",
    "u_regfile",
    "u_i2c_target",
]

CLOCK_GATE_MODULE = "lul_clock_gate"
TOP_MODULE = "lul_top"

# The 128 x 52 record RAM needs two 256 x 32 tiles side by side.
QUEUE_MACROS = 2

# two banks of 58 words of 72 bits
PARAM_BANK_BITS = 2 * 58 * 72

WORST_PATHS = 10


class ReportError(Exception):
    pass


def fail(message):
    raise ReportError(message)


def read_lines(path):
    if not path.is_file():
        fail(f"{path}: missing")
    lines = path.read_text().splitlines()
    if not any(line.strip() and not line.startswith("#") for line in lines):
        fail(f"{path}: empty")
    return lines


# ----------------------------------------------------------------------------
# Liberty
# ----------------------------------------------------------------------------

CELL_HEADER = re.compile(r'^\s*cell\s*\(\s*"?([\w$]+)"?\s*\)\s*\{')
GROUP_KINDS = [
    ("macro", re.compile(r"^\s*memory\s*\(")),
    ("clock_gate", re.compile(r"^\s*clock_gating_integrated_cell\s*:")),
    ("flop", re.compile(r"^\s*ff\s*\(")),
    ("latch", re.compile(r"^\s*latch\s*\(")),
]


def read_liberty(paths):
    kinds = {}
    for path in paths:
        depth = 0
        cell = None
        cell_depth = 0
        for line in read_lines(path):
            header = CELL_HEADER.match(line)
            if header and cell is None:
                cell = header.group(1)
                cell_depth = depth
                kinds[cell] = "logic"
            elif cell is not None and kinds[cell] == "logic":
                for kind, pattern in GROUP_KINDS:
                    if pattern.match(line):
                        kinds[cell] = kind
                        break
            depth += line.count("{") - line.count("}")
            if cell is not None and depth <= cell_depth:
                cell = None
        if not kinds:
            fail(f"{path}: no cell found")
    return kinds


# ----------------------------------------------------------------------------
# Netlist
# ----------------------------------------------------------------------------

MODULE_HEADER = re.compile(r"^module\s+([\w$]+)\s*\(")
INSTANCE = re.compile(r"^\s+([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")


def read_netlist(path, cell_kinds):
    modules = {}
    current = None
    for number, line in enumerate(read_lines(path), start=1):
        header = MODULE_HEADER.match(line)
        if header:
            current = modules.setdefault(header.group(1), [])
            continue
        if line.startswith("endmodule"):
            current = None
            continue
        instance = INSTANCE.match(line)
        if instance:
            if current is None:
                fail(f"{path}:{number}: instance outside a module")
            current.append((instance.group(1), instance.group(2).lstrip("\\")))
    if not modules:
        fail(f"{path}: no module found")
    for name, instances in modules.items():
        for cell, instance in instances:
            if cell not in modules and cell not in cell_kinds:
                fail(f"{path}: {name}.{instance} is a {cell}, neither module nor library cell")
    return modules


def leaves(modules, cell_kinds, module, path=""):
    """Every library cell below module as (path, cell, kind, parent module)."""
    for cell, instance in modules[module]:
        name = f"{path}{instance}"
        if cell in modules:
            yield from leaves(modules, cell_kinds, cell, name + "/")
        else:
            yield name, cell, cell_kinds[cell], module


def instances_of(modules, module, wanted):
    total = 0
    for cell, _ in modules[module]:
        if cell == wanted:
            total += 1
        elif cell in modules:
            total += instances_of(modules, cell, wanted)
    return total


def unit_of(instance, units):
    for pattern in units:
        regex = re.escape(pattern).replace(r"\*", r"\d+")
        if re.fullmatch(regex, instance):
            return pattern
    return None


# ----------------------------------------------------------------------------
# Timing reports
# ----------------------------------------------------------------------------

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?\d+(?:\.\d+)?)(?:, from (\S+))?$")
STARTPOINT = re.compile(r"^Startpoint (\S+), (rising|falling) edge of (\S+)$")
ESTIMATE_PATH = re.compile(
    r"^Path from (\S+) to (\S+): starts at (-?[\d.]+), arrives at (-?[\d.]+), "
    r"is needed at (-?[\d.]+), slack (-?[\d.]+)$"
)
RESULT_KEYS = {
    "cells": re.compile(r"^cells (\d+)$"),
    "registers": re.compile(r"^registers (\d+)$"),
    "area": re.compile(r"^area ([\d.]+)$"),
    "worst slack": re.compile(r"^worst slack (-?[\d.]+|none)$"),
    "total negative slack": re.compile(r"^total negative slack (-?[\d.]+)$"),
}


def read_results(path):
    results = {}
    for line in read_lines(path):
        for key, pattern in RESULT_KEYS.items():
            if line.startswith(key + " "):
                match = pattern.match(line)
                if not match:
                    fail(f"{path}: cannot parse '{line}'")
                results[key] = match.group(1)
    missing = [key for key in RESULT_KEYS if key not in results]
    if missing:
        fail(f"{path}: no {', '.join(missing)}")
    return results


def read_paths(path):
    paths = []
    lines = read_lines(path)
    for index, line in enumerate(lines):
        if not line.startswith("Endpoint"):
            continue
        endpoint = ENDPOINT.match(line)
        start = STARTPOINT.match(lines[index + 1]) if index + 1 < len(lines) else None
        if not endpoint or not start:
            fail(f"{path}:{index + 1}: cannot parse the path heading")
        paths.append((float(endpoint.group(2)), start.group(1), endpoint.group(1)))
    if not paths:
        fail(f"{path}: no path")
    return paths


def read_endpoints(path):
    endpoints = []
    for number, line in enumerate(read_lines(path), start=1):
        if line.startswith("#") or not line.strip():
            continue
        match = ENDPOINT.match(line)
        if not match:
            fail(f"{path}:{number}: cannot parse '{line}'")
        endpoints.append((float(match.group(2)), match.group(1)))
    if not endpoints:
        fail(f"{path}: no endpoint")
    return endpoints


def read_estimate(path):
    paths = []
    for number, line in enumerate(read_lines(path), start=1):
        if line.startswith("Path from"):
            match = ESTIMATE_PATH.match(line)
            if not match:
                fail(f"{path}:{number}: cannot parse '{line}'")
            paths.append((float(match.group(6)), match.group(1), match.group(2)))
    if not paths:
        fail(f"{path}: no path")
    return sorted(paths)


def endpoint_unit(endpoint, top_instance, units):
    parts = endpoint.split("/")
    if len(parts) == 1:
        return "ports"
    if parts[0] == top_instance and len(parts) > 2:
        return unit_of(parts[1], units) or "top"
    return "top"


# ----------------------------------------------------------------------------
# Register record
# ----------------------------------------------------------------------------

TMR_COPY = re.compile(r"(^|[./])copy_q\[")
COPY_INDEX = re.compile(r"g_copy\[(\d+)\]")


def read_register_record(path):
    records = []
    for number, line in enumerate(read_lines(path), start=1):
        if line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 6:
            fail(f"{path}:{number}: expected 6 fields, found {len(fields)}")
        records.append(fields)
    if not records:
        fail(f"{path}: no register")
    return records


# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------


def summarize(args):
    build_dir = Path(args.dir)
    top = f"lul_{args.build}"
    copies = COPIES[args.build]
    units = [
        unit.replace("[*]", f"[{copy}]")
        for unit in UNITS
        for copy in (range(copies) if "[*]" in unit else [None])
    ]
    out = []
    problems = []

    cell_kinds = read_liberty([Path(file) for file in args.liberty])
    modules = read_netlist(build_dir / f"{top}.v", cell_kinds)
    results = read_results(build_dir / "results.rpt")
    paths = read_paths(build_dir / "timing.rpt")
    endpoints = read_endpoints(build_dir / "endpoints.rpt")
    estimate = read_estimate(build_dir / "estimate.rpt")
    records = read_register_record(build_dir / "registers.tsv")

    # hierarchy
    if top not in modules:
        fail(f"{top} is not in the netlist")
    top_instances = [(cell, name) for cell, name in modules[top] if cell == TOP_MODULE]
    if len(top_instances) != 1:
        fail(f"{top} holds {len(top_instances)} instances of {TOP_MODULE}")
    top_instance = top_instances[0][1]

    counts = collections.defaultdict(collections.Counter)
    latch_places = []
    tmr_flops = 0
    for name, cell, kind, parent in leaves(modules, cell_kinds, top):
        parts = name.split("/")
        unit = unit_of(parts[1], units) if len(parts) > 2 and parts[0] == top_instance else None
        row = counts[unit or "top"]
        row["cells"] += 1
        row[kind] += 1
        if kind == "latch" and parent != CLOCK_GATE_MODULE:
            latch_places.append(name)
        if kind == "flop" and TMR_COPY.search(parts[-1]):
            tmr_flops += 1
            row["tmr"] += 1

    total = sum(row["cells"] for row in counts.values())
    if total != int(results["cells"]):
        fail(f"netlist holds {total} cells, the results report {results['cells']}")
    for unit in units:
        if counts[unit]["cells"] == 0:
            problems.append(f"unit {unit} is missing from the netlist")

    out.append(f"Synthesis summary of {top}")
    out.append("")
    out.append(f"cells      {results['cells']}")
    out.append(f"registers  {results['registers']}")
    out.append(f"area       {float(results['area']):.0f} um2")
    out.append("")

    # timing
    if results["worst slack"] == "none":
        fail("no path of the design is timed")
    estimate_worst = estimate[0][0]
    failing = [slack for slack, _ in endpoints if slack < 0]
    out.append("1. Setup timing")
    out.append("")
    out.append(f"worst slack, layout estimate   {estimate_worst:8.3f} ns")
    out.append(f"worst slack, netlist           {float(results['worst slack']):8.3f} ns")
    out.append(f"total negative slack, netlist  {float(results['total negative slack']):8.1f} ns")
    out.append(f"failing endpoints, netlist     {len(failing):8d} of {len(endpoints)}")
    out.append("")
    out.append("The layout estimate places the cells roughly and adds the clock tree and port")
    out.append("buffers. The netlist figures take ideal clocks, wires by fan-out and no repair.")
    out.append("")
    out.append("Worst paths, netlist:")
    out.append("")
    out.append(f"{'slack':>8}  startpoint -> endpoint")
    for slack, start, end in paths[:WORST_PATHS]:
        out.append(f"{slack:8.3f}  {start} -> {end}")
    out.append("")
    out.append("Worst paths, layout estimate:")
    out.append("")
    out.append(f"{'slack':>8}  startpoint -> endpoint")
    for slack, start, end in estimate[:WORST_PATHS]:
        out.append(f"{slack:8.3f}  {start} -> {end}")
    out.append("")

    by_unit = collections.defaultdict(list)
    for slack, endpoint in endpoints:
        by_unit[endpoint_unit(endpoint, top_instance, units)].append(slack)
    out.append("Endpoints by unit, netlist:")
    out.append("")
    out.append(f"{'unit':<26} {'worst':>8} {'failing':>8} {'endpoints':>10}")
    for unit in units + ["top", "ports"]:
        slacks = by_unit.get(unit)
        if slacks:
            failing_unit = sum(1 for slack in slacks if slack < 0)
            out.append(f"{unit:<26} {min(slacks):8.3f} {failing_unit:8d} {len(slacks):10d}")
    out.append("")

    # units
    out.append("2. Cells by unit")
    out.append("")
    header = f"{'unit':<26} {'cells':>8} {'flops':>7} {'macros':>7} {'latches':>8} {'gates':>6} {'tmr':>6}"
    out.append(header)
    for unit in units + ["top"]:
        row = counts[unit]
        out.append(
            f"{unit:<26} {row['cells']:8d} {row['flop']:7d} {row['macro']:7d} "
            f"{row['latch']:8d} {row['clock_gate']:6d} {row['tmr']:6d}"
        )
    out.append(
        f"{'total':<26} {total:8d} {sum(r['flop'] for r in counts.values()):7d} "
        f"{sum(r['macro'] for r in counts.values()):7d} "
        f"{sum(r['latch'] for r in counts.values()):8d} "
        f"{sum(r['clock_gate'] for r in counts.values()):6d} {tmr_flops:6d}"
    )
    out.append("")
    out.append("Gates are integrated clock-gate cells. The row top holds the logic of lul_top")
    out.append("itself: the reset synchronizer, the refresh counter and the engine clock gates.")
    out.append("")

    # memories
    queue_macros = counts["u_candidate_queue"]["macro"]
    other_macros = sum(row["macro"] for unit, row in counts.items() if unit != "u_candidate_queue")
    param_flops = counts["u_param_store"]["flop"]
    out.append("3. Memories")
    out.append("")
    out.append(f"candidate queue macros   {queue_macros:6d}  (expected {QUEUE_MACROS})")
    out.append(f"macros elsewhere         {other_macros:6d}  (expected 0)")
    out.append(f"parameter store flops    {param_flops:6d}  (banks alone {PARAM_BANK_BITS})")
    out.append("")
    if queue_macros != QUEUE_MACROS:
        problems.append(f"the candidate queue holds {queue_macros} macros, not {QUEUE_MACROS}")
    if other_macros:
        problems.append(f"{other_macros} macros lie outside the candidate queue")
    if counts["u_param_store"]["macro"] or param_flops < PARAM_BANK_BITS:
        problems.append("the parameter banks are not built from flops")

    # latches
    gates = sum(row["clock_gate"] for row in counts.values())
    gate_instances = instances_of(modules, top, CLOCK_GATE_MODULE)
    latches = sum(row["latch"] for row in counts.values())
    out.append("4. Latches and clock gates")
    out.append("")
    out.append(f"latches                  {latches:6d}")
    out.append(f"latches outside gates    {len(latch_places):6d}")
    out.append(f"clock-gate instances     {gate_instances:6d}")
    out.append(f"clock-gate cells         {gates:6d}")
    out.append("")
    for place in latch_places[:10]:
        problems.append(f"latch outside {CLOCK_GATE_MODULE}: {place}")

    # redundancy
    tmr_fates = collections.Counter(fields[1] for fields in records if TMR_COPY.search(fields[0]))
    tmr_kept = tmr_fates.get("kept", 0)
    cross_merges = []
    for source, fate, _, _, _, detail in records:
        source_copy = COPY_INDEX.search(source)
        detail_copy = COPY_INDEX.search(detail)
        if fate == "merged" and source_copy and detail_copy:
            if source_copy.group(1) != detail_copy.group(1):
                cross_merges.append(f"{source} into {detail}")
    out.append("5. Redundancy")
    out.append("")
    out.append(f"TMR copy flops in the netlist  {tmr_flops:6d}")
    out.append(f"TMR copy bits kept             {tmr_kept:6d} of {sum(tmr_fates.values())}")
    out.append(f"TMR copy bits merged           {tmr_fates.get('merged', 0):6d}")
    out.append(f"datapath copies                {copies:6d}")
    out.append(f"registers merged across copies {len(cross_merges):6d}")
    out.append("")
    if tmr_fates.get("merged", 0):
        problems.append(f"{tmr_fates['merged']} TMR copy bits were merged")
    if tmr_flops != tmr_kept:
        problems.append(f"{tmr_flops} TMR copy flops in the netlist, {tmr_kept} kept in the record")
    for merge in cross_merges[:10]:
        problems.append(f"register merged across datapath copies: {merge}")

    out.append("6. Checks")
    out.append("")
    out.extend(f"FAILED  {problem}" for problem in problems)
    if not problems:
        out.append("all passed")
    return "\n".join(out) + "\n", problems


def main():
    parser = argparse.ArgumentParser(description="Gather the synthesis reports of one build.")
    parser.add_argument("--build", required=True, choices=sorted(COPIES))
    parser.add_argument("--dir", required=True, help="folder of the run")
    parser.add_argument("--liberty", action="append", required=True)
    args = parser.parse_args()

    try:
        summary, problems = summarize(args)
    except ReportError as error:
        print(f"report.py: {error}", file=sys.stderr)
        return 1

    Path(args.dir, "summary.txt").write_text(summary)
    print(summary, end="")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
