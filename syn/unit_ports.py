#!/usr/bin/env python3
"""Checks that each unit instance of a netlist is a module with its RTL ports."""

import argparse
import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path

DECLARATION = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(-?\d+):(-?\d+)\]\s+)?(.*?);?\s*$")
MODULE = re.compile(r"^\s*module\s+(\\\S+|[\w$]+)")
INSTANCE = re.compile(r"^\s*(\\\S+|[\w$]+)\s+(\\\S+|[\w$]+)\s*\(")
COMMENT = re.compile(r"/\*.*?\*/|//.*$")


def plain(name):
    return name[1:] if name.startswith("\\") else name


def rtl_ports(args, units):
    """Ports of every instance of the units in the top, by elaboration with
    Yosys and the slang front end, with the units as black boxes. Modules
    that are not boxed are flattened, and an instance inside one is named
    with its path (u_store_queue.u_data)."""
    boxes = " ".join(f"--blackboxed-module {unit}" for unit in units)
    params = " ".join(f"-G {param}" for param in args.param)
    lists = " ".join(f"-F {name}" for name in args.file_list)
    with tempfile.TemporaryDirectory() as folder:
        dump = Path(folder) / "top.json"
        script = (f"read_slang --top {args.top} {params} {boxes} {lists}; "
                  f"hierarchy -top {args.top}; write_json {dump}")
        run = subprocess.run([args.yosys, "-m", "slang", "-q", "-p", script],
                             capture_output=True, text=True)
        if run.returncode != 0 or not dump.is_file():
            sys.exit(f"unit_ports: elaboration failed\n{run.stdout}{run.stderr}")
        design = json.loads(dump.read_text())
    instances = {}
    for name, cell in design["modules"][args.top]["cells"].items():
        if cell["type"] not in units:
            continue
        instances[name] = (cell["type"], {
            port: (cell["port_directions"][port], len(bits))
            for port, bits in cell["connections"].items()})
    return instances


def netlist_modules(path):
    """Ports of every module of a structural netlist, and the instances in
    each module as pairs of module and instance name."""
    modules = {}
    instances = {}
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
                    current = plain(match[1])
                    modules[current] = {}
                    instances[current] = []
                continue
            match = DECLARATION.match(text)
            if match:
                width = 1
                if match[2] is not None:
                    width = abs(int(match[2]) - int(match[3])) + 1
                for port in match[4].rstrip(";").split(","):
                    modules[current][plain(port.strip())] = (match[1], width)
                continue
            match = INSTANCE.match(text)
            if match:
                instances[current].append((plain(match[1]), plain(match[2])))
    return modules, instances


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("--top", required=True)
    parser.add_argument("--units", required=True, help="module names of the units")
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE of the top")
    parser.add_argument("-F", dest="file_list", action="append", required=True)
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--parts", action="append", default=[],
                        help="a unit module and the modules of its parts, which keep their ports too")
    parser.add_argument("--map", help="file for the map of instance to netlist module")
    args = parser.parse_args()

    units = args.units.split()
    reference = rtl_ports(args, units)
    if not reference:
        sys.exit("unit_ports: the top has no instance of the units")
    modules, instances = netlist_modules(args.netlist)
    if args.top not in modules:
        sys.exit(f"unit_ports: no module {args.top} in {args.netlist}")
    by_instance = {name: module for module, name in instances[args.top]}

    # Parts of the units named in --parts, by their path in the netlist
    parents = {words.split()[0]: words.split()[1:] for words in args.parts}
    if parents:
        others = [unit for unit in units if unit not in parents]
        parts = sorted({part for names in parents.values() for part in names})
        for path, (rtl_module, ports) in rtl_ports(args, others + parts).items():
            if rtl_module not in parts:
                continue
            parent = next((name for name, (unit, _) in reference.items()
                           if unit in parents and path.startswith(name + ".")), None)
            if parent is None:
                sys.exit(f"unit_ports: no unit instance holds {path}")
            name = f"{parent}/{path[len(parent) + 1:]}"
            reference[name] = (rtl_module, ports)
            module = by_instance.get(parent)
            for part_module, part in instances.get(module, []):
                by_instance[f"{parent}/{part}"] = part_module

    failures = 0
    rows = []
    for name, (rtl_module, ports) in sorted(reference.items()):
        module = by_instance.get(name)
        if module is None:
            problem = "no instance of this name in the top"
        elif module not in modules:
            problem = f"instance of {module}, which is no module of the netlist"
        else:
            found = modules[module]
            missing = sorted(set(ports) - set(found))
            extra = sorted(set(found) - set(ports))
            changed = sorted(port for port in set(ports) & set(found)
                             if ports[port] != found[port])
            problems = []
            if missing:
                problems.append("missing " + " ".join(missing))
            if extra:
                problems.append("extra " + " ".join(extra))
            for port in changed:
                problems.append(f"{port} {found[port]} for {ports[port]}")
            problem = "; ".join(problems)
        failures += bool(problem)
        rows.append((name, rtl_module, module or "-", len(ports), problem or "same ports"))

    for row in rows:
        print("{:<28} {:<16} {:<28} {:>4}  {}".format(*row))
    if args.map:
        Path(args.map).write_text(
            "".join(f"{name} {rtl_module} {module}\n" for name, rtl_module, module, *_ in rows))
    print(f"unit_ports: {len(rows) - failures} of {len(rows)} instances keep their RTL ports")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
