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

from border_drivers import (bits, bus_widths, classify, expand, is_output_pin, loaded_inputs,
                            read_netlist, unit_modules, unread_outputs)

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
    return re.sub(r"x(\d+|\d*p\d+)f?_ASAP7\w*$", "", cell)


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

    synth_gates = {instance: (cell, connections) for cell, instance, connections
                   in synthesized[synth_top]["cells"] if cell not in synthesized}

    def routed_net(origin):
        """Net of the routed module that carries the value of a source"""
        if origin[0] == "port":
            return origin[1]
        if origin[0] == "unit":
            return pins.get((origin[1], origin[2]), (None, None))[1]
        # The same gate, resized perhaps but of the same function
        gate = gates.get(origin[2])
        same = gate is not None and function(gate[0]) == origin[1]
        return gate[1].get(origin[3], "").strip() if same else None

    def copy_gate(origin):
        """A copy of a synthesized gate that the layout removed, fed from the
        routed nets of its inputs' sources, as its output net and its text"""
        cell, connections = synth_gates[origin[2]]
        name = "border_join_" + origin[2].replace("\\", "").strip()
        output = name + "_y"
        written = []
        for pin, net in connections.items():
            if pin == origin[3]:
                written.append(f".{pin}({output})")
            elif not is_output_pin(pin):
                feed = source(synth_driven, net.strip())
                feed_net = routed_net(feed) if feed else None
                if feed_net is None or feed_net not in driven:
                    return None, None
                written.append(f".{pin}({verilog_name(feed_net)})")
        return output, f"  wire {output};\n  {cell} {name} ({', '.join(written)});\n"

    joins = []
    copies = {}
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
        target = routed_net(origin)
        gate = gates.get(origin[2]) if origin[0] == "gate" else None
        if target is None and origin[0] == "gate" and gate is None \
                and net == synth[1] and net in driven:
            # The router replaced the gate under another name (a remap or a
            # restructure) and kept its net. The pin stays on that net, and
            # the proof of the top's logic compares its value.
            left.append(f"{path}{instance}/{bit} on {net}: {origin[1:]} rebuilt, net kept")
            continue
        if target is None and origin[0] == "gate" and gate is None and path:
            # The layout removed the gate, whose other readers it rebuilt. In
            # a unit that holds parts, the part input that its part never
            # reads gets a copy of the gate, because the rest's proof compares
            # the value of every part input.
            if origin[2] not in copies:
                copies[origin[2]] = copy_gate(origin)
            target = copies[origin[2]][0]
            if target is not None:
                driven[target] = ("copy",)
        if target is None or target not in driven:
            refused.append(f"{path}{instance}/{bit} on {net}: {origin[1:]} has no driven net")
            continue
        joins.append((instance, routed[cells[instance]]["ports"], bit, net, target))
    copied = [text for output, text in copies.values() if output is not None]
    return joins, copied, carried, left, refused


def undriven_outputs(routed, synthesized, top, instance, synth_module):
    """Outputs of a unit that holds parts, which the routed unit leaves
    without a driver, as pairs of the output bit and the net of the part
    output that drove it in the synthesized unit. Such an output is joined
    only when nothing in the routed top reads it, and refused otherwise."""
    module = dict((name, cell) for name, cell in unit_modules(routed, top))[instance]
    missing = [bit for bit, _, kind in classify(routed, module) if kind == "none"]
    unread = unread_outputs(routed, top, unit_modules(routed, top)).get(instance, set())
    sources = {}
    for modules, name in ((synthesized, synth_module), (routed, module)):
        widths = bus_widths(modules[name])
        for cell, part, pins in modules[name]["cells"]:
            for pin, net in pins.items() if cell in modules else ():
                declaration = modules[cell]["ports"][pin]
                if declaration[0] == "output":
                    for bit, net_bit in zip(reversed(bits(pin, declaration)), expand(net, widths)):
                        sources[modules is routed, part, bit] = net_bit
    synth_drivers = {net: (part, bit) for (is_routed, part, bit), net in sources.items() if not is_routed}
    joins, refused = [], []
    for bit in missing:
        part_bit = synth_drivers.get(bit)
        net = sources.get((True, *part_bit)) if part_bit else None
        if bit not in unread or net is None or not re.fullmatch(r"[A-Za-z_]\w*", net) \
                or net in routed[module]["ports"]:
            refused.append(f"{instance}/{bit}: no driver, and read in the top or no part output behind it")
            continue
        joins.append((bit, net))
    return module, joins, refused


def join_outputs(text, module, joins, path):
    """Text of the netlist with each output bit of the module put in the
    place of the part net that should drive it"""
    start = re.search(r"^\s*module\s+" + re.escape(module) + r"\s*\(", text, re.M).start()
    end = text.index("\nendmodule", start)
    module_text = text[start:end]
    for bit, net in joins:
        module_text = re.sub(r"^\s*wire\s+" + re.escape(net) + r"\s*;\n", "", module_text, flags=re.M)
        module_text = re.sub(r"(?<![\w$\\])" + re.escape(net) + r"(?![\w$])", bit, module_text)
        print(f"border_joins: {path}{bit} driven from {net}, which nothing in the top reads")
    return text[:start] + module_text + text[end:]


def join_pins(text, module, joins, copied, path):
    """Text of the netlist with the joins made in the given module, and the
    copied gates added to it"""
    start = re.search(r"^\s*module\s+" + re.escape(module) + r"\s*\(", text, re.M).start()
    end = text.index("\nendmodule", start)
    # Wires go ahead of their first use, right after the module's header
    header = text.index(";", start) + 1
    wires = "".join("\n" + gate.split("\n")[0] for gate in copied)
    cells = "".join("\n" + gate.split("\n")[1] for gate in copied)
    text = text[:header] + wires + text[header:]
    end += len(wires)
    module_text = text[start:end] + cells
    for gate in copied:
        name = re.search(r"\n\s*\S+\s+(\S+)\s*\(", gate)[1]
        print(f"border_joins: {path}{name} added as a copy of a removed gate")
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
        joins, copied, carried_pins, left_pins, refusals = find_joins(
            routed, synthesized, module, synth_module, path)
        text = join_pins(text, module, joins, copied, path)
        if path:
            unit, outputs, unread_refusals = undriven_outputs(routed, synthesized, args.top,
                                                              path.rstrip("/"), synth_module)
            text = join_outputs(text, unit, outputs, path)
            joined += len(outputs)
            refusals += unread_refusals
        for pin in carried_pins:
            print(f"border_joins: read only by the layout's own logic {pin}")
        for reason in left_pins:
            print(f"border_joins: left to the proofs {reason}")
        for reason in refusals:
            print(f"border_joins: refused {reason}")
        joined += len(joins)
        refused += len(refusals)
    print(f"border_joins: {joined} unit pins joined, {refused} refused")
    if refused:
        return 1
    with open(args.output, "w") as handle:
        handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
