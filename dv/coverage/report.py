#!/usr/bin/env python3
# ============================================================================
# report.py : line and branch figures of each build from verilator_coverage
# ============================================================================
# The figures are those of "verilator_coverage --report summary" on the merged
# data of a build, which holds rtl/ alone (dv/coverage/coverage.vlt). A figure
# that is missing, not parsed or below the target fails the report.

import argparse
import re
import subprocess
import sys
from pathlib import Path

FIGURE = re.compile(r"^\s*(line|branch)\s*:\s*([0-9.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)\s*$")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", action="append", required=True, help="NAME=DATA")
    parser.add_argument("--target", type=float, required=True, help="percent")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    text = []
    failed = False
    for item in args.build:
        name, _, data = item.partition("=")
        run = subprocess.run(["verilator_coverage", "--report", "summary", data],
                             capture_output=True, text=True)
        text.append(f"== {name}: verilator_coverage --report summary {data}")
        text.append(run.stdout.rstrip() + run.stderr.rstrip())
        figures = {}
        for line in run.stdout.splitlines():
            match = FIGURE.match(line)
            if match:
                figures[match.group(1)] = (match.group(2), int(match.group(3)), int(match.group(4)))
        for kind in ("line", "branch"):
            if run.returncode != 0 or kind not in figures or figures[kind][2] == 0:
                text.append(f"FAIL   {name} {kind}: no figure in the summary")
                failed = True
                continue
            shown, hit, total = figures[kind]
            verdict = "PASS" if 100 * hit >= args.target * total else "FAIL"
            failed |= verdict == "FAIL"
            text.append(f"{verdict}   {name} {kind}: {shown}% ({hit} of {total}), "
                        f"target {args.target:g}%")

    Path(args.out).write_text("\n".join(text) + "\n")
    print("\n".join(text))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
