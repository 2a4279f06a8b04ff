#!/usr/bin/env python3
"""Drivers of the unit outputs in a netlist that keeps the units' borders."""

import argparse
import re
import sys
from collections import Counter

MODULE = re.compile(r"^\s*module\s+(\\\S+|[\w$]+)")
DECLARATION = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(-?\d+):(-?\d+)\]\s+)?(.*?);?\s*$")
INSTANCE = re.compile(r"^\s*(\\\S+|[\w$]+)\s+(\\\S+|[\w$]+)\s*\((.*)\)\s*;\s*$", re.S)
CONNECTION = re.compile(r"\.(\w+)\s*\(\s*(.*?)\s*\)\s*(?:,|$)", re.S)
ASSIGN = re.compile(r"^\s*assign\s+(.*?)\s*=\s*(.*?)\s*;\s*$", re.S)
COMMENT = re.compile(r"/\*.*?\*/|//.*$", re.M)

# Output pins of the ASAP7 cells and SRAM macros
OUTPUT_PINS = {"Y", "Q", "QN", "H", "L", "CON", "SN"}
OUTPUT_PREFIXES = ("rd_out",)


def plain(name):
    name = name.strip()
    return name[1:].rstrip() if name.startswith("\\") else name


def bits(name, declaration):
    direction, width, low = declaration
    if width == 1 and low is None:
        return [name]
    return [f"{name}[{low + index}]" for index in range(width)]


def read_netlist(path):
    """Ports, cell instances and assigns of every module"""
    modules = {}
    current = None
    statement = ""
    with open(path) as netlist:
        for line in netlist:
            if "/" in line:
                line = COMMENT.sub("", line)
            if line.strip() == "endmodule":
                current, statement = None, ""
                continue
            statement += line
            if ";" not in line:
                continue
            text, statement = statement.strip(), ""
            if current is None:
                match = MODULE.match(text)
                if match:
                    current = {"ports": {}, "cells": [], "assigns": []}
                    modules[plain(match[1])] = current
                continue
            match = DECLARATION.match(text)
            if match:
                width, low = 1, None
                if match[2] is not None:
                    width = abs(int(match[2]) - int(match[3])) + 1
                    low = min(int(match[2]), int(match[3]))
                for port in match[4].rstrip(";").split(","):
                    current["ports"][plain(port)] = (match[1], width, low)
                continue
            match = ASSIGN.match(text)
            if match:
                current["assigns"].append((plain(match[1]), plain(match[2])))
                continue
            if text.startswith("wire"):
                match = re.match(r"^wire\s+\[(-?\d+):(-?\d+)\]\s+(.*?);", text)
                if match:
                    width = abs(int(match[1]) - int(match[2])) + 1
                    low = min(int(match[1]), int(match[2]))
                    for name in match[3].split(","):
                        current.setdefault("wires", {})[plain(name)] = (width, low)
                continue
            match = INSTANCE.match(text)
            if match:
                pins = {pin: plain(net) for pin, net in CONNECTION.findall(match[3])}
                current["cells"].append((plain(match[1]), plain(match[2]), pins))
    return modules


def is_output_pin(pin):
    return pin in OUTPUT_PINS or pin.startswith(OUTPUT_PREFIXES)


def unit_modules(modules, top):
    """Instance name and module of every instance in the top that is a module
    of the netlist"""
    return [(instance, cell) for cell, instance, _ in modules[top]["cells"] if cell in modules]


def classify(modules, name):
    """Each output bit of a module with the cell that drives it and a kind:
    tie, feedthrough (a buffer or inverter fed by a port or a tie), logic,
    part (an output of a module instance inside it), or none. The layout
    keeps only these drivers of unit outputs: ties and feedthroughs, which tie
    repair and buffer removal would move or join to the net behind them, and
    drivers whose output no unit reads, which the layout would remove as dead
    logic across the units' borders."""
    module = modules[name]
    widths = bus_widths(module)
    drivers = {}
    for cell, instance, pins in module["cells"]:
        for pin, net in pins.items():
            if cell in modules and modules[cell]["ports"][pin][0] == "output":
                for bit in expand(net, widths):
                    drivers[bit] = (cell, instance, pins)
            elif cell not in modules and is_output_pin(pin):
                drivers[net] = (cell, instance, pins)
    assigned = {left: right for left, right in module["assigns"]}
    port_bits = set()
    for name, declaration in module["ports"].items():
        port_bits.update(bits(name, declaration))

    result = []
    for name, declaration in module["ports"].items():
        if declaration[0] != "output":
            continue
        for bit in bits(name, declaration):
            driver = drivers.get(bit)
            if driver is None:
                result.append((bit, None, "assigned" if bit in assigned else "none"))
                continue
            cell, instance, pins = driver
            if cell in modules:
                kind = "part"
            elif cell.startswith("TIE"):
                kind = "tie"
            elif cell.startswith(("BUF", "HB", "INV")):
                source = pins.get("A", "")
                fed_by_tie = source in drivers and drivers[source][0].startswith("TIE")
                kind = "feedthrough" if source in port_bits or fed_by_tie else "logic"
            else:
                kind = "logic"
            result.append((bit, instance, kind))
    return result


def expand(text, widths):
    """Bit nets of a connection, most significant first"""
    text = text.strip()
    if text.startswith("{") and text.endswith("}"):
        result = []
        for item in text[1:-1].split(","):
            result += expand(item, widths)
        return result
    name = plain(text)
    if name in widths and not name.endswith("]"):
        width, low = widths[name]
        return [f"{name}[{low + index}]" for index in reversed(range(width))]
    return [name]


def bus_widths(module):
    widths = {name: (width, low or 0) for name, (_, width, low) in module["ports"].items()
              if width > 1 or low is not None}
    widths.update(module.get("wires", {}))
    return widths


def loaded_inputs(modules, name):
    """Input bits of a module that a cell inside it reads, or a module
    instance inside it reads in turn"""
    module = modules[name]
    widths = bus_widths(module)
    loads = set()
    for cell, _, pins in module["cells"]:
        inner = modules.get(cell)
        read = loaded_inputs(modules, cell) if inner else None
        for pin, net in pins.items():
            if inner is None:
                if not is_output_pin(pin):
                    loads.update(expand(net, widths))
                continue
            declaration = inner["ports"][pin]
            if declaration[0] == "output":
                continue
            for bit, net_bit in zip(reversed(bits(pin, declaration)), expand(net, widths)):
                if bit in read:
                    loads.add(net_bit)
    for _, right in module["assigns"]:
        loads.update(expand(right, widths))
    return loads


def unread_outputs(modules, top, units, unread_ports=()):
    """Output bits of each unit instance whose net in the top has no reader,
    counting an input of a unit that nothing inside the unit reads as none,
    and the top's own outputs in unread_ports as none"""
    module = modules[top]
    widths = bus_widths(module)
    unit_loads = {cell: loaded_inputs(modules, cell) for _, cell in units}
    readers = set()
    driven_by_unit = {}
    for name, (direction, width, low) in module["ports"].items():
        if direction == "output":
            readers.update(bits(name, (direction, width, low)))
    readers.difference_update(unread_ports)
    for left, right in module["assigns"]:
        readers.update(expand(right, widths))
    unit_names = {instance: cell for instance, cell in units}
    for cell, instance, pins in module["cells"]:
        ports = modules[cell]["ports"] if instance in unit_names else None
        for pin, net in pins.items():
            nets = expand(net, widths)
            if ports is None:
                if not is_output_pin(pin):
                    readers.update(nets)
                continue
            direction, width, low = ports[pin]
            port_bits = list(reversed(bits(pin, (direction, width, low))))
            if direction == "output":
                for bit, net_bit in zip(port_bits, nets):
                    driven_by_unit[instance, bit] = net_bit
            else:
                for bit, net_bit in zip(port_bits, nets):
                    if bit in unit_loads[unit_names[instance]]:
                        readers.add(net_bit)
    unread = {}
    for (instance, bit), net in driven_by_unit.items():
        if net not in readers:
            unread.setdefault(instance, set()).add(bit)
    return unread


def unread_gates(modules, top, units):
    """Cells of the top whose outputs only unit inputs read, each an input
    that nothing inside its unit reads. The layout would remove them as dead
    logic and leave those unit inputs on nets without a driver."""
    module = modules[top]
    widths = bus_widths(module)
    unit_names = {instance: cell for instance, cell in units}
    unit_loads = {cell: loaded_inputs(modules, cell) for _, cell in units}
    readers = set()
    unused = set()
    for name, (direction, width, low) in module["ports"].items():
        if direction == "output":
            readers.update(bits(name, (direction, width, low)))
    for _, right in module["assigns"]:
        readers.update(expand(right, widths))
    for cell, instance, pins in module["cells"]:
        for pin, net in pins.items():
            nets = expand(net, widths)
            if instance not in unit_names:
                if not is_output_pin(pin):
                    readers.update(nets)
                continue
            direction, width, low = modules[cell]["ports"][pin]
            if direction != "input":
                continue
            for bit, net_bit in zip(reversed(bits(pin, (direction, width, low))), nets):
                (readers if bit in unit_loads[cell] else unused).add(net_bit)
    gates = []
    for cell, instance, pins in module["cells"]:
        if instance in unit_names:
            continue
        outputs = [net for pin, net in pins.items() if is_output_pin(pin)]
        if outputs and all(net not in readers for net in outputs) and any(net in unused for net in outputs):
            gates.append(instance)
    return gates


def check_borders(modules, top, path, unread_ports, keep):
    """Prints the drivers of the outputs of each module instance in the top,
    adds the cells to keep to keep, by their path, and goes on into each
    instance that holds module instances of its own (the parts of a unit).
    Returns the count of output bits without a driver."""
    units = unit_modules(modules, top)
    unread = unread_outputs(modules, top, units, unread_ports)
    undriven = 0
    for instance, cell in sorted(units):
        kinds = classify(modules, cell)
        counts = Counter(kind for _, _, kind in kinds)
        missing = [bit for bit, _, kind in kinds if kind in ("none", "assigned")]
        undriven += len(missing)
        unread_bits = unread.get(instance, set())
        keep += [f"{path}{instance}/{driver}" for bit, driver, kind in kinds
                 if kind in ("tie", "feedthrough") or (driver and bit in unread_bits and kind != "part")]
        summary = " ".join(f"{kind} {counts[kind]}" for kind in sorted(counts))
        summary += f", unread in the top {len(unread_bits)}"
        print(f"{path + instance:<28} {cell:<28} {summary}")
        for bit in missing[:8]:
            print(f"  no driver: {bit}")

    gates = unread_gates(modules, top, units)
    keep += [path + gate for gate in gates]
    print(f"border_drivers: {len(gates)} cells of {path.rstrip('/') or 'the top'} "
          "that only unused unit inputs read")

    for instance, cell in sorted(units):
        if unit_modules(modules, cell):
            undriven += check_borders(modules, cell, f"{path}{instance}/", unread.get(instance, ()), keep)
    return undriven


def escape(name):
    return name.replace("[", "\\[").replace("]", "\\]")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("--top", required=True)
    parser.add_argument("--keep", help="write the Tcl list border_cells of the cells that drive "
                        "unit outputs as ties or feedthroughs, that drive unit outputs "
                        "that nothing in the top reads, or whose outputs only unused unit "
                        "inputs read")
    parser.add_argument("--check", action="store_true",
                        help="fail when a unit output bit has no driver")
    args = parser.parse_args()

    modules = read_netlist(args.netlist)
    if args.top not in modules:
        sys.exit(f"border_drivers: no module {args.top} in {args.netlist}")
    if not unit_modules(modules, args.top):
        sys.exit("border_drivers: the top has no instance of a netlist module")
    keep = []
    undriven = check_borders(modules, args.top, "", (), keep)

    if args.keep:
        with open(args.keep, "w") as handle:
            handle.write("# Generated by syn/border_drivers.py from the synthesized netlist\n")
            handle.write("set border_cells {\n")
            for name in sorted(set(keep)):
                handle.write(f"  {{{escape(name)}}}\n")
            handle.write("}\n")
        print(f"border_drivers: {len(set(keep))} cells kept at unit outputs")
    print(f"border_drivers: {undriven} unit output bits without a driver")
    return 1 if args.check and undriven else 0


if __name__ == "__main__":
    sys.exit(main())
