#!/usr/bin/env python3
# ============================================================================
# report.py : line and branch figures from verilator_coverage
# ============================================================================

import argparse
import re
import subprocess
import sys
from pathlib import Path

HEADING = "Coverage Summary:"
FIGURE = re.compile(r"^\s*([a-z_]+)\s*:\s*([0-9.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)\s*$")
JUDGED = ("line", "branch")


def judge(name, data, target, text):
    run = subprocess.run(["verilator_coverage", "--report", "summary", data],
                         capture_output=True, text=True)
    text.append(f"== {name}: verilator_coverage --report summary {data}")
    text.extend(line.rstrip() for line in (run.stdout + run.stderr).splitlines())
    if run.returncode != 0:
        text.append(f"FAIL   {name}: verilator_coverage exited {run.returncode}")
        return False

    # Every line of the summary must be read, so a new format fails.
    figures = {}
    passed = True
    for line in run.stdout.splitlines():
        match = FIGURE.match(line)
        if match:
            figures[match.group(1)] = (match.group(2), int(match.group(3)), int(match.group(4)))
        elif line.strip() and line.strip() != HEADING:
            text.append(f"FAIL   {name}: line not understood: {line.strip()}")
            passed = False

    for kind in JUDGED:
        if kind not in figures or figures[kind][2] == 0:
            text.append(f"FAIL   {name} {kind}: no figure in the summary")
            passed = False
            continue
        shown, hit, total = figures[kind]
        met = 100 * hit >= target * total
        passed &= met
        text.append(f"{'PASS' if met else 'FAIL'}   {name} {kind}: {shown}% ({hit} of {total}), "
                    f"target {target:g}%")
    return passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", action="append", required=True, help="NAME=DATA")
    parser.add_argument("--target", type=float, required=True, help="percent")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    text = []
    passed = True
    for item in args.build:
        name, _, data = item.partition("=")
        passed &= judge(name, data, args.target, text)

    Path(args.out).write_text("\n".join(text) + "\n")
    print("\n".join(text))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
