#!/usr/bin/env python3
# =============================================================================
# campaign.py : runs and judges the upset campaign of both builds
# =============================================================================

import argparse
import collections
import concurrent.futures
import pathlib
import re
import shlex
import subprocess
import sys
import time

BUILDS = {"barrel": 1, "endcap": 2}
OUTCOMES = ["correct", "flagged", "missing", "hang", "silent"]
CORRECT_MIN = 0.99
SILENT_MAX = 0.002

FIELDS = {"words", "correct", "flagged", "silent", "flips", "missing", "extra", "extra_flagged",
          "probe", "reset"}
RESULT = re.compile(r"^UPSET (\d+) site (\d+) bit (\d+) cycle (\d+) outcome (\w+) (.*)$")


def run(command, log, cwd="."):
    with open(log, "w") as out:
        return subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, cwd=cwd).returncode


# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------

def generate(build, args, folder):
    status = run([sys.executable, "dv/upset/sites.py", "--build", build, "--out", str(folder),
                  "--upsets", str(args.upsets), "--seed", str(BUILDS[build])],
                 folder.parent / f"sites_{build}.log")
    return status


def simulator_flags(build, folder):
    flags = ["-f", "dv/tb/files.f", "+define+LUL_UPSET_SITES", f"+incdir+{folder}"]
    if build == "endcap":
        flags.append("+define+LUL_ENDCAP")
    return flags


def chunk(build, index, first, count, args, folder):
    log = folder / f"chunk_{index}.log"
    command = shlex.split(args.sim) + simulator_flags(build, folder) + [
        args.sim_top, "tb_top", args.sim_seed, str(1000 * BUILDS[build] + index),
        "+TEST=upset_campaign", f"+UPSET_PLAN={folder / 'plan.txt'}",
        f"+UPSET_FIRST={first}", f"+UPSET_COUNT={count}"]
    return run(command, log), log


def site_check(build, args, folder):
    """The site table in both simulators, and the outcome rules of the scoreboard."""
    results = []
    for test, extra in (("upset_sites", [f"+UPSET_SITES={folder / 'sites.tsv'}"]),
                        ("upset_outcomes", [])):
        command = shlex.split(args.sim) + simulator_flags(build, folder) + [
            args.sim_top, "tb_top", args.sim_seed, "1", f"+TEST={test}"] + extra
        log = folder / f"{test}.log"
        status = run(command, log)
        if status == 0 and f"TEST {test} PASSED" not in log.read_text(errors="replace"):
            status = 1
        results.append((status, log))

    command = shlex.split(args.verilator) + ["--top-module", "tb_top"] + \
        simulator_flags(build, folder)
    log = folder / "sites_vl.log"
    results.append((run(command, log), log))
    return results


# -----------------------------------------------------------------------------
# Logs
# -----------------------------------------------------------------------------

# lines of the testbench itself; any other line inside a window is a message
# of the design or the simulator and is kept with its upset
OWN = re.compile(r"^(UPSET|CAMPAIGN|TEST |NOTE |ERROR   \[cycle \d+\] unexpected word|"
                 r"ERROR   \[cycle \d+\] parity|\s+expected |\s+no candidate|- )")


def read_chunk(log, expected_ids):
    results = {}
    words = collections.defaultdict(list)
    messages = collections.defaultdict(list)
    problems = []
    current = None
    done = False
    if not pathlib.Path(log).exists():
        return results, words, messages, [f"{log} is missing"]
    for line in pathlib.Path(log).read_text(errors="replace").splitlines():
        match = RESULT.match(line)
        if match:
            fields = line.split()
            values = dict(zip(fields[10::2], fields[11::2]))
            if set(values) != FIELDS:
                problems.append(f"{log}: unparsed result line: {line}")
                continue
            results[int(match[1])] = {"site": int(match[2]), "bit": int(match[3]),
                                      "cycle": int(match[4]), "outcome": match[5], **values}
            continue
        if line.startswith("UPSET_BEGIN"):
            current = int(line.split()[1])
        elif line.startswith("UPSET_WORD"):
            _, upset, text = line.split(" ", 2)
            words[int(upset)].append(text)
        elif line.startswith("CAMPAIGN DONE"):
            done = True
            current = None
        elif "testbench:" in line:
            problems.append(line.strip())
        elif current is not None and not OWN.match(line):
            messages[current].append(line.strip())
    missing = sorted(set(expected_ids) - set(results))
    for upset, result in results.items():
        result["chunk"] = str(log)
    if not done:
        problems.append(f"{log}: the chunk did not finish")
    if missing:
        problems.append(f"{log}: {len(missing)} upsets without a result, the first {missing[0]}")
    for upset, result in results.items():
        if result["outcome"] not in OUTCOMES:
            problems.append(f"{log}: upset {upset} has outcome {result['outcome']}")
    return results, words, messages, problems


def read_sites(folder):
    sites = {}
    for line in (folder / "sites.tsv").read_text().splitlines():
        index, unit, kind, path, width = line.split("\t")
        sites[int(index)] = (unit, kind, path, int(width))
    return sites


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def earlier_upsets(results):
    """Earlier upsets of the same variable in the same chunk with no reset between."""
    earlier = {}
    by_chunk = collections.defaultdict(list)
    for upset in sorted(results):
        by_chunk[results[upset]["chunk"]].append(upset)
    for upsets in by_chunk.values():
        seen = {}
        for upset in upsets:
            site = results[upset]["site"]
            if site in seen:
                earlier[upset] = seen[site]
            seen[site] = upset
            if results[upset].get("reset") == "1":
                seen = {}
    return earlier


def suspects(results, messages):
    """Earlier upsets since the last reset whose windows raised a design message.

    The block is probed only after a bad window, so damage that an upset
    leaves behind without a bad word is charged to a later upset.
    """
    found = {}
    by_chunk = collections.defaultdict(list)
    for upset in sorted(results):
        by_chunk[results[upset]["chunk"]].append(upset)
    for upsets in by_chunk.values():
        noisy = []
        for upset in upsets:
            result = results[upset]
            if result["outcome"] != "correct" and noisy:
                found[upset] = list(noisy)
            if messages.get(upset):
                noisy.append(upset)
            if result.get("reset") == "1":
                noisy = []
    return found


def unmatched_silent(result):
    """Unflagged words of an upset that matched no pending road."""
    return int(result["extra"]) - int(result["extra_flagged"])


def report(build, results, words, messages, sites, summary):
    lines = [f"{'=' * 78}", f"{build} build", f"{'=' * 78}", "", summary.rstrip(), ""]
    earlier = earlier_upsets(results)
    suspected = suspects(results, messages)

    table = collections.defaultdict(collections.Counter)
    for result in results.values():
        table[sites[result["site"]][0]][result["outcome"]] += 1
    lines.append(f"{'unit':<26}" + "".join(f"{name:>9}" for name in OUTCOMES) + f"{'all':>9}")
    totals = collections.Counter()
    for unit in sorted(table):
        totals.update(table[unit])
        lines.append(f"{unit:<26}" + "".join(f"{table[unit][name]:>9}" for name in OUTCOMES) +
                     f"{sum(table[unit].values()):>9}")
    lines.append(f"{'all':<26}" + "".join(f"{totals[name]:>9}" for name in OUTCOMES) +
                 f"{sum(totals.values()):>9}")
    lines.append("")

    count = len(results)
    correct = totals["correct"] / count if count else 0.0
    silent = totals["silent"] / count if count else 1.0
    resets = sum(int(r.get("reset", "0")) for r in results.values())
    silent_results = [r for r in results.values() if r["outcome"] == "silent"]
    unmatched = sum(1 for r in silent_results if unmatched_silent(r) > 0)
    decision_flips = sum(1 for r in silent_results if int(r["flips"]) > 0)
    correct_ok = count > 0 and correct >= CORRECT_MIN
    silent_ok = count > 0 and silent <= SILENT_MAX
    rows = [
        ("upsets", f"{count}"),
        ("correct", f"{100 * correct:.2f} %  (at least {100 * CORRECT_MIN:.0f} %)  "
                    f"{'met' if correct_ok else 'MISSED'}"),
        ("silent wrong", f"{100 * silent:.2f} %  (at most {100 * SILENT_MAX:.1f} %)  "
                         f"{'met' if silent_ok else 'MISSED'}"),
        ("silent, an unflagged word matched no pending road", f"{unmatched}"),
        ("silent, a matched road's decision bit flipped", f"{decision_flips}"),
        ("resets after a bad window", f"{resets}"),
        ("bad upsets after an earlier design message, no reset between", f"{len(suspected)}"),
    ]
    lines += [f"{name:<62}{value}" for name, value in rows]
    lines.append("")

    lines.append("Upsets that did not end correct, or raised a design message")
    lines.append("")
    for upset in sorted(results):
        result = results[upset]
        if result["outcome"] == "correct" and not messages.get(upset):
            continue
        unit, kind, path, width = sites[result["site"]]
        lines.append(f"{upset:>5} {result['outcome']:<8} {path}[{result['bit']}] ({kind}, {unit}) "
                     f"cycle {result['cycle']}, words {result.get('words')}, "
                     f"probe {result.get('probe')}, reset {result.get('reset')}")
        if unmatched_silent(result) > 0:
            lines.append(f"        {unmatched_silent(result)} word(s) without a flag matched no "
                         "pending road, silent together with any road left without a word")
        if upset in earlier:
            first = results[earlier[upset]]
            lines.append(f"        the same variable took upset {earlier[upset]} (bit {first['bit']}) "
                         "earlier, with no reset between")
        for other in suspected.get(upset, [])[-3:]:
            path = sites[results[other]["site"]][2]
            lines.append(f"        earlier upset {other} ({path}[{results[other]['bit']}]) raised "
                         f"a design message and left no bad word, with no reset since")
        for text in words.get(upset, [])[:6]:
            lines.append(f"        {text}")
        if len(words.get(upset, [])) > 6:
            lines.append(f"        ... {len(words[upset]) - 6} more words")
        for text in messages.get(upset, [])[:4]:
            lines.append(f"        message: {text}")
    lines.append("")
    return "\n".join(lines), correct_ok, silent_ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/upset")
    parser.add_argument("--upsets", type=int, default=5000)
    parser.add_argument("--chunks", type=int, default=8)
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--builds", default="barrel endcap")
    parser.add_argument("--sim", required=True)
    parser.add_argument("--sim-top", default="--top")
    parser.add_argument("--sim-seed", default="--seed")
    parser.add_argument("--verilator", required=True)
    parser.add_argument("--report-only", action="store_true",
                        help="judge the logs of an earlier run again")
    args = parser.parse_args()

    started = time.time()
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    builds = args.builds.split()
    failures = []

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        folders = {build: out / build for build in builds}
        if args.report_only:
            generate_all = []
        else:
            generate_all = pool.map(lambda b: generate(b, args, folders[b]), builds)
        for build, status in zip(builds, generate_all):
            if status != 0:
                failures.append(f"{build}: site generation failed, see {out}/sites_{build}.log")
        if failures:
            print("\n".join(failures))
            print("upset campaign could not run")
            return 1

        def done(value):
            future = concurrent.futures.Future()
            future.set_result(value)
            return future

        jobs = []
        for build in builds:
            if args.report_only:
                jobs.append(("check", build, done([])))
            else:
                jobs.append(("check", build, pool.submit(site_check, build, args,
                                                         folders[build])))
            size = -(-args.upsets // args.chunks)
            for index in range(args.chunks):
                first = index * size
                count = max(0, min(size, args.upsets - first))
                if count == 0:
                    continue
                if args.report_only:
                    job = done((0, folders[build] / f"chunk_{index}.log"))
                else:
                    job = pool.submit(chunk, build, index, first, count, args, folders[build])
                jobs.append((range(first, first + count), build, job))

        text = []
        met = True
        for build in builds:
            results, words, messages = {}, {}, {}
            for kind, job_build, job in jobs:
                if job_build != build:
                    continue
                if kind == "check":
                    for status, log in job.result():
                        if status != 0:
                            failures.append(f"{build}: site check failed, see {log}")
                    continue
                _, log = job.result()
                chunk_results, chunk_words, chunk_messages, problems = read_chunk(log, kind)
                results.update(chunk_results)
                words.update(chunk_words)
                messages.update(chunk_messages)
                failures += [f"{build}: {p}" for p in problems]
            summary = (folders[build] / "summary.txt").read_text()
            part, correct_met, silent_met = report(build, results, words, messages,
                                                   read_sites(folders[build]), summary)
            text.append(part)
            met &= correct_met and silent_met

    text.append(f"wall time {time.time() - started:.0f} s with {args.jobs} jobs")
    if failures:
        text.append("The campaign could not run in full:")
        text += [f"  {f}" for f in failures]
    (out / "report.txt").write_text("\n".join(text) + "\n")
    print("\n".join(text))
    if failures or not met:
        print("upset campaign FAILED")
        return 1
    print("upset campaign passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
