#!/usr/bin/env python3
"""Write a netlist with every standard cell replaced by its Liberty function.

The functions come from the cell libraries as Yosys writes them after read_liberty and proc
(write_json). Each cell output becomes one continuous assignment and each flop one always block.
A cell output that only one other cell reads, and nothing else names, is written into that
cell's expression instead, up to INLINE_LIMIT nodes. Instances of other modules (the macros),
ports, other wires and assignments are copied unchanged.
"""

import argparse
import collections
import json
import re
import sys

GATES = {
    "$_AND_": "({A} & {B})",
    "$_OR_": "({A} | {B})",
    "$_NOT_": "(~{A})",
    "$_ANDNOT_": "({A} & ~{B})",
}
CONSTANTS = {"0": "1'b0", "1": "1'b1"}
INLINE_LIMIT = 48

ATTRIBUTE = re.compile(r"^\s*\(\*.*\*\)\s*$")
INSTANCE = re.compile(r"^\s*([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
PIN = re.compile(r"^\s*\.(\w+)\((.*)\),?\s*$")
END = re.compile(r"^\s*\);\s*$")
WIRE = re.compile(r"^\s*wire\s+(\\\S+|[A-Za-z_][\w$]*)\s*;\s*$")
NAME = re.compile(r"\\\S+|[A-Za-z_][\w$]*(?:\[\d+\])?")
OPERATOR = re.compile(r"[&|~]")


class Unsupported(Exception):
    pass


class Cell:
    """The outputs of one cell type as expressions of its pins and state, and its flops."""

    def __init__(self, name, module):
        self.name = name
        self.inputs, self.outputs = {}, {}
        for pin, port in module["ports"].items():
            if len(port["bits"]) != 1:
                raise Unsupported(f"bus pin {pin}")
            bit = port["bits"][0]
            if port["direction"] == "input":
                self.inputs[bit] = pin
            elif port["direction"] == "output":
                self.outputs[pin] = bit
            else:
                raise Unsupported(f"{port['direction']} pin {pin}")
        names = {}
        for net, entry in module["netnames"].items():
            if not entry["hide_name"] and net not in module["ports"]:
                for bit in entry["bits"]:
                    names.setdefault(bit, net)
        self.gates, self.flops = {}, {}
        for cell in module["cells"].values():
            kind, ports = cell["type"], cell["connections"]
            if kind in GATES:
                self.gates[ports["Y"][0]] = (kind, ports)
            elif kind == "$_DFF_P_":
                clock = ports["C"][0]
                if clock not in self.inputs:
                    raise Unsupported("flop clock not from a pin")
                state = names.get(ports["Q"][0], f"q{len(self.flops)}")
                self.flops[ports["Q"][0]] = (state, clock, ports["D"][0])
            else:
                raise Unsupported(f"cell {kind}")
        self.templates = {pin: self.expression(bit, set()) for pin, bit in self.outputs.items()}
        self.operators = {pin: len(OPERATOR.findall(template))
                          for pin, template in self.templates.items()}

    def expression(self, bit, seen):
        if isinstance(bit, str):
            if bit not in CONSTANTS:
                raise Unsupported(f"constant {bit}")
            return CONSTANTS[bit]
        if bit in self.inputs:
            return "{pin_" + self.inputs[bit] + "}"
        if bit in self.flops:
            return "{state_" + self.flops[bit][0] + "}"
        if bit not in self.gates or bit in seen:
            raise Unsupported(f"undriven or looped net {bit}")
        kind, ports = self.gates[bit]
        inner = seen | {bit}
        return GATES[kind].format(**{port: self.expression(ports[port][0], inner)
                                     for port in ports if port != "Y"})

    def states(self, pin):
        return [flop for flop in self.flops.values()
                if "{state_" + flop[0] + "}" in self.templates[pin]]


class Instance:
    __slots__ = ("cell", "name", "pins")

    def __init__(self, cell, name, pins):
        self.cell, self.name, self.pins = cell, name, pins


def read_cells(path):
    with open(path) as handle:
        modules = json.load(handle)["modules"]
    cells, unsupported = {}, {}
    for name, module in modules.items():
        try:
            cells[name] = Cell(name, module)
        except Unsupported as reason:
            unsupported[name] = str(reason)
    return cells, unsupported


def read_netlist(path, cells, unsupported):
    """The netlist in order, as lines of text and standard cell instances."""
    items, kept = [], collections.Counter()
    with open(path) as handle:
        lines = iter(handle)
        for line in lines:
            if ATTRIBUTE.match(line):
                continue
            match = INSTANCE.match(line)
            kind = match.group(1) if match else None
            if kind in unsupported:
                sys.exit(f"error: {kind} {match.group(2)} has no model: {unsupported[kind]}")
            if kind not in cells:
                if kind and kind != "module":
                    kept[kind] += 1
                items.append(line)
                continue
            instance, pins = match.group(2), {}
            for pin_line in lines:
                if END.match(pin_line):
                    break
                pin = PIN.match(pin_line)
                if not pin:
                    sys.exit(f"error: unparsed pin of {kind} {instance}: {pin_line.strip()}")
                if pin.group(2).strip():
                    pins[pin.group(1)] = pin.group(2).strip()
            else:
                sys.exit(f"error: {kind} {instance} is not closed")
            cell = cells[kind]
            unknown = set(pins) - set(cell.inputs.values()) - set(cell.outputs)
            if unknown:
                sys.exit(f"error: {kind} {instance} has unknown pins {sorted(unknown)}")
            for pin in cell.inputs.values():
                if pin not in pins:
                    sys.exit(f"error: input {pin} of {kind} {instance} is not connected")
            items.append(Instance(cell, instance, pins))
    return items, kept


class Writer:
    def __init__(self, items):
        self.items = items
        self.drivers, readers, named, declared = {}, collections.Counter(), set(), set()
        for item in items:
            if isinstance(item, str):
                wire = WIRE.match(item)
                if wire:
                    declared.add(wire.group(1))
                else:
                    named.update(NAME.findall(item))
                continue
            for pin in item.cell.inputs.values():
                readers[item.pins[pin]] += 1
            for pin in item.cell.outputs:
                if pin in item.pins and not item.cell.states(pin):
                    self.drivers[item.pins[pin]] = (item, pin)
        self.candidates = {net for net in self.drivers
                           if readers[net] == 1 and net in declared and net not in named}
        self.inlined = set()
        self.choose()

    def choose(self):
        """Inline every candidate whose expression stays within INLINE_LIMIT nodes."""
        cost = {}
        for root in self.candidates:
            stack, open_nets = [root], set()
            while stack:
                net = stack[-1]
                if net in cost:
                    stack.pop()
                    continue
                item, pin = self.drivers[net]
                inputs = [item.pins[name] for name in item.cell.inputs.values()]
                waiting = [other for other in inputs
                           if other in self.candidates and other not in cost]
                if waiting:
                    if net in open_nets:
                        sys.exit(f"error: combinational loop through {net}")
                    open_nets.add(net)
                    stack.extend(waiting)
                    continue
                stack.pop()
                size = 1 + item.cell.operators[pin] + sum(
                    cost[other] if other in self.candidates else 1 for other in inputs)
                if size <= INLINE_LIMIT:
                    self.inlined.add(net)
                    cost[net] = size
                else:
                    cost[net] = 1

    def operand(self, net):
        if net in self.inlined:
            item, pin = self.drivers[net]
            return self.expression(item, pin)
        return net + " " if net.startswith("\\") else net

    def values(self, item):
        return {"pin_" + pin: self.operand(item.pins[pin]) for pin in item.cell.inputs.values()}

    def expression(self, item, pin, values=None):
        return item.cell.templates[pin].format(**(values or self.values(item)))

    def write(self, out):
        for item in self.items:
            if isinstance(item, str):
                wire = WIRE.match(item)
                if not (wire and wire.group(1) in self.inlined):
                    out.write(item)
                continue
            cell, base = item.cell, item.name.lstrip("\\")
            driven = [pin for pin in cell.outputs
                      if pin in item.pins and item.pins[pin] not in self.inlined]
            if not driven:
                continue
            values = self.values(item)
            for pin in driven:
                for state, clock, data in cell.states(pin):
                    reg = f"\\{base}.{state} "
                    if "state_" + state in values:
                        continue
                    values["state_" + state] = reg
                    out.write(f"  reg {reg};\n  always @(posedge {values['pin_' + cell.inputs[clock]]}) "
                              f"{reg} <= {cell.expression(data, set()).format(**values)};\n")
            for pin in driven:
                out.write(f"  assign {self.operand(item.pins[pin])} = "
                          f"{self.expression(item, pin, values)};\n")


def write_sample(path, cells, kinds):
    """Every converted cell type once with its pins as ports, and once more in a chain in which
    each cell reads the one before, so that the chain is written as nested expressions."""
    ports, wires, instances = [], [], []
    previous = None
    for index, kind in enumerate(sorted(kinds)):
        cell = cells[kind]
        clocks = {cell.inputs[clock] for _, clock, _ in cell.flops.values()}
        pins = [*cell.inputs.values(), *cell.outputs]
        ports += [(f"cell{index}_{pin}", pin in cell.outputs) for pin in pins]
        connections = {pin: f"cell{index}_{pin}" for pin in pins}
        instances.append((kind, f"cell{index}", connections))
        data = [pin for pin in cell.inputs.values() if pin not in clocks]
        if not data or len(cell.outputs) != 1:
            continue
        connections = {pin: f"chain{index}_{pin}" for pin in cell.inputs.values()}
        ports += [(name, False) for pin, name in connections.items()
                  if not (pin == data[0] and previous)]
        if previous:
            connections[data[0]] = previous
        previous = f"link{index}"
        wires.append(previous)
        connections[next(iter(cell.outputs))] = previous
        instances.append((kind, f"chain{index}", connections))
    ports.append(("chain_out", True))
    with open(path, "w") as out:
        out.write(f"module ptg_cell_sample({', '.join(name for name, _ in ports)});\n")
        for name, output in ports:
            out.write(f"  {'output' if output else 'input'} {name};\n")
        for wire in wires:
            out.write(f"  wire {wire};\n")
        for kind, name, connections in instances:
            pins = ",\n".join(f"    .{pin}({net})" for pin, net in connections.items())
            out.write(f"  {kind} \\{name}.{kind}  (\n{pins}\n  );\n")
        out.write(f"  assign chain_out = {previous};\nendmodule\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cells", required=True, help="cell libraries, Yosys write_json")
    parser.add_argument("--output", required=True)
    parser.add_argument("--sample", help="write one instance of every converted cell type here")
    parser.add_argument("netlist")
    args = parser.parse_args()

    cells, unsupported = read_cells(args.cells)
    items, kept = read_netlist(args.netlist, cells, unsupported)
    writer = Writer(items)
    with open(args.output, "w") as out:
        writer.write(out)
    counts = collections.Counter(item.cell.name for item in items if isinstance(item, Instance))
    if args.sample:
        write_sample(args.sample, cells, counts)
    print(f"netlist: {sum(counts.values())} cells as functions ({len(counts)} types), "
          f"{len(writer.inlined)} outputs written into their reader; "
          f"{sum(kept.values())} other instances kept: "
          + ", ".join(f"{count} {kind}" for kind, count in sorted(kept.items())))


if __name__ == "__main__":
    main()
