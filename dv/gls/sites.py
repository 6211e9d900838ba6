#!/usr/bin/env python3
# =============================================================================
# sites.py : upset sites of one netlist for the gate-level hooks
# =============================================================================

import argparse
import re
import sys
from collections import defaultdict

# target names of lul_tb_pkg, the RTL register that holds each, and how the
# (copy, index) of a request selects it
TMR_TARGETS = {
    "FtCommittedH":  r"u_fault_manager/g_committed\[(?P<index>\d)\]\.u_h\.copy_q",
    "FtCommittedC":  r"u_fault_manager/g_committed\[(?P<index>\d)\]\.u_c\.copy_q",
    "FtSlotRoad":    r"u_sequencer/g_slot\[(?P<index>\d)\]\.u_slot\.u_road\.copy_q",
    "FtSlotRecords": r"u_sequencer/g_slot\[(?P<index>\d)\]\.u_slot\.u_records\.copy_q",
    "FtSlotControl": r"u_sequencer/g_slot\[(?P<index>\d)\]\.u_slot\.u_control\.copy_q",
    "FtCounter":     r"u_ingest/u_counter\.copy_q",
    "FtBusy":        r"u_candidate_queue/u_busy\.copy_q",
}
LANE_WEIGHT = r"g_copy\[(?P<copy>\d)\]\.u_mac_array/lane_weight_q\[(?P<index>\d+)\]"
PARAM_WORD = r"u_param_store/bank_q\[(?P<copy>\d)\]\[(?P<index>\d+)\]"
# The stage valids of a MAC array are voted, with the multiply valid in bit 0
# of each copy.
STAGE_VALID = r"g_copy\[(?P<copy>\d)\]\.u_mac_array/u_stage_valid\.copy_q"

FLOP_CELL = re.compile(r"sg13g2_dfrbpq?_\d+$")
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
MODULE = re.compile(r"^\s*module\s+(\\\S+|[\w$]+)")


def plain(name):
    return name[1:] if name.startswith("\\") else name


def sv_name(name):
    return "\\" + name + " " if re.search(r"[^\w]", name) else name


# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------

def read_netlist(path):
    modules = defaultdict(list)
    current = None
    with open(path) as netlist:
        for line in netlist:
            if current is None:
                match = MODULE.match(line)
                if match:
                    current = plain(match.group(1))
                continue
            if line.lstrip().startswith("endmodule"):
                current = None
                continue
            match = INSTANCE.match(line)
            if match and match.group(1) not in ("input", "output", "inout", "wire", "assign"):
                modules[current].append((match.group(1), plain(match.group(2))))
    return modules


# Every flop under top, as (name joined by '/', SV path from the netlist top)
def flops(modules, top):
    found = []
    stack = [(top, "", "")]
    while stack:
        module, name, path = stack.pop()
        for cell, instance in modules.get(module, []):
            full = f"{name}/{instance}" if name else instance
            where = f"{path}.{sv_name(instance)}" if path else sv_name(instance)
            if cell in modules:
                stack.append((cell, full, where))
            elif FLOP_CELL.match(cell):
                found.append((full, where))
    return found


# -----------------------------------------------------------------------------
# Sites
# -----------------------------------------------------------------------------

def bit_of(register, name):
    match = re.search(r"(?:^|/)u_top/" + register + r"\[(?P<bit>\d+)\]\$", name)
    return match


def collect(flop_list):
    tmr = defaultdict(dict)
    sites = []
    stage_valid = defaultdict(dict)
    for full, where in flop_list:
        for target, register in TMR_TARGETS.items():
            match = bit_of(register, full)
            if match:
                index = int(match.groupdict().get("index") or 0)
                tmr[(target, index)][int(match.group("bit"))] = where
        for target, register in (("FtLaneWeight", LANE_WEIGHT), ("FtParamWord", PARAM_WORD)):
            match = bit_of(register, full)
            if match:
                sites.append((target, int(match.group("copy")), int(match.group("index")),
                              int(match.group("bit")), where))
        match = bit_of(STAGE_VALID, full)
        if match:
            stage_valid[int(match.group("copy"))][int(match.group("bit"))] = where

    # copy c of a TMR register of width W is copy_q[c*W +: W]
    for (target, index), bits in sorted(tmr.items()):
        width = (max(bits) + 1) // 3
        if len(bits) != 3 * width:
            sys.exit(f"sites.py: {target} {index} has {len(bits)} copy flops, not 3 x {width}")
        for number, where in bits.items():
            sites.append((target, number // width, index, number % width, where))

    mul_valid = {}
    for copy, bits in sorted(stage_valid.items()):
        width = (max(bits) + 1) // 3
        if sorted(bits) != list(range(3 * width)):
            sys.exit(f"sites.py: stage valids of datapath copy {copy} have {len(bits)} copy flops, "
                     f"not 3 x {width}")
        mul_valid[copy] = [bits[tmr_copy * width] for tmr_copy in range(3)]
    return sites, mul_valid


def write(out, sites, mul_valid, netlist, prefix):
    with open(out, "w") as svh:
        svh.write("// generated by dv/gls/sites.py from " + netlist + "\n\n")
        svh.write(f"localparam int SiteCount = {len(sites)};\n\n")
        for copy, copies in sorted(mul_valid.items()):
            first, second, third = (f"{prefix}.{where}.int_fwire_IQ" for where in copies)
            svh.write(f"`define GLS_MUL_VALID{copy} (({first} & {second}) | ({first} & {third})"
                      f" | ({second} & {third}))\n")
        svh.write("\nfunction automatic void add_sites();\n")
        for number, (target, copy, index, bit, _) in enumerate(sites):
            svh.write(f"  add_site({target}, {copy}, {index}, {bit}, {number});\n")
        svh.write("endfunction\n\nfunction automatic logic site_value(int site);\n  case (site)\n")
        for number, site in enumerate(sites):
            svh.write(f"    {number}: return {prefix}.{site[4]}.int_fwire_IQ;\n")
        svh.write("    default: return 1'bx;\n  endcase\nendfunction\n\n")
        svh.write("task automatic flip_site(int site);\n  case (site)\n")
        for number, site in enumerate(sites):
            path = f"{prefix}.{site[4]}"
            svh.write(f"    {number}: begin\n"
                      f"      if ({path}.int_fwire_IQ === 1'b1) force {path}.int_fwire_IQ = 1'b0;\n"
                      f"      else force {path}.int_fwire_IQ = 1'b1;\n"
                      f"      @(posedge {path}.CLK);\n"
                      f"      #1 release {path}.int_fwire_IQ;\n"
                      f"    end\n")
        svh.write("    default: ;\n  endcase\nendtask\n")


# TMR copy flops and the flops of each datapath copy
def copy_counts(flop_list):
    counts = defaultdict(int)
    for full, _ in flop_list:
        if re.search(r"copy_q\[\d+\]\$", full):
            counts["TMR copy flops"] += 1
        match = re.search(r"(?:^|/)u_top/g_copy\[(\d)\]\.(u_\w+)/", full)
        if match:
            counts[f"flops of {match.group(2)} in copy {match.group(1)}"] += 1
    return counts


def main():
    parser = argparse.ArgumentParser(description="Write the upset sites of one netlist.")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--prefix", default="tb_top.dut")
    parser.add_argument("--out", required=True)
    parser.add_argument("--reference", help="synthesized netlist whose copies must all remain")
    args = parser.parse_args()

    modules = read_netlist(args.netlist)
    if args.top not in modules:
        sys.exit(f"sites.py: no module {args.top} in {args.netlist}")
    flop_list = flops(modules, args.top)

    counts = copy_counts(flop_list)
    expected = counts
    if args.reference:
        reference = read_netlist(args.reference)
        expected = copy_counts(flops(reference, args.top))
    lost = False
    for name in sorted(expected):
        print(f"{name:40s} {counts[name]:7d} of {expected[name]}")
        lost |= counts[name] < expected[name]
    if lost or counts["TMR copy flops"] == 0:
        sys.exit(f"sites.py: copies lost in {args.netlist}")
    sites, mul_valid = collect(flop_list)
    kinds = defaultdict(int)
    for site in sites:
        kinds[site[0]] += 1
    for target in list(TMR_TARGETS) + ["FtLaneWeight", "FtParamWord"]:
        if kinds[target] == 0:
            sys.exit(f"sites.py: no flop of {target} in {args.netlist}")
    if not mul_valid:
        sys.exit(f"sites.py: no multiply valid flop in {args.netlist}")
    write(args.out, sites, mul_valid, args.netlist, args.prefix)
    print(f"{len(flop_list)} flops, " +
          ", ".join(f"{target} {count}" for target, count in sorted(kinds.items())))


if __name__ == "__main__":
    main()
