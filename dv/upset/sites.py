#!/usr/bin/env python3
# =============================================================================
# sites.py : flip-flop and latch bits of one build, upset plan
# =============================================================================

import argparse
import collections
import json
import pathlib
import random
import re
import shutil
import subprocess
import sys

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------

# The slang frontend of Yosys has no $onehot. It is rewritten in a copy as the
# equivalent $countones(x) == 1, which leaves every register as it is.
ONEHOT = re.compile(r"\$onehot\(([^()]*)\)")


def copy_sources(file_list, wrapper, folder):
    folder.mkdir(parents=True, exist_ok=True)
    copies = []
    for line in file_list.read_text().split():
        if line.startswith("+") or line.startswith("-"):
            raise SystemExit(f"sites.py: option {line} in {file_list} not handled")
    for name in file_list.read_text().split() + [str(wrapper)]:
        source = pathlib.Path(name)
        target = folder / source.name
        target.write_text(ONEHOT.sub(r"($countones(\1) == 1)", source.read_text()))
        copies.append(target)
    return copies


# -----------------------------------------------------------------------------
# Registers from the elaborated netlist
# -----------------------------------------------------------------------------

FLOP_CELLS = {"$dff", "$dffe", "$adff", "$adffe", "$aldff", "$aldffe", "$sdff", "$sdffe",
              "$sdffce", "$dffsr", "$dffsre"}
LATCH_CELLS = {"$dlatch", "$adlatch", "$dlatchsr"}


def run_yosys(copies, top, folder):
    netlist = folder / "flat.json"
    script = (f"read_slang {' '.join(str(c) for c in copies)} --top {top}; "
              f"hierarchy -top {top}; proc; flatten; write_json {netlist}")
    with open(folder / "yosys.log", "w") as log:
        status = subprocess.run(["yosys", "-q", "-p", script], stdout=log, stderr=subprocess.STDOUT)
    if status.returncode != 0:
        raise SystemExit(f"sites.py: Yosys failed, see {folder / 'yosys.log'}")
    return json.loads(netlist.read_text())["modules"][top]


def registers(module):
    """Register variables: name -> [kind, width, set of register bit offsets]."""
    owner = {}
    for name, net in module["netnames"].items():
        if net.get("hide_name"):
            continue
        for offset, bit in enumerate(net["bits"]):
            if isinstance(bit, int):
                owner.setdefault(bit, (name, offset))
    found = {}
    unnamed = 0
    for cell in module["cells"].values():
        kind = "flop" if cell["type"] in FLOP_CELLS else "latch" if cell["type"] in LATCH_CELLS \
            else None
        if kind is None:
            if cell["type"].startswith("$") and ("dff" in cell["type"] or "latch" in cell["type"]):
                raise SystemExit(f"sites.py: register cell {cell['type']} not handled")
            continue
        for bit in cell["connections"]["Q"]:
            if bit not in owner:
                unnamed += 1
                continue
            name, offset = owner[bit]
            entry = found.setdefault(name, [kind, len(module["netnames"][name]["bits"]), set()])
            if entry[0] != kind:
                raise SystemExit(f"sites.py: {name} holds both flops and latches")
            entry[2].add(offset)
    if unnamed:
        raise SystemExit(f"sites.py: {unnamed} register bits without a source name")
    memories = {name: (memory["width"], memory["size"])
                for name, memory in module.get("memories", {}).items()}
    return found, memories


# -----------------------------------------------------------------------------
# Declared shapes from the elaborated syntax tree
# -----------------------------------------------------------------------------

def run_slang(file_list, wrapper, top, folder):
    tree = folder / "ast.json"
    with open(folder / "slang.log", "w") as log:
        status = subprocess.run(["slang", "-f", str(file_list), str(wrapper), "--top", top,
                                 "--ast-json", str(tree), "--ast-json-detailed-types"],
                                stdout=log, stderr=subprocess.STDOUT)
    if status.returncode != 0:
        raise SystemExit(f"sites.py: slang failed, see {folder / 'slang.log'}")
    return json.loads(tree.read_text())


class Shapes:
    """Unpacked dimensions and enum types of every variable, by instance path."""

    def __init__(self, tree):
        self.nodes = {}
        self.index(tree)
        self.variables = {}
        for member in tree["design"]["members"]:
            if member.get("kind") == "Instance":
                self.scope(self.body(member), [])

    def index(self, node):
        if isinstance(node, dict):
            if "addr" in node:
                self.nodes.setdefault(node["addr"], node)
            for value in node.values():
                self.index(value)
        elif isinstance(node, list):
            for value in node:
                self.index(value)

    def resolve(self, ref):
        if isinstance(ref, dict):
            return ref
        if isinstance(ref, str):
            return self.nodes.get(int(ref.split()[0]))
        return None

    def body(self, instance):
        return self.resolve(instance["body"])

    def scope(self, node, path):
        for member in node.get("members", []):
            kind = member.get("kind")
            if kind == "Instance":
                self.scope(self.body(member), path + [member["name"]])
            elif kind == "GenerateBlock" and not member.get("isUninstantiated"):
                self.scope(member, path + [member["name"]] if member["name"] else path)
            elif kind == "GenerateBlockArray":
                for block in member.get("members", []):
                    if block.get("kind") != "GenerateBlock" or block.get("isUninstantiated"):
                        continue
                    index = [p["value"] for p in block.get("members", [])
                             if p.get("kind") == "Parameter" and p.get("isLocal")]
                    self.scope(block, path + [f"{member['name']}[{index[0]}]"])
            elif kind == "Variable":
                self.variables[".".join(path + [member["name"]])] = member["type"]

    def shape(self, path):
        """Unpacked index lists and whether the element is an enum; None if unknown."""
        if path not in self.variables:
            return None
        dims = []
        node = self.resolve(self.variables[path])
        enum = False
        while node is not None:
            kind = node.get("kind")
            if kind == "FixedSizeUnpackedArrayType":
                left, right = (int(x) for x in node["range"].strip("[]").split(":"))
                step = 1 if right >= left else -1
                dims.append(list(range(left, right + step, step)))
                node = self.resolve(node["elementType"])
            elif kind in ("TypeAlias", "TypeAliasType"):
                node = self.resolve(node["target"])
            elif kind == "EnumType":
                enum = True
                break
            else:
                break
        if node is None:
            enum = True
        return dims, enum


# -----------------------------------------------------------------------------
# Sites
# -----------------------------------------------------------------------------

Site = collections.namedtuple("Site", "unit kind path width enum")

# the candidate records are an SRAM macro in the chip, not flops
RECORD_RAM = "u_candidate_queue.u_records."


def unit_of(path):
    parts = path.split(".")
    if parts[0].startswith("g_copy"):
        return parts[1].removeprefix("u_") + parts[0].removeprefix("g_copy")
    if len(parts) == 1:
        return "top"
    return parts[0].removeprefix("u_")


def element_paths(path, dims):
    paths = [path]
    for dim in dims:
        paths = [f"{p}[{i}]" for p in paths for i in dim]
    return paths


def build_sites(found, memories, shapes, prefix):
    sites = []
    sram = 0
    flop_bits = 0
    variables = [(name, kind, width, bits) for name, (kind, width, bits) in found.items()]
    variables += [(name, "flop", width * size, None) for name, (width, size) in memories.items()]

    for name, kind, width, bits in sorted(variables):
        if not name.startswith(prefix):
            raise SystemExit(f"sites.py: {name} lies outside {prefix}")
        path = name[len(prefix):]
        if kind == "flop":
            flop_bits += len(bits) if bits is not None else width

        if path.startswith(RECORD_RAM):
            sram += len(bits) if bits is not None else width
            continue
        if bits is not None and len(bits) != width:
            raise SystemExit(f"sites.py: only {len(bits)} of the {width} bits of {path} "
                             "are registers")
        shape = shapes.shape(name)
        if shape is None:
            raise SystemExit(f"sites.py: {path} not found in the syntax tree")
        dims, enum = shape
        elements = element_paths(path, dims)
        if width % len(elements):
            raise SystemExit(f"sites.py: {path} has {width} bits in {len(elements)} elements")
        for element in elements:
            sites.append(Site(unit_of(path), kind, element, width // len(elements), enum))
    return sites, sram, flop_bits


# -----------------------------------------------------------------------------
# Outputs
# -----------------------------------------------------------------------------

def write_includes(sites, folder, hierarchy):
    flips = []
    checks = []
    for index, site in enumerate(sites):
        target = f"{hierarchy}.{site.path}"
        mask = f"({site.width}'(1) << position)"
        if site.enum:
            flips.append(f"  {index}: {target} = type({target})'({target} ^ {mask});")
        else:
            flips.append(f"  {index}: {target} = {target} ^ {mask};")
        checks.append(f"  {index}: return $bits({target});")
    header = ["// generated by dv/upset/sites.py, do not edit"]
    (folder / "lul_upset_flip.svh").write_text("\n".join(header + flips) + "\n")
    (folder / "lul_upset_bits.svh").write_text("\n".join(header + checks) + "\n")
    (folder / "lul_upset_count.svh").write_text(
        "\n".join(header + [f"localparam int UpsetSites = {len(sites)};"]) + "\n")


def write_table(sites, folder):
    with open(folder / "sites.tsv", "w") as table:
        for index, site in enumerate(sites):
            table.write(f"{index}\t{site.unit}\t{site.kind}\t{site.path}\t{site.width}\n")


def draw_plan(sites, count, seed, ramp, stretch, folder):
    generator = random.Random(seed)
    weights = [site.width for site in sites]
    with open(folder / "plan.txt", "w") as plan:
        for upset in range(count):
            index = generator.choices(range(len(sites)), weights=weights)[0]
            bit = generator.randrange(sites[index].width)
            offset = generator.randrange(ramp, stretch)
            plan.write(f"{upset} {index} {bit} {offset}\n")


def summary(sites, sram, flop_bits, folder):
    per_unit = collections.Counter()
    latches = 0
    for site in sites:
        per_unit[site.unit] += site.width
        if site.kind == "latch":
            latches += site.width
    lines = [f"{'unit':<26} bits drawn"]
    for unit in sorted(per_unit):
        lines.append(f"{unit:<26} {per_unit[unit]:>10}")
    lines.append(f"{'total':<26} {sum(per_unit.values()):>10}")
    lines.append("")
    lines.append(f"variables drawn              {len(sites)}")
    lines.append(f"clock-gate latch bits drawn  {latches}")
    lines.append(f"flop bits in the RTL         {flop_bits - sram}  (without the record RAM)")
    lines.append(f"record RAM bits, not drawn   {sram}")
    text = "\n".join(lines) + "\n"
    (folder / "summary.txt").write_text(text)
    return text


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, choices=["barrel", "endcap"])
    parser.add_argument("--files", default="rtl/lul.f")
    parser.add_argument("--out", required=True)
    parser.add_argument("--upsets", type=int, default=5000)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--ramp", type=int, default=300)
    parser.add_argument("--stretch", type=int, default=1200)
    args = parser.parse_args()

    folder = pathlib.Path(args.out)
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    top = f"lul_{args.build}"
    wrapper = pathlib.Path(f"rtl/{top}.sv")
    file_list = pathlib.Path(args.files)

    copies = copy_sources(file_list, wrapper, folder / "src")
    found, memories = registers(run_yosys(copies, top, folder))
    shapes = Shapes(run_slang(file_list, wrapper, top, folder))
    sites, sram, flop_bits = build_sites(found, memories, shapes, "u_top.")

    write_includes(sites, folder, "tb_top.dut")
    write_table(sites, folder)
    draw_plan(sites, args.upsets, args.seed, args.ramp, args.stretch, folder)
    sys.stdout.write(summary(sites, sram, flop_bits, folder))
    (folder / "flat.json").unlink()
    (folder / "ast.json").unlink()


if __name__ == "__main__":
    main()
