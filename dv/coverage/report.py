#!/usr/bin/env python3
# ============================================================================
# report.py : line and branch coverage of rtl/ per build
# ============================================================================

import argparse
import collections
import fnmatch
import re
import sys
from pathlib import Path

ENTRY = re.compile(r"^C '(.*)' (\d+)$")
BRANCH_KINDS = {"if", "else", "elsif", "case", "default"}


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------

def guarded_lines(path, macro):
    """Lines inside `ifndef MACRO ... `endif, nesting respected."""
    lines = set()
    depth = 0
    inside = 0
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        stripped = text.strip()
        if re.match(r"`if(n?def)\b", stripped):
            depth += 1
            if not inside and re.match(rf"`ifndef\s+{macro}\b", stripped):
                inside = depth
        elif stripped.startswith("`else") and inside == depth:
            lines.add(number)
            inside = 0
            continue
        elif stripped.startswith("`endif"):
            if inside == depth:
                lines.add(number)
                inside = 0
            depth -= 1
        if inside:
            lines.add(number)
    return lines


def function_lines(path, names):
    """Bodies of the named functions, from the function line to endfunction."""
    lines = set()
    inside = False
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not inside and re.match(r"\s*function\b.*\b(" + "|".join(names) + r")\s*\(", text):
            inside = True
        if inside:
            lines.add(number)
            if re.match(r"\s*endfunction\b", text):
                inside = False
    return lines


def return_arms(path):
    """Lines of the form if (...) return ...;"""
    lines = set()
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if re.match(r"\s*(else\s+)?if\s*\(.*\)\s*return\b", text):
            lines.add(number)
    return lines


def bracketed(text, start):
    """Text inside the parentheses that open at or after start, and the end."""
    opening = text.index("(", start)
    depth = 0
    for position in range(opening, len(text)):
        if text[position] == "(":
            depth += 1
        elif text[position] == ")":
            depth -= 1
            if depth == 0:
                return text[opening + 1:position], position + 1
    raise ValueError("unbalanced parentheses")


def terms(expression, nets):
    """Operands of a top-level ||, nets replaced by their assignment."""
    expression = " ".join(expression.split())
    while expression.startswith("(") and bracketed(expression, 0)[1] == len(expression):
        expression = expression[1:-1].strip()
    if expression in nets:
        return terms(nets[expression], {})
    parts = []
    depth = 0
    last = 0
    for position, char in enumerate(expression):
        depth += char in "([{"
        depth -= char in ")]}"
        if depth == 0 and expression.startswith("||", position):
            parts.append(expression[last:position])
            last = position + 2
    parts.append(expression[last:])
    found = set()
    for part in parts:
        part = part.strip()
        found |= terms(part, {}) if part != expression else {part}
    return found


def if_chains(text):
    """The if chain at the top of every always_ff: clock, conditions as
    written and with nets replaced, text of the chain, line of its last if."""
    starts = [0]
    for line in text.splitlines(keepends=True):
        starts.append(starts[-1] + len(line))

    def line_of(offset):
        return next(number for number, start in enumerate(starts) if start > offset)

    nets = {}
    for match in re.finditer(r"\bassign\s+(\w+)\s*=\s*([^;]+);", text):
        nets[match.group(1)] = match.group(2)

    chain = re.compile(r"\s*(end\s+)?(else\s+)?if\s*(?=\()")
    for match in re.finditer(r"always_ff\s*@\(\s*posedge\s+([\w\[\]]+)[^)]*\)\s*(begin\b)?", text):
        position = match.end()
        conditions = set()
        expanded = set()
        last_if = None
        while True:
            step = chain.match(text, position)
            if not step or (last_if is not None and not step.group(2)):
                break
            condition, position = bracketed(text, step.end())
            conditions |= terms(condition, {})
            expanded |= terms(condition, nets)
            last_if = line_of(step.end())
            # skip the arm, a begin ... end or one statement
            if re.match(r"\s*begin\b", text[position:]):
                depth = 0
                for token in re.finditer(r"\b(begin|end)\b", text[position:]):
                    depth += 1 if token.group(1) == "begin" else -1
                    if depth == 0:
                        position += token.start()
                        break
            else:
                position = text.index(";", position) + 1
        if last_if is not None:
            yield match.group(1), conditions, expanded, text[match.end():position], last_if


def gated_holds(path):
    """Implied else of an always_ff whose if chain is the enable of its own
    clock gate, as ("else", line of the last if)."""
    text = Path(path).read_text()
    nets = {}
    for match in re.finditer(r"\bassign\s+(\w+)\s*=\s*([^;]+);", text):
        nets[match.group(1)] = match.group(2)
    gates = {}
    for match in re.finditer(r"\blul_clock_gate\b[^;]*?\.enable_i\s*(?=\()", text, re.S):
        enable, after = bracketed(text, match.end())
        clock = re.search(r"\.clk_o\s*\(\s*([^)]+?)\s*\)", text[after:])
        gates[" ".join(clock.group(1).split())] = (terms(enable, {}), terms(enable, nets))

    lines = set()
    for clock, conditions, expanded, _, last_if in if_chains(text):
        if clock in gates and (conditions in gates[clock] or expanded == gates[clock][1]):
            lines.add(("else", last_if))
    return lines


def register_holds(path, names):
    """Implied else of the if chain of every always_ff that writes one of the
    named registers."""
    text = Path(path).read_text()
    lines = set()
    for _, _, _, body, last_if in if_chains(text):
        if any(re.search(rf"\b{re.escape(name)}\s*(\[[^\]]*\]\s*)*<=", body) for name in names):
            lines.add(("else", last_if))
    return lines


def guards(path, names):
    """Else arm of an if or of a conditional operator whose condition
    compares a name with a bound (NAME < ... or NAME > ...)."""
    text = Path(path).read_text()

    def line_of(offset):
        return text.count("\n", 0, offset) + 1

    lines = set()
    for name in names:
        for match in re.finditer(rf"(?<![\w.]){re.escape(name)}\s*[<>](?![=<>])", text):
            statement = max(text.rfind(";", 0, match.start()), text.rfind("begin", 0, match.start()))
            opening = list(re.finditer(r"\bif\s*\(", text[statement:match.start()]))
            if opening:
                lines.add(("else", line_of(statement + opening[-1].start())))
            else:
                question = text.find("?", match.end(), text.find(";", match.end()))
                if question >= 0:
                    lines.add(("cond_else", line_of(question)))
    return lines


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    rules = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) < 3:
            raise SystemExit(f"{path}:{number}: expected file, lines and reason")
        rules.append((fields[0], fields[1], fields[2].strip()))
    return rules


def excluded_lines(rules, filename, cache):
    if filename not in cache:
        lines = set()
        for pattern, which, _ in rules:
            if not fnmatch.fnmatch(filename, pattern):
                continue
            if which == "*":
                lines.add("*")
            elif which == "gated-hold":
                lines |= gated_holds(filename)
            elif which.startswith("guard:"):
                lines |= guards(filename, which.split(":", 1)[1].split(","))
            elif which.startswith("hold:"):
                lines |= register_holds(filename, which.split(":", 1)[1].split(","))
            elif which == "if-return":
                lines |= {("if", number) for number in return_arms(filename)}
            elif which.startswith("function:"):
                lines |= function_lines(filename, which.split(":", 1)[1].split(","))
            elif which.startswith("ifndef:"):
                lines |= guarded_lines(filename, which.split(":", 1)[1])
            else:
                lines |= parse_lines(which)
        cache[filename] = lines
    return cache[filename]


# ----------------------------------------------------------------------------
# Coverage data
# ----------------------------------------------------------------------------

def read_data(path):
    """Points of rtl/ files as (file, kind, key, lines) -> count, summed over instances."""
    points = collections.Counter()
    text = Path(path).read_text(errors="replace").splitlines()
    for number, line in enumerate(text, 1):
        if not line or line.startswith("#"):
            continue
        match = ENTRY.match(line)
        if not match:
            raise SystemExit(f"{path}:{number}: line not understood")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        filename = fields.get("f", "")
        if not filename.startswith("rtl/"):
            continue
        page = fields.get("page", "")
        comment = fields.get("o", "")
        span = fields.get("S", "")
        if page.startswith("v_branch/") or comment in BRANCH_KINDS:
            kind = "branch"
        elif page.startswith("v_line/"):
            kind = "line"
        else:
            continue
        key = (filename, kind, fields.get("l", ""), fields.get("n", ""), comment, span)
        points[key] += int(match.group(2))
    return points


def measure(points, rules):
    cache = {}
    files = collections.defaultdict(lambda: {"line": {}, "branch": {}})
    for (filename, kind, line, column, comment, span), count in points.items():
        skip = excluded_lines(rules, filename, cache)
        if "*" in skip:
            continue
        # Lines come from the spans of both kinds, because the statements of
        # an if or case arm are given only with the branch point. A line
        # counts once and is covered when any point on it ran.
        if span:
            for number in parse_lines(span):
                if number in skip or ("if", number) in skip:
                    continue
                seen = files[filename]["line"]
                seen[number] = seen.get(number, 0) or count
        if kind == "branch":
            if int(line) in skip or (comment == "if" and ("if", int(line)) in skip):
                continue
            if comment == "else" and not span and ("else", int(line)) in skip:
                continue
            if comment == "cond_else" and ("cond_else", int(line)) in skip:
                continue
            seen = files[filename]["branch"]
            key = (int(line), column, comment)
            seen[key] = seen.get(key, 0) + count
    return files


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", action="append", required=True, help="BUILD=merged.dat")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    rules = read_exclusions(args.exclude)
    rows = []
    failed = False
    for item in args.build:
        build, path = item.split("=", 1)
        if not Path(path).is_file():
            rows.append(f"{build}: no coverage data ({path})")
            failed = True
            continue
        files = measure(read_data(path), rules)
        if not files:
            rows.append(f"{build}: no points of rtl/ in {path}")
            failed = True
            continue

        rows.append(f"Build {build}")
        rows.append(f"  {'file':<34} {'lines':>15} {'branches':>15}")
        totals = {"line": [0, 0], "branch": [0, 0]}
        missed = []
        for filename in sorted(files):
            cells = []
            for kind in ("line", "branch"):
                seen = files[filename][kind]
                hit = sum(1 for count in seen.values() if count > 0)
                totals[kind][0] += hit
                totals[kind][1] += len(seen)
                cells.append(f"{hit:>5}/{len(seen):<5} {percent(hit, len(seen)):5.1f}%")
            rows.append(f"  {filename:<34} {cells[0]} {cells[1]}")
            lines = sorted(n for n, count in files[filename]["line"].items() if count == 0)
            arms = sorted({key[0] for key, count in files[filename]["branch"].items() if count == 0})
            if lines or arms:
                missed.append(f"  {filename}: lines {compact(lines)}; branches at {compact(arms)}")
        line_pct = percent(*totals["line"])
        branch_pct = percent(*totals["branch"])
        rows.append(f"  {'total':<34} {totals['line'][0]:>5}/{totals['line'][1]:<5} {line_pct:5.1f}%"
                    f" {totals['branch'][0]:>5}/{totals['branch'][1]:<5} {branch_pct:5.1f}%")
        verdict = "met" if min(line_pct, branch_pct) >= args.target else "MISSED"
        failed |= verdict != "met"
        rows.append(f"  target {args.target:.0f}% of lines and branches: {verdict}")
        rows.append("  not reached:")
        rows.extend(missed or ["  none"])
        rows.append("")

    rows.append("Exclusions applied")
    for pattern, which, reason in rules:
        rows.append(f"  {pattern} {which}: {reason}")
    Path(args.out).write_text("\n".join(rows) + "\n")
    print("\n".join(line for line in rows if not re.match(r"  rtl/\S+: lines", line)))
    return 1 if failed else 0


def compact(numbers):
    if not numbers:
        return "none"
    parts = []
    first = last = numbers[0]
    for number in numbers[1:]:
        if number == last + 1:
            last = number
            continue
        parts.append(f"{first}-{last}" if last > first else f"{first}")
        first = last = number
    parts.append(f"{first}-{last}" if last > first else f"{first}")
    return ",".join(parts)


if __name__ == "__main__":
    sys.exit(main())
