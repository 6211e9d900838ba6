#!/usr/bin/env python3
# ============================================================================
# tmr_hold.py : hold multiplexers of the TMR copies in a netlist
# ============================================================================

import argparse
import collections
import re
import subprocess
import sys
from pathlib import Path

SOLVER = ["yices-smt2", "--incremental"]

COPY = re.compile(r"^(.*copy_q)\[(\d+)\]\$")
MODULE = re.compile(r"^module (\S+)\(.*?^endmodule", re.S | re.M)
CELL = re.compile(r"^\s+(\S+)\s+(\\\S+ |\S+)\s*\((.*?)\);", re.S | re.M)
PIN = re.compile(r"\.(\w+)\(\s*(.*?)\s*\)(?:,|\s*$)", re.S)
ASSIGN = re.compile(r"^\s+assign\s+(.*?)\s*=\s*(.*?);", re.M)
CONSTANT = re.compile(r"^1'[bh]([01])$")
TOKEN = re.compile(r"\s*([A-Za-z_]\w*|[01]|[!'*&+|^()])")


def fail(message):
    sys.exit(f"tmr_hold.py: {message}")


# ----------------------------------------------------------------------------
# Cell functions from the Liberty file
# ----------------------------------------------------------------------------

def parse_function(text):
    """A Liberty function as a nested tuple: ('or', a, b), ('not', a), 'PIN', True."""
    tokens = TOKEN.findall(text)
    position = 0

    def peek():
        return tokens[position] if position < len(tokens) else None

    def take():
        nonlocal position
        position += 1
        return tokens[position - 1]

    def binary(operators, kind, below):
        node = below()
        while peek() in operators:
            take()
            node = (kind, node, below())
        return node

    def unary():
        token = take()
        if token == "!":
            return ("not", unary())
        if token == "(":
            node = either()
            take()
        else:
            node = {"0": False, "1": True}.get(token, token)
        while peek() == "'":
            take()
            node = ("not", node)
        return node

    def both():
        return binary(("*", "&"), "and", unary)

    def exclusive():
        return binary(("^",), "xor", both)

    def either():
        return binary(("+", "|"), "or", exclusive)

    return either()


def cell_functions(liberty):
    """{cell: {output pin: parsed function}} of the combinational cells."""
    functions = {}
    sequential = set()
    cell = pin = None
    for line in liberty.read_text().splitlines():
        if match := re.match(r"\s*cell\s*\(\s*\"?(\w+)", line):
            cell, pin = match.group(1), None
            functions[cell] = {}
        elif re.match(r"\s*(ff|latch|clock_gating_integrated_cell)\b", line):
            sequential.add(cell)
        elif match := re.match(r"\s*pin\s*\(\s*\"?(\w+)", line):
            pin = match.group(1)
        elif (match := re.match(r'\s*function\s*:\s*"(.*)"', line)) and cell and pin:
            functions[cell][pin] = parse_function(match.group(1))
    return {cell: pins for cell, pins in functions.items() if cell not in sequential}


def gate_enables(netlist):
    """{clock-gate module: port on the cell's GATE pin}."""
    ports = {}
    for match in MODULE.finditer(netlist):
        if match.group(1).startswith("lul_clock_gate"):
            gate = re.search(r"\.GATE\(\s*(\S+?)\s*\)", match.group(0))
            if gate:
                ports[match.group(1)] = gate.group(1)
    return ports


def port_constants(netlist, functions):
    """{module: {input port: True or False}} for ports tied the same way in every instance."""
    bodies = {match.group(1): match.group(0) for match in MODULE.finditer(netlist)}
    children = collections.defaultdict(list)
    parents = collections.Counter()
    for name, body in bodies.items():
        for cell, _, pins in CELL.findall(body):
            if cell in bodies:
                children[name].append((cell, dict(PIN.findall(pins))))
                parents[cell] += 1
    constants = {}
    ready = [name for name in bodies if parents[name] == 0]
    while ready:
        name = ready.pop()
        known = constants.setdefault(name, {})
        ties = {}
        for cell, _, pins in CELL.findall(bodies[name]):
            for pin, net in PIN.findall(pins):
                function = functions.get(cell, {}).get(pin)
                if function is True or function is False:
                    ties[net.strip()] = function
        for child, connections in children[name]:
            seen = {}
            for port, net in connections.items():
                net = net.strip()
                if match := CONSTANT.match(net):
                    seen[port] = match.group(1) == "1"
                elif net in ties:
                    seen[port] = ties[net]
                elif net in known:
                    seen[port] = known[net]
            if child in constants:
                constants[child] = {port: value for port, value in constants[child].items()
                                    if seen.get(port) == value}
            else:
                constants[child] = seen
            parents[child] -= 1
            if parents[child] == 0:
                ready.append(child)
    return constants


# ----------------------------------------------------------------------------
# One module as SMT queries
# ----------------------------------------------------------------------------

class Module:
    def __init__(self, body, functions, gate_ports, constants):
        self.drivers = {port: (value, {}) for port, value in constants.items()}
        self.flops = []
        self.gates = {}
        for cell, instance, pins in CELL.findall(body):
            connections = {pin: net.strip() for pin, net in PIN.findall(pins)}
            instance = instance.strip().lstrip("\\")
            if cell in functions:
                for pin, function in functions[cell].items():
                    if pin in connections:
                        self.drivers[connections[pin]] = (function, connections)
            elif cell in gate_ports:
                self.gates[connections.get("clk_o")] = connections.get(gate_ports[cell])
            elif (match := COPY.match(instance)) and "D" in connections:
                self.flops.append((match.group(1), int(match.group(2)), instance, connections))
                if "Q_N" in connections:
                    self.drivers[connections["Q_N"]] = (("not", "Q"), connections)
        for target, source in ASSIGN.findall(body):
            self.drivers.setdefault(target.strip(), ("A", {"A": source.strip()}))
        self.names = {}

    def name(self, net):
        if net not in self.names:
            self.names[net] = f"n{len(self.names)}"
        return self.names[net]

    def cone(self, targets, leaves):
        """Nets that drive the targets, in an order that defines inputs first."""
        order, seen = [], set()
        for target in targets:
            stack = [(target, False)]
            while stack:
                net, expanded = stack.pop()
                if expanded:
                    order.append(net)
                    continue
                if net in seen:
                    continue
                seen.add(net)
                stack.append((net, True))
                if net in self.drivers and net not in leaves:
                    function, connections = self.drivers[net]
                    for pin in pins_of(function):
                        if pin in connections:
                            stack.append((connections[pin], False))
        return order

    def term(self, function, connections, version, flipped):
        if function is True or function is False:
            return "true" if function else "false"
        if isinstance(function, str):
            net = connections.get(function)
            return "false" if net is None else self.symbol(net, version, flipped)
        operands = " ".join(self.term(part, connections, version, flipped)
                            for part in function[1:])
        return f"({function[0]} {operands})"

    def symbol(self, net, version, flipped):
        if match := CONSTANT.match(net):
            return "true" if match.group(1) == "1" else "false"
        if net in self.drivers or net in flipped:
            return f"{self.name(net)}_{version}"
        return self.name(net)


def pins_of(function):
    if isinstance(function, str):
        return [function]
    if isinstance(function, tuple):
        return [pin for part in function[1:] for pin in pins_of(part)]
    return []


# A copy keeps its hold multiplexer when its next value can follow its own
# output while the other two copies agree, so that the vote cannot tell. The
# logic before the copy is built twice, once with the copy's outputs and once
# with their complements, and the solver is asked whether the next value of a
# bit can differ. Without the multiplexer the copy is read only through the
# vote and the answer is unsat. A copy whose clock gate can never close loads
# on every clock and has no multiplexer to keep.
def queries(module, polarity):
    """SMT text and, in its order, one (kind, register, copy) per check-sat."""
    registers = collections.defaultdict(list)
    for register, bit, instance, connections in module.flops:
        registers[register].append((bit, instance, connections))

    lines, answers = [], []
    for register, bits in registers.items():
        width = len(bits) // 3
        if width * 3 != len(bits):
            fail(f"{register}: {len(bits)} copy bits, not three copies")
        for copy in range(3):
            tried = [(bit, connections) for bit, instance, connections in bits
                     if bit // width == copy]
            others = collections.defaultdict(list)
            for bit, instance, connections in bits:
                if bit // width != copy:
                    inverted = polarity.get(instance) == "inverted"
                    others[bit % width].append((connections["Q"], inverted))
            flipped = {connections["Q"] for _, connections in tried}
            enables = [module.gates.get(connections.get("CLK")) for _, connections in tried]
            targets = [connections["D"] for _, connections in tried]
            targets += [enable for enable in enables if enable]
            order = module.cone(targets, flipped)

            lines.append("(push 1)")
            for net in order:
                if net in flipped:
                    lines.append(f"(declare-const {module.name(net)}_a Bool)")
                    lines.append(f"(define-fun {module.name(net)}_b () Bool "
                                 f"(not {module.name(net)}_a))")
                elif net not in module.drivers and not CONSTANT.match(net):
                    lines.append(f"(declare-const {module.name(net)} Bool)")
            for pair in others.values():
                (first, first_inverted), (second, second_inverted) = pair
                if first in order and second in order:
                    equal = "=" if first_inverted == second_inverted else "distinct"
                    lines.append(f"(assert ({equal} {module.symbol(first, 'a', flipped)} "
                                 f"{module.symbol(second, 'a', flipped)}))")
            for net in order:
                if net in module.drivers and net not in flipped:
                    function, connections = module.drivers[net]
                    for version in "ab":
                        lines.append(f"(define-fun {module.name(net)}_{version} () Bool "
                                     f"{module.term(function, connections, version, flipped)})")
            for index, (bit, connections) in enumerate(tried):
                data = connections["D"]
                lines.append(f"(declare-const p{index} Bool)")
                lines.append(f"(assert (= p{index} (distinct "
                             f"{module.symbol(data, 'a', flipped)} "
                             f"{module.symbol(data, 'b', flipped)})))")
                lines.append(f"(check-sat-assuming (p{index}))")
                answers.append(("hold", register, copy))
                enable = enables[index]
                if enable:
                    lines.append(f"(declare-const c{index} Bool)")
                    lines.append(f"(assert (= c{index} (not "
                                 f"{module.symbol(enable, 'a', flipped)})))")
                    lines.append(f"(check-sat-assuming (c{index}))")
                    answers.append(("closes", register, copy))
                else:
                    answers.append(("ungated", register, copy))
            lines.append("(pop 1)")
    return "\n".join(lines), answers


def solve(text, answers):
    script = "(set-logic QF_UF)\n" + text + "\n(exit)\n"
    result = subprocess.run(SOLVER, input=script, capture_output=True, text=True, check=False)
    replies = result.stdout.split()
    expected = sum(1 for kind, _, _ in answers if kind != "ungated")
    if result.returncode != 0 or len(replies) != expected or set(replies) - {"sat", "unsat"}:
        fail(f"solver: exit {result.returncode}, {len(replies)} of {expected} answers, "
             f"{result.stderr.strip()[:200]}")
    replies = iter(replies)
    return [next(replies) == "sat" if kind != "ungated" else True for kind, _, _ in answers]


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser(description="Count TMR copy bits with a hold multiplexer.")
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--liberty", required=True, type=Path)
    parser.add_argument("--registers", required=True, type=Path)
    parser.add_argument("--counts", required=True, type=Path)
    args = parser.parse_args()
    for path in (args.netlist, args.liberty, args.registers, args.counts):
        if not path.is_file():
            fail(f"{path}: missing")

    # polarity of each copy cell, by its name inside its module
    polarity = {}
    for line in args.registers.read_text().splitlines():
        fields = line.split("\t")
        if len(fields) >= 5 and "copy_q[" in fields[0]:
            polarity[fields[2].rsplit("/", 1)[-1]] = fields[4]

    functions = cell_functions(args.liberty)
    netlist = args.netlist.read_text()
    gate_ports = gate_enables(netlist)
    constants = port_constants(netlist, functions)
    counts = collections.Counter()
    lost = collections.Counter()
    for match in MODULE.finditer(netlist):
        if "copy_q[" not in match.group(0):
            continue
        module = Module(match.group(0), functions, gate_ports, constants.get(match.group(1), {}))
        text, answers = queries(module, polarity)
        results = solve(text, answers)
        for index in range(0, len(answers), 2):
            (_, register, _), hold, closes = answers[index], results[index], results[index + 1]
            if hold:
                counts["hold"] += 1
            elif not closes:
                counts["loads"] += 1
            else:
                lost[f"{match.group(1)} {register}"] += 1

    with args.counts.open("a") as out:
        out.write(f"tmr copy bits with a hold multiplexer {counts['hold']}\n")
        out.write(f"tmr copy bits loaded on every clock {counts['loads']}\n")
        out.write(f"tmr copy bits without a hold multiplexer {sum(lost.values())}\n")
    for register, bits in sorted(lost.items()):
        print(f"tmr_hold.py: no hold multiplexer on {bits} copy bits of {register}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
