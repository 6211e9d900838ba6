#!/usr/bin/env python3
# =============================================================================
# report.py : figures of one layout run, fails on a missed criterion
# =============================================================================
import argparse
import json
import re
import sys
from pathlib import Path

parser = argparse.ArgumentParser()
parser.add_argument("--build", required=True)
parser.add_argument("--dir", required=True)
parser.add_argument("--sdc", default="syn/lul.sdc")
parser.add_argument("--synth", required=True)
args = parser.parse_args()

run = Path(args.dir)
top = f"lul_{args.build}"
failures = []


def need(condition, text):
    if not condition:
        failures.append(text)


# -----------------------------------------------------------------------------
# Flow metrics
# -----------------------------------------------------------------------------

metrics_file = run / "logs/ihp-sg13g2" / top / "base/6_report.json"
route_file = run / "logs/ihp-sg13g2" / top / "base/5_2_route.json"
if not metrics_file.exists() or not route_file.exists():
    sys.exit(f"report.py: {metrics_file} or {route_file} missing")
metrics = json.loads(metrics_file.read_text())
route = json.loads(route_file.read_text())

drc = route.get("detailedroute__route__drc_errors")
need(drc is not None, "router DRC count missing")
need(drc == 0, f"router DRC violations: {drc}")

cells = metrics.get("finish__design__instance__count__stdcell")
area = metrics.get("finish__design__instance__area__stdcell")
macros = metrics.get("finish__design__instance__count__macros")
die = metrics.get("finish__design__die__area")
need(None not in (cells, area, macros, die), "cell, macro or die figures missing")
need(macros == 2, f"candidate pool macros placed: {macros}, expected 2")

# -----------------------------------------------------------------------------
# Sign-off timing by corner
# -----------------------------------------------------------------------------

slack = {}
figure = None
for line in (run / "signoff.log").read_text().splitlines():
    fields = line.split()
    if line.startswith("figure "):
        figure = fields[1]
    elif figure and len(fields) == 2 and re.fullmatch(r"-?[0-9.]+", fields[1]):
        slack[figure] = min(slack.get(figure, float("inf")), float(fields[1]))
    elif line.startswith("Error"):
        failures.append(f"sign-off timing: {line}")
for name in ("setup_slow", "hold_slow", "setup_fast", "hold_fast"):
    need(name in slack, f"{name} slack missing from signoff.log")
    need(slack.get(name, -1.0) >= 0.0, f"negative {name} slack {slack.get(name)}")

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

netlist = (run / "results/ihp-sg13g2" / top / "base/6_final.v").read_text()
header = re.search(r"module\s+%s\s*\((.*?)\);" % top, netlist, re.S)
need(header is not None, f"module {top} not found in the routed netlist")
ports = re.findall(r"[A-Za-z_][A-Za-z0-9_]*", header.group(1)) if header else []
sdc = Path(args.sdc).read_text()
for port in ports:
    if port == "clk_i":
        continue
    need(re.search(r"\b%s\b" % port, sdc) is not None, f"port {port} has no delay in {args.sdc}")

# -----------------------------------------------------------------------------
# Kept copies
# -----------------------------------------------------------------------------

# Routed flops named after a TMR copy, against the count of synthesis.
flops = [line for line in netlist.splitlines() if re.match(r"\s*sg13g2_s?df", line)]
routed_copies = sum("copy_q" in line for line in flops)
datapath = [sum(f"g_copy[{copy}]" in line for line in flops) for copy in (0, 1)]
counts = Path(args.synth) / "counts.rpt"
synth_copies = None
if counts.exists():
    for line in counts.read_text().splitlines():
        if line.startswith("tmr copy flops"):
            synth_copies = int(line.split()[-1])
need(synth_copies is not None, f"tmr copy flops missing from {counts}")
need(synth_copies is not None and routed_copies >= synth_copies,
     f"TMR copy flops {routed_copies} routed against {synth_copies} synthesized")

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

print(f"layout {args.build}")
print(f"  standard cells     {cells}  area {area:.0f} um2, die {die / 1e6:.2f} mm2")
print(f"  router DRC         {drc}")
print(f"  TMR copy flops     {routed_copies} (synthesis {synth_copies})")
print(f"  datapath flops     copy 0 {datapath[0]}, copy 1 {datapath[1]}")
for name in sorted(slack):
    print(f"  {name:<18} {slack[name]:+.3f} ns")
for text in failures:
    print(f"FAIL {text}")
sys.exit(1 if failures else 0)
