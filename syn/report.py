#!/usr/bin/env python3
# ============================================================================
# report.py : checked summary of one synthesis run
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

# The 128 x 52 record RAM needs two 256 x 32 tiles side by side.
QUEUE_MACROS = 2

RESULTS = ["cells", "registers", "area", "worst slack", "total negative slack"]
COUNTS = ["macros", "macros in the candidate queue", "latches", "latches in clock gates",
          "clock gates", "tmr copy flops", "tmr copy bits kept", "tmr copy bits merged",
          "registers merged across copies", "protected bits behind added gates",
          "tmr copy bits behind no clock gate", "tmr gates shared across copies",
          "free-clock flops", "free-clock clock gates", "free-clock macros", "free-clock other sinks"]
FREE_KINDS = {"flop", "gate", "macro", "other"}


def fail(message):
    sys.exit(f"report.py: {message}")


def lines_of(path):
    if not path.is_file():
        fail(f"{path}: missing")
    lines = [line for line in path.read_text().splitlines() if line.strip() and line[0] != "#"]
    if not lines:
        fail(f"{path}: empty")
    return lines


def figures(path, keys):
    values = {}
    for line in lines_of(path):
        for key in keys:
            match = re.fullmatch(re.escape(key) + r" (-?[\d.]+)", line)
            if match:
                values[key] = float(match.group(1))
    missing = [key for key in keys if key not in values]
    if missing:
        fail(f"{path}: no {', '.join(missing)}")
    return values


def free_clock(path, counts):
    """Flops and clock gates on the free clock by unit, checked against the counts."""
    units = {}
    totals = dict.fromkeys(FREE_KINDS, 0)
    for line in lines_of(path):
        fields = line.split()
        if len(fields) != 3 or fields[0] not in FREE_KINDS:
            fail(f"{path}: cannot read '{line}'")
        kind, cell = fields[0], fields[1]
        parts = [part for part in re.split(r"[./]", cell) if part != "u_top"]
        unit = "top level"
        for index, part in enumerate(parts[:-1]):
            if part.startswith("u_"):
                unit = ".".join(parts[:index + 1])
                break
        entry = units.setdefault(unit, dict.fromkeys(FREE_KINDS, 0))
        entry[kind] += 1
        totals[kind] += 1
    for kind, key in (("flop", "free-clock flops"), ("gate", "free-clock clock gates"),
                      ("macro", "free-clock macros"), ("other", "free-clock other sinks")):
        if totals[kind] != counts[key]:
            fail(f"{path}: {totals[kind]} {kind} lines, counts.rpt gives {counts[key]:.0f}")
    return units


def main():
    parser = argparse.ArgumentParser(description="Check and summarize one synthesis run.")
    parser.add_argument("--build", required=True)
    parser.add_argument("--dir", required=True, type=Path)
    args = parser.parse_args()

    results = figures(args.dir / "results.rpt", RESULTS)
    counts = figures(args.dir / "counts.rpt", COUNTS)

    endpoints = [re.match(r"Endpoint \S+, slack (-?[\d.]+)", line)
                 for line in lines_of(args.dir / "endpoints.rpt")]
    if not all(endpoints):
        fail("endpoints.rpt: a line cannot be read")
    slacks = [float(match.group(1)) for match in endpoints]

    units = free_clock(args.dir / "free_clock.rpt", counts)

    estimate = [float(match.group(1)) for line in lines_of(args.dir / "estimate.rpt")
                if (match := re.match(r"Path from .*, slack (-?[\d.]+)$", line))]
    if not estimate:
        fail("estimate.rpt: no path")

    checks = {
        f"the candidate queue holds {QUEUE_MACROS} macros":
            counts["macros in the candidate queue"] == QUEUE_MACROS,
        "no macro outside the candidate queue":
            counts["macros"] == counts["macros in the candidate queue"],
        "no latch outside the clock gates": counts["latches"] == counts["latches in clock gates"],
        "every TMR copy kept": not counts["tmr copy bits merged"]
            and counts["tmr copy flops"] == counts["tmr copy bits kept"],
        "no register merged across datapath copies": not counts["registers merged across copies"],
        "no parameter word, FIFO entry or TMR copy behind an added gate":
            not counts["protected bits behind added gates"],
        "no clock gate shared by two copies of a TMR register":
            not counts["tmr gates shared across copies"],
        "only flops, clock gates and macros on the free clock":
            not counts["free-clock other sinks"],
    }
    problems = [check for check, passed in checks.items() if not passed]

    summary = [
        f"Synthesis summary of lul_{args.build}",
        "",
        f"cells                                 {results['cells']:10.0f}",
        f"flops                                 {results['registers']:10.0f}",
        f"area                                  {results['area'] / 1e6:10.2f} mm2",
        f"RAM macros                            {counts['macros']:10.0f}",
        f"clock gates                           {counts['clock gates']:10.0f}",
        f"latches                               {counts['latches']:10.0f}",
        f"kept TMR copy flops                   {counts['tmr copy bits kept']:10.0f} of "
        f"{counts['tmr copy bits kept'] + counts['tmr copy bits merged']:.0f}",
        f"TMR copy flops behind no clock gate   {counts['tmr copy bits behind no clock gate']:10.0f}",
        f"clock gates shared by two TMR copies  {counts['tmr gates shared across copies']:10.0f}",
        f"flops merged across copies            {counts['registers merged across copies']:10.0f}",
        f"flops on the free clock               {counts['free-clock flops']:10.0f}",
        f"clock gates on the free clock         {counts['free-clock clock gates']:10.0f}",
        f"macros on the free clock              {counts['free-clock macros']:10.0f}",
        f"worst setup slack, layout estimate    {min(estimate):10.3f} ns",
        f"worst setup slack, netlist            {results['worst slack']:10.3f} ns",
        f"failing endpoints, netlist            {sum(s < 0 for s in slacks):10d} of {len(slacks)}",
        "",
        "free clock by unit                         flops  gates",
    ]
    summary += [f"  {unit:38s} {entry['flop']:6d} {entry['gate']:6d}"
                + (f"  {entry['macro']} macros" if entry["macro"] else "")
                + (f"  {entry['other']} other" if entry["other"] else "")
                for unit, entry in sorted(units.items())]
    summary += [""]
    summary += [f"FAILED  {problem}" for problem in problems] or ["all checks passed"]
    text = "\n".join(summary) + "\n"
    (args.dir / "summary.txt").write_text(text)
    print(text, end="")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
