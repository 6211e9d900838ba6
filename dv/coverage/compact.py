#!/usr/bin/env python3
# ============================================================================
# compact.py : sums a coverage data file over instances
# ============================================================================

import argparse
import re
import sys
from pathlib import Path

ENTRY = re.compile(r"^C '(.*)' (\d+)$")
PARAMETERS = re.compile(r"__[A-Z][A-Za-z0-9_]*$")


def compact(source, target):
    counts = {}
    lines = Path(source).read_text(errors="replace").splitlines()
    for number, line in enumerate(lines, 1):
        if not line or line.startswith("#"):
            continue
        match = ENTRY.match(line)
        if not match:
            raise SystemExit(f"{source}:{number}: line not understood")
        fields = []
        for item in match.group(1).split("\x01"):
            if not item:
                continue
            name, _, value = item.partition("\x02")
            # The instance name is dropped and the page loses its parameter
            # suffix, so every instance of a point adds to one count.
            if name == "h":
                continue
            if name == "page":
                value = PARAMETERS.sub("", value)
            fields.append(f"\x01{name}\x02{value}")
        key = "".join(fields)
        counts[key] = counts.get(key, 0) + int(match.group(2))

    text = ["# SystemC::Coverage-3"]
    text.extend(f"C '{key}' {count}" for key, count in counts.items())
    Path(target).write_text("\n".join(text) + "\n")
    return len(lines), len(counts)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("source")
    parser.add_argument("target")
    args = parser.parse_args()
    before, after = compact(args.source, args.target)
    print(f"coverage points: {before} read, {after} written")
    return 0


if __name__ == "__main__":
    sys.exit(main())
