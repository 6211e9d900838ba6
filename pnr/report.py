#!/usr/bin/env python3
# =============================================================================
# report.py : figures of one layout run, fails on a missed criterion
# =============================================================================
import argparse
import json
import os
import re
import sys
from pathlib import Path

parser = argparse.ArgumentParser()
parser.add_argument("--build", required=True)
parser.add_argument("--dir", required=True)
parser.add_argument("--sdc", default="syn/lul.sdc")
parser.add_argument("--synth", required=True)
parser.add_argument("--macro", default="RM_IHPSG13_2P_256x32_c2_bm_bist")
parser.add_argument("--halo", type=float, default=40.0, help="halo around each macro, um")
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
utilization = metrics.get("finish__design__instance__utilization")
need(None not in (cells, area, macros, die, utilization), "cell, macro, die or utilization figures missing")
need(macros == 2, f"candidate pool macros placed: {macros}, expected 2")

runtime_file = run / "runtime.txt"
runtime = int(runtime_file.read_text().split()[0]) if runtime_file.exists() else None
need(runtime is not None, f"{runtime_file} missing")

# -----------------------------------------------------------------------------
# Routed layout: nets, macro halo and macro power grid
# -----------------------------------------------------------------------------

def lef_sizes(paths):
    sizes, name = {}, None
    for path in paths:
        for line in Path(path).read_text().splitlines():
            fields = line.split()
            if fields[:1] == ["MACRO"]:
                name = fields[1]
            elif fields[:1] == ["SIZE"] and name:
                sizes[name] = (float(fields[1]), float(fields[3]))
    return sizes


def read_def(path):
    """Placed components, nets without wires, and power connections and stripes."""
    layout = {"units": 1000.0, "components": [], "unrouted": [], "special": {}}
    section, statement = None, []
    net, connections, routed = None, 0, False
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "UNITS":
                layout["units"] = float(fields[3])
            elif fields[0] in ("COMPONENTS", "NETS", "SPECIALNETS"):
                section = fields[0]
            elif fields[0] == "END" and len(fields) > 1 and fields[1] == section:
                section = None
            elif section == "NETS":
                # only the connections and whether any wire follows
                if fields[0] == "-":
                    net, connections, routed = fields[1], fields.count("("), False
                elif fields[0] == "(":
                    connections += fields.count("(")
                elif "ROUTED" in fields:
                    routed = True
                if fields[-1] == ";":
                    if connections >= 2 and not routed:
                        layout["unrouted"].append(net)
                    net = None
            elif section:
                if fields[0] == "-" and statement:
                    parse_statement(layout, section, statement)
                    statement = []
                statement += fields
                if fields[-1] == ";":
                    parse_statement(layout, section, statement)
                    statement = []
    return layout


def parse_statement(layout, section, words):
    if section == "COMPONENTS":
        if "PLACED" in words or "FIXED" in words:
            at = words.index("PLACED" if "PLACED" in words else "FIXED")
            layout["components"].append((words[1], words[2], float(words[at + 2]),
                                         float(words[at + 3]), words[at + 5]))
    elif section == "SPECIALNETS":
        net = layout["special"].setdefault(words[1], {"pins": set(), "stripes": []})
        for i, word in enumerate(words[:-3]):
            if word == "(" and words[i + 3] == ")":
                net["pins"].add((words[i + 1], words[i + 2]))
        # stripes as LAYER WIDTH + SHAPE STRIPE ( x y ) ( x y ), the second
        # point with * for a coordinate that does not change
        starts = [i for i, word in enumerate(words) if word in ("ROUTED", "NEW")] + [len(words)]
        for start, end in zip(starts, starts[1:]):
            wire = words[start:end]
            if "STRIPE" not in wire:
                continue
            points = [wire[i + 1:i + 3] for i, word in enumerate(wire[:-3]) if word == "("]
            if len(points) != 2 or "*" in points[0]:
                continue
            x0, y0 = float(points[0][0]), float(points[0][1])
            x1 = x0 if points[1][0] == "*" else float(points[1][0])
            y1 = y0 if points[1][1] == "*" else float(points[1][1])
            net["stripes"].append((wire[1], min(x0, x1), min(y0, y1), max(x0, x1), max(y0, y1)))


layout_def = run / "results/ihp-sg13g2" / top / "base/6_final.def"
need(layout_def.exists(), f"{layout_def} missing")
kit = Path(os.environ["PDK_ROOT"]) / "ihp-sg13g2/libs.ref"
sizes = lef_sizes([kit / "sg13g2_stdcell/lef/sg13g2_stdcell.lef",
                   kit / f"sg13g2_sram/lef/{args.macro}.lef"])
unrouted, halo_intruders, macro_boxes = [], [], []
if layout_def.exists():
    layout = read_def(layout_def)
    scale = layout["units"]
    unrouted = layout["unrouted"]
    boxes = []
    for name, master, x, y, orient in layout["components"]:
        width, height = sizes.get(master, (0.0, 0.0))
        if orient in ("E", "W", "FE", "FW"):
            width, height = height, width
        boxes.append((name, master, x / scale, y / scale, x / scale + width, y / scale + height))
    macro_boxes = [box for box in boxes if box[1] == args.macro]
    physical = ("sg13g2_fill_", "sg13g2_decap_", "sg13g2_antennanp")
    for macro in macro_boxes:
        x0, y0, x1, y1 = (macro[2] - args.halo, macro[3] - args.halo,
                          macro[4] + args.halo, macro[5] + args.halo)
        for box in boxes:
            if box is macro or box[1].startswith(physical):
                continue
            if box[2] < x1 and box[4] > x0 and box[3] < y1 and box[5] > y0:
                halo_intruders.append(f"{box[0]} in the halo of {macro[0]}")
    need(len(macro_boxes) == 2, f"{len(macro_boxes)} placed instances of {args.macro}, expected 2")

    # every supply pin of a macro joined, and stripes of both nets over it
    for macro in macro_boxes:
        for net, pins in (("VDD", ("VDD!", "VDDARRAY!")), ("VSS", ("VSS!",))):
            special = layout["special"].get(net, {"pins": set(), "stripes": []})
            for pin in pins:
                need((macro[0], pin) in special["pins"] or ("*", pin) in special["pins"],
                     f"{macro[0]} pin {pin} not on the {net} grid")
            over = [stripe for stripe in special["stripes"]
                    if stripe[0] == "Metal5"
                    and stripe[1] / scale < macro[4] and stripe[3] / scale > macro[2]
                    and stripe[2] / scale < macro[5] and stripe[4] / scale > macro[3]]
            need(len(over) > 0, f"no Metal5 stripe of {net} over {macro[0]}")
need(not unrouted, f"{len(unrouted)} nets without wires, first {unrouted[:3]}")
need(not halo_intruders, f"{len(halo_intruders)} cells inside a macro halo, first {halo_intruders[:3]}")

# -----------------------------------------------------------------------------
# Sign-off timing by corner
# -----------------------------------------------------------------------------

slack = {}
limits = {}
figure = None
for line in (run / "signoff.log").read_text().splitlines():
    fields = line.split()
    if line.startswith("figure max_"):
        figure = None
        parsed = len(fields) == 3 and re.fullmatch(r"-?[0-9.]+(e[-+]?[0-9]+)?", fields[2])
        need(parsed, f"unparsed electrical limit figure: {line}")
        if parsed:
            limits[fields[1]] = float(fields[2])
    elif line.startswith("figure "):
        figure = fields[1]
    elif figure and len(fields) == 2 and re.fullmatch(r"-?[0-9.]+", fields[1]):
        slack[figure] = min(slack.get(figure, float("inf")), float(fields[1]))
    elif line.startswith("Error"):
        failures.append(f"sign-off timing: {line}")
for name in ("setup_slow", "hold_slow", "setup_fast", "hold_fast"):
    need(name in slack, f"{name} slack missing from signoff.log")
    need(slack.get(name, -1.0) >= 0.0, f"negative {name} slack {slack.get(name)}")
for name in ("max_slew_violations", "max_capacitance_violations", "max_fanout_slack"):
    need(name in limits, f"{name} missing from signoff.log")
for name in ("max_slew_violations", "max_capacitance_violations"):
    need(limits.get(name, 1) == 0, f"{name.replace('_', ' ')}: {limits.get(name)}")
need(limits.get("max_fanout_slack", -1) >= 0, f"negative max fanout slack {limits.get('max_fanout_slack')}")

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

netlist = (run / "results/ihp-sg13g2" / top / "base/6_final.v").read_text()
module = re.search(r"module\s+%s\s*\((.*?)\bendmodule" % top, netlist, re.S)
need(module is not None, f"module {top} not found in the routed netlist")
directions = dict((name, kind) for kind, name in re.findall(
    r"^\s*(input|output)\s+(?:\[[^]]*\]\s*)?([A-Za-z_]\w*)\s*;", module.group(1) if module else "", re.M))
need(len(directions) > 0, "no port found in the routed netlist")


def sdc_delays(text):
    """Port name to the set of (input|output, min|max) delays given for it."""
    text = re.sub(r"\\\n", " ", text)
    groups = {name: body.split() for name, body in
              re.findall(r"^set\s+(\w+)\s+\[get_ports\s+\{([^}]*)\}\]", text, re.M)}
    groups.update({name: [port] for name, port in
                   re.findall(r"^set\s+(\w+)\s+\[get_ports\s+(\w+)\]", text, re.M)})
    delays = {}
    for kind, options, target in re.findall(
            r"^set_(input|output)_delay\s+(.*?)\s+(\$\w+|\[get_ports[^]]*\])\s*$", text, re.M):
        bound = "min" if "-min" in options.split() else "max" if "-max" in options.split() else "both"
        if target.startswith("$"):
            ports = groups.get(target[1:], [])
        else:
            ports = re.sub(r"[\[\]{}]|get_ports", " ", target).split()
        for port in ports:
            for each in (("min", "max") if bound == "both" else (bound,)):
                delays.setdefault(port, set()).add((kind, each))
    return delays


delays = sdc_delays(Path(args.sdc).read_text())
for port, kind in sorted(directions.items()):
    if port == "clk_i":
        continue
    for bound in ("min", "max"):
        need((kind, bound) in delays.get(port, set()),
             f"{kind} port {port} has no {bound} {kind} delay in {args.sdc}")

# -----------------------------------------------------------------------------
# Kept copies
# -----------------------------------------------------------------------------

# Routed flops named after a TMR copy, and flops of each datapath copy, against
# the counts of synthesis.
# The instance name alone is read, because a flop's connections can share its
# line and name nets of other registers.
flops = [match.group(1) for match in re.finditer(r"^\s*sg13g2_s?df\w*\s+\\?(\S+)", netlist, re.M)]
routed_copies = sum("copy_q" in name for name in flops)
datapath = [sum(name.startswith(f"u_top/g_copy[{copy}].") for name in flops) for copy in (0, 1)]
synth_datapath = [0, 0]
registers = Path(args.synth) / "registers.tsv"
need(registers.exists(), f"{registers} missing")
if registers.exists():
    kept = set()
    for line in registers.read_text().splitlines():
        fields = line.split("\t")
        if len(fields) > 2 and fields[1] == "kept":
            kept.add(fields[2])
    synth_datapath = [sum(name.startswith(f"u_top/g_copy[{copy}].") for name in kept)
                      for copy in (0, 1)]
for copy in (0, 1):
    need(datapath[copy] == synth_datapath[copy],
         f"datapath copy {copy}: {datapath[copy]} flops routed against {synth_datapath[copy]} synthesized")
if args.build == "barrel":
    need(min(datapath) > 0, "barrel build without two datapath copies")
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

lines = [f"layout {args.build}",
         f"  standard cells     {cells}",
         f"  cell area          {area:.0f} um2" if area is not None else "  cell area          missing",
         f"  die area           {die / 1e6:.2f} mm2" if die is not None else "  die area           missing",
         f"  utilization        {utilization * 100:.1f} %" if utilization is not None
         else "  utilization        missing",
         f"  macros             {len(macro_boxes)} placed, halo {args.halo:g} um, "
         f"{len(halo_intruders)} cells inside",
         f"  unrouted nets      {len(unrouted)}",
         f"  router DRC         {drc}",
         f"  TMR copy flops     {routed_copies} (synthesis {synth_copies})",
         f"  datapath flops     copy 0 {datapath[0]}, copy 1 {datapath[1]} "
         f"(synthesis {synth_datapath[0]}, {synth_datapath[1]})",
         f"  run time           {runtime // 60} min" if runtime is not None else "  run time           missing"]
lines += [f"  {name:<18} {slack[name]:+.3f} ns" for name in sorted(slack)]
lines += [f"  {name:<18} {limits[name]:g}" for name in sorted(limits)]
lines += [f"FAIL {text}" for text in failures]
(run / "summary.txt").write_text("\n".join(lines) + "\n")
print("\n".join(lines))
sys.exit(1 if failures else 0)
