#!/usr/bin/env python3
"""Joins unit inputs that no unit reads to the net of their signal."""

# A unit input with no load inside its unit has no wire and no gate behind
# it, so the layout treats its net as dead. When it rebuilds the driver side
# of such a net, the pin can stay on the old net, which then has no driver, or
# on a net that now carries another value (an inverter of a pair removed). We
# join each such pin to the net that carries its signal in the routed top,
# found from the synthesized netlist through buffers and pairs of inverters,
# and refuse any undriven pin that its unit reads, or whose signal cannot be
# traced that way.

import argparse
import re
import sys

from border_drivers import bits, bus_widths, expand, is_output_pin, loaded_inputs, read_netlist

BUFFERS = ("BUF", "HB")
INVERTERS = ("INV",)


def top_connections(modules, top):
    """Per unit instance and pin bit, the net in the top, and the nets that
    something in the top or a top input drives"""
    module = modules[top]
    widths = bus_widths(module)
    pins = {}
    driven = {}
    for name, declaration in module["ports"].items():
        if declaration[0] == "input":
            for bit in bits(name, declaration):
                driven[bit] = ("port", bit)
    for left, right in module["assigns"]:
        for net in expand(left, widths):
            driven[net] = ("assign", right)
    for cell, instance, connections in module["cells"]:
        unit = modules.get(cell)
        for pin, net in connections.items():
            nets = expand(net, widths)
            if unit is None:
                if is_output_pin(pin):
                    for bit in nets:
                        driven[bit] = ("cell", cell, instance, connections)
                continue
            declaration = unit["ports"][pin]
            for bit, net_bit in zip(reversed(bits(pin, declaration)), nets):
                pins[instance, bit] = (declaration[0], net_bit)
                if declaration[0] == "output":
                    driven[net_bit] = ("unit", instance, bit)
    return pins, driven


def source(driven, net):
    """Top input, unit output or gate of the top behind a net, through
    buffers and pairs of inverters. Behind an odd count of inverters, such as
    one after a register with an inverted output, it is the inverter nearest
    that source whose output carries the net's value."""
    inverted = False
    odd = None
    seen = set()
    while net not in seen:
        seen.add(net)
        driver = driven.get(net)
        if driver is None or driver[0] == "assign":
            return None
        if driver[0] in ("port", "unit"):
            return odd if inverted else driver
        cell, instance, connections = driver[1:]
        pin = next(pin for pin, bit in connections.items() if bit.strip() == net)
        single = "A" in connections and len(connections) == 2
        if single and cell.startswith(INVERTERS):
            if not inverted:
                odd = ("gate", function(cell), instance, pin)
            inverted = not inverted
        elif not (single and cell.startswith(BUFFERS)):
            return odd if inverted else ("gate", function(cell), instance, pin)
        net = connections["A"].strip()
    return None


def function(cell):
    """Cell name without its drive strength and library suffix"""
    return re.sub(r"x\d+(p\d+)?_ASAP7\w*$", "", cell)


def replace_pin_net(text, instance, pin, position, old, new):
    """Text of the top with new in place of old at element position (most
    significant first) of the connection of pin on instance"""
    head = re.search(r"^\s*\S+\s+" + re.escape(instance) + r"\s*\(", text, re.M)
    if head is None:
        raise KeyError(f"no instance {instance}")
    connection = re.compile(r"\." + re.escape(pin) + r"\s*\(").search(text, head.end())
    if connection is None:
        raise KeyError(f"no pin {pin} on {instance}")
    depth, index = 1, connection.end()
    while depth:
        depth += {"(": 1, ")": -1}.get(text[index], 0)
        index += 1
    body = text[connection.end():index - 1]
    inner = body.strip()
    if inner.startswith("{"):
        inner = inner[1:inner.rindex("}")]
    items = [item.strip() for item in inner.split(",")]
    if position >= len(items) or items[position] != old:
        raise KeyError(f"{instance}.{pin} element {position} is not {old}")
    items[position] = new
    joined = "{" + ",\n    ".join(items) + "}" if len(items) > 1 else items[0]
    return text[:connection.end()] + joined + text[index - 1:]


def verilog_name(net):
    """A net as the netlist writes it"""
    if re.fullmatch(r"[A-Za-z_][\w$]*(\[\d+\])?", net):
        return net
    return "\\" + net + " "


def find_joins(routed, synthesized, top, synth_top, path):
    """Joins, pins read only by the layout's own logic, pins left to the
    proofs and refusals for the module instances in one module, which is top
    in the routed netlist and synth_top in the synthesized one"""
    pins, driven = top_connections(routed, top)
    synth_pins, synth_driven = top_connections(synthesized, synth_top)
    cells = {instance: cell for cell, instance, _ in routed[top]["cells"] if cell in routed}
    gates = {instance: (cell, connections) for cell, instance, connections
             in routed[top]["cells"] if cell not in routed}
    loads = {cell: loaded_inputs(routed, cell) for cell in set(cells.values())}
    synth_cells = {instance: cell for cell, instance, _ in synthesized[synth_top]["cells"]
                   if cell in synthesized}
    synth_loads = {cell: loaded_inputs(synthesized, cell) for cell in set(synth_cells.values())}

    joins = []
    left = []
    carried = []
    refused = []
    for (instance, bit), (direction, net) in sorted(pins.items()):
        if direction != "input":
            continue
        read = bit in loads[cells[instance]]
        if read and instance in synth_cells and bit not in synth_loads[synth_cells[instance]]:
            # Logic that the layout rebuilt inside the unit reads a port that
            # the unit's own netlist leaves unread, and the top drives it with
            # another signal. Such a unit is proved together with the top's
            # logic (glue+UNIT).
            carried.append(f"{path}{instance}/{bit} on {net}")
        if read and net not in driven:
            refused.append(f"{path}{instance}/{bit} on {net}: read inside the unit")
            continue
        if read:
            continue
        synth = synth_pins.get((instance, bit))
        origin = source(synth_driven, synth[1]) if synth else None
        if net in driven and origin is not None and source(driven, net) == origin:
            continue
        if origin is None:
            refused.append(f"{path}{instance}/{bit} on {net}: no top input, unit output or gate behind it")
            continue
        if origin[0] == "port":
            target = origin[1]
        elif origin[0] == "unit":
            target = pins.get((origin[1], origin[2]), (None, None))[1]
        else:
            # The same gate of the top, resized perhaps but of the same function
            gate = gates.get(origin[2])
            same = gate is not None and function(gate[0]) == origin[1]
            target = gate[1].get(origin[3], "").strip() if same else None
        if target is None and origin[0] == "gate" and gate is None \
                and net == synth[1] and net in driven:
            # The router replaced the gate under another name (a remap or a
            # restructure) and kept its net. The pin stays on that net, and
            # the proof of the top's logic compares its value.
            left.append(f"{path}{instance}/{bit} on {net}: {origin[1:]} rebuilt, net kept")
            continue
        if target is None or target not in driven:
            refused.append(f"{path}{instance}/{bit} on {net}: {origin[1:]} has no driven net")
            continue
        joins.append((instance, routed[cells[instance]]["ports"], bit, net, target))
    return joins, carried, left, refused


def join_pins(text, module, joins, path):
    """Text of the netlist with the joins made in the given module"""
    start = re.search(r"^\s*module\s+" + re.escape(module) + r"\s*\(", text, re.M).start()
    end = text.index("\nendmodule", start)
    module_text = text[start:end]
    for instance, ports, bit, net, target in joins:
        pin = bit.split("[")[0]
        direction, width, low = ports[pin]
        position = 0 if low is None else width - 1 - (int(bit.split("[")[1].rstrip("]")) - low)
        written = instance if re.fullmatch(r"[\w$]+", instance) else "\\" + instance + " "
        module_text = replace_pin_net(module_text, written.rstrip(), pin, position,
                                      verilog_name(net).rstrip(), verilog_name(target))
        print(f"border_joins: {path}{instance}/{bit} joined from {net} to {target}")
    return text[:start] + module_text + text[end:]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("routed")
    parser.add_argument("--synthesized", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("-o", dest="output", required=True)
    args = parser.parse_args()

    routed = read_netlist(args.routed)
    synthesized = read_netlist(args.synthesized)
    for name, modules in (("routed", routed), ("synthesized", synthesized)):
        if args.top not in modules:
            sys.exit(f"border_joins: no module {args.top} in the {name} netlist")

    # The top, then each unit that holds parts of its own, by its instance
    levels = [(args.top, args.top, "")]
    synth_units = {instance: cell for cell, instance, _ in synthesized[args.top]["cells"]
                   if cell in synthesized}
    for cell, instance, _ in routed[args.top]["cells"]:
        if cell in routed and any(inner in routed for inner, _, _ in routed[cell]["cells"]):
            if instance not in synth_units:
                sys.exit(f"border_joins: no unit {instance} in the synthesized netlist")
            levels.append((cell, synth_units[instance], instance + "/"))

    with open(args.routed) as handle:
        text = handle.read()
    joined = refused = 0
    for module, synth_module, path in levels:
        joins, carried_pins, left_pins, refusals = find_joins(routed, synthesized, module,
                                                               synth_module, path)
        text = join_pins(text, module, joins, path)
        for pin in carried_pins:
            print(f"border_joins: read only by the layout's own logic {pin}")
        for reason in left_pins:
            print(f"border_joins: left to the proofs {reason}")
        for reason in refusals:
            print(f"border_joins: refused {reason}")
        joined += len(joins)
        refused += len(refusals)
    print(f"border_joins: {joined} unit inputs joined, {refused} refused")
    if refused:
        return 1
    with open(args.output, "w") as handle:
        handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
