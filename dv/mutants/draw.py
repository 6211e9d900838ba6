#!/usr/bin/env python3
# =============================================================================
# draw.py : draws one-line RTL faults into the mutant table
# =============================================================================
"""Draw lines with shuf and give each the first fault of the operator list
that applies, starting at a drawn position. Rows are appended to the table,
never rewritten, so earlier draws keep their numbers."""

import argparse
import pathlib
import re
import subprocess

# operator list, fixed
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("~", ""),
    ("!", ""),
]

# a negation is never the first character of != or ~^
NOT_BEFORE = {"!": "=", "~": "^&|"}

SKIP = re.compile(r"^\s*(//|assert|cover|`|import|localparam|parameter|input|output|typedef|for\b|\)|\(|end|begin|else\s*$)")


def candidates(path):
    lines = pathlib.Path(path).read_text().splitlines()
    keep = []
    in_assert = False
    for number, text in enumerate(lines, start=1):
        if "`ifndef SYNTHESIS" in text:
            in_assert = True
        if in_assert:
            if "`endif" in text:
                in_assert = False
            continue
        if SKIP.match(text) or "$" in text or "rst_ni" in text:
            continue
        if any(old in strip_nonblocking(text) for old, _ in OPERATORS):
            keep.append(number)
    return lines, keep


def strip_nonblocking(text):
    # a nonblocking assignment is not a comparison, and the text keeps its
    # length so that a position found in it holds in the line
    return re.sub(r"(\w|\])(\s*)<=", r"\1\2:=", text)


def mutate(text, start):
    body = strip_nonblocking(text)
    for step in range(len(OPERATORS)):
        old, new = OPERATORS[(start + step) % len(OPERATORS)]
        index = body.find(old)
        while index >= 0 and old in NOT_BEFORE and body[index + 1:index + 2] in NOT_BEFORE[old]:
            index = body.find(old, index + 1)
        if index >= 0:
            return text[:index] + new + text[index + len(old):]
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--plan", required=True, help="lines of: file count test control|datapath")
    parser.add_argument("--seed", default="lullaby")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    rows = table.read_text().splitlines() if table.exists() else []
    number = max((int(row.split("\t")[0][1:]) for row in rows if row and not row.startswith("#")),
                 default=0)
    header = "# id\tfile\tline\tkind\ttest\told\tnew"
    out = rows if rows else [
        "# Deliberate test bugs: each row is applied to a copy of the RTL, never to the product.",
        header,
    ]

    taken = {(row.split("\t")[1], row.split("\t")[2]) for row in out if row and not row.startswith("#")}
    for entry in pathlib.Path(args.plan).read_text().splitlines():
        if not entry.strip() or entry.startswith("#"):
            continue
        path, count, test, kind = entry.split()
        lines, keep = candidates(path)
        keep = [number for number in keep if (path, str(number)) not in taken]
        source = subprocess.run(
            ["bash", "-c", f"yes {args.seed}{path} | head -c 65536"],
            capture_output=True, check=True).stdout
        seed_file = pathlib.Path("/tmp/lul_mutant_seed")
        seed_file.write_bytes(source)
        drawn = subprocess.run(
            ["shuf", "-n", count, f"--random-source={seed_file}"],
            input="\n".join(map(str, keep)), capture_output=True, text=True, check=True).stdout.split()
        for line in drawn:
            text = lines[int(line) - 1]
            mutant = mutate(text, int(line))
            if mutant is None:
                continue
            number += 1
            taken.add((path, line))
            out.append("\t".join([f"M{number:02d}", path, line, kind, test,
                                  text.strip(), mutant.strip()]))

    table.write_text("\n".join(out) + "\n")


if __name__ == "__main__":
    main()
