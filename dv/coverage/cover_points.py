#!/usr/bin/env python3
# ============================================================================
# cover_points.py : sums the cover-point counts of the test logs
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

LINE = re.compile(r"^COVER (\S+)\s+(\d+)\s*$")


def read_log(path):
    counts = {}
    for text in path.read_text(errors="replace").splitlines():
        match = LINE.match(text)
        if match:
            counts[match.group(1)] = int(match.group(2))
    return counts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--logs", required=True, help="folder of the test logs")
    parser.add_argument("--builds", nargs="+", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    names = []
    totals = {}
    tests = {}
    silent = []
    seen = []
    for build in args.builds:
        # logs are named TEST_BUILD_SEED.log
        logs = sorted(Path(args.logs).glob(f"*_{build}_*.log"))
        logs = [log for log in logs if re.search(rf"_{build}_\d+\.log$", log.name)]
        if not logs:
            print(f"no test logs of {build} in {args.logs}")
            return 1
        for log in logs:
            counts = read_log(log)
            seen.append((log.name, counts))
            if not counts:
                silent.append(log.name)
                continue
            test = re.sub(rf"_{build}_\d+\.log$", "", log.name)
            for name, value in counts.items():
                if name not in names:
                    names.append(name)
                totals.setdefault(name, {}).setdefault(build, 0)
                totals[name][build] += value
                if value and test not in tests.setdefault(name, []):
                    tests[name].append(test)

    short = [log for log, counts in seen if counts and set(counts) != set(names)]

    builds = args.builds
    rows = []
    missed = []
    width = max([len(name) for name in names] + [12])
    header = f"{'cover point':<{width}}  " + "  ".join(f"{b:>10}" for b in builds) + "  tests"
    rows.append(header)
    for name in names:
        values = [totals[name].get(b, 0) for b in builds]
        rows.append(f"{name:<{width}}  " + "  ".join(f"{v:>10}" for v in values)
                    + "  " + " ".join(tests.get(name, [])))
        if sum(values) == 0:
            missed.append(name)
    rows.append("")
    rows.append(f"{len(names) - len(missed)} of {len(names)} cover points hit")
    if silent:
        rows.append(f"logs without cover counts ({len(silent)}): " + " ".join(silent))
    if short:
        rows.append(f"logs missing some points ({len(short)}): " + " ".join(short))
    if missed:
        rows.append("never hit: " + " ".join(missed))

    Path(args.out).write_text("\n".join(rows) + "\n")
    print("\n".join(rows))
    if not names:
        print("no cover counts found")
        return 1
    # a log without the full list ran its cover module short of its end
    return 1 if missed or silent or short else 0


if __name__ == "__main__":
    sys.exit(main())
