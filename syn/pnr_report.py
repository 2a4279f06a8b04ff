#!/usr/bin/env python3
"""Layout figures of one OpenROAD-flow-scripts run, read from its reports."""

import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
DESIGN = "sp_lsu"
VARIANT = "base"

ENDPOINT_LINE = re.compile(
    r"^(?P<endpoint>\S.*?)\s+(?P<required>-?\d+\.\d+)\s+(?P<actual>-?\d+\.\d+)\s+"
    r"(?P<slack>-?\d+\.\d+) \((?:MET|VIOLATED)\)$")
ENDPOINT_HEADERS = (
    re.compile(r"^(max|min)_delay/(setup|hold) group \S+$"),
    re.compile(r"^Required Actual$"),
    re.compile(r"^Endpoint\s+Delay\s+Delay\s+Slack$"),
    re.compile(r"^-+$"),
)
AREA_LINE = re.compile(r"^Design area (\d+(?:\.\d+)?) um\^2 (\d+(?:\.\d+)?)% utilization\.$")
TOTAL_POWER_LINE = re.compile(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)\s+100\.0%$")
ROUTE_VIOLATIONS = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
LATENCY_LINE = re.compile(r"^(-?\d+\.\d+)\s+(-?\d+\.\d+) latency$")
SKEW_LINE = re.compile(r"^(-?\d+\.\d+) (setup|hold) skew$")
READBACK_LINE = re.compile(
    r"^(?P<check>(?:input|output) (?:setup|hold)) at (?P<corner>WC|BC) on (?P<port>\S+): "
    r"(?P<found>-?\d+\.\d) ps read back, (?P<expected>-?\d+\.\d) ps from (?P<reference>\S+)$")
READBACK_CHECKS = ("input setup", "input hold", "output setup", "output hold")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def endpoint_slacks(path):
    """Worst slack per endpoint, in ps, from report_checks -format end."""
    slacks = {}
    groups = 0
    for number, line in enumerate(read(path).splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        if ENDPOINT_HEADERS[0].match(line):
            groups += 1
            continue
        if any(header.match(line) for header in ENDPOINT_HEADERS[1:]):
            continue
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        endpoint = match["endpoint"]
        slack = float(match["slack"])
        slacks[endpoint] = min(slack, slacks.get(endpoint, slack))
    if groups == 0 or not slacks:
        raise ReportError(f"{path}: no path group or no endpoint")
    return slacks


def design_area(path):
    """Cell area and utilization from the final report's report_design_area."""
    found = [AREA_LINE.match(line.strip()) for line in read(path).splitlines()
             if line.startswith("Design area")]
    if len(found) != 1 or not found[0]:
        raise ReportError(f"{path}: expected one parsable 'Design area' line")
    return float(found[0][1]), float(found[0][2])


def corner_power(path, corner):
    """Total power of one corner, in W, from the report_power section."""
    lines = read(path).splitlines()
    try:
        section = next(number for number, line in enumerate(lines)
                       if line.endswith(" report_power"))
        start = lines.index(f"Corner: {corner}", section)
    except (StopIteration, ValueError):
        raise ReportError(f"{path}: no power section for corner {corner}") from None
    for line in lines[start + 1:start + 14]:
        if line.startswith("Total"):
            match = TOTAL_POWER_LINE.match(line.strip())
            if not match:
                raise ReportError(f"{path}: unparsed power line: {line}")
            return float(match[4])
    raise ReportError(f"{path}: no Total line for corner {corner}")


def route_violations(log_path, metrics_path):
    """The router's final violation count, from its log and its metrics alike."""
    counts = ROUTE_VIOLATIONS.findall(read(log_path))
    if not counts:
        raise ReportError(f"{log_path}: no violation count of the detailed router")
    metrics = json.loads(read(metrics_path))
    if "detailedroute__route__drc_errors" not in metrics:
        raise ReportError(f"{metrics_path}: no detailedroute__route__drc_errors")
    from_metrics = int(metrics["detailedroute__route__drc_errors"])
    if int(counts[-1]) != from_metrics:
        raise ReportError(f"router log says {counts[-1]} violations, metrics {from_metrics}")
    return from_metrics


def clock_tree(path):
    """Rising-edge latency range and the skew, in ps, from the clock report."""
    latencies = []
    skews = []
    for line in read(path).splitlines():
        line = line.strip()
        match = LATENCY_LINE.match(line)
        if match:
            latencies.append((float(match[1]), float(match[2])))
        match = SKEW_LINE.match(line)
        if match:
            skews.append(float(match[1]))
    if not latencies or len(skews) != 1:
        raise ReportError(f"{path}: expected latency lines and one skew line")
    return latencies[0], skews[0]


def port_readback(path):
    """The port delays as the timer read them back after the last extraction."""
    lines = read(path).splitlines()
    starts = [number for number, line in enumerate(lines) if line.startswith("read_spef:")]
    if not starts:
        raise ReportError(f"{path}: no choice of reference flops after extraction")
    found = {}
    for line in lines[starts[-1] + 1:starts[-1] + 1 + len(READBACK_CHECKS)]:
        match = READBACK_LINE.match(line)
        if not match:
            raise ReportError(f"{path}: unparsed read-back line: {line}")
        found[match["check"]] = match
    if tuple(found) != READBACK_CHECKS:
        raise ReportError(f"{path}: expected the read-back of {', '.join(READBACK_CHECKS)}")
    return found


def metric(metrics, path, key):
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return metrics[key]


def main():
    if len(sys.argv) not in (2, 3):
        print("usage: pnr_report.py FLOW_WORK_FOLDER [DESIGN]", file=sys.stderr)
        return 2
    work = Path(sys.argv[1])
    design = sys.argv[2] if len(sys.argv) == 3 else DESIGN
    reports = work / "reports" / PLATFORM / design / VARIANT
    logs = work / "logs" / PLATFORM / design / VARIANT

    setup = endpoint_slacks(reports / "6_setup_WC_endpoints.rpt")
    hold = endpoint_slacks(reports / "6_hold_BC_endpoints.rpt")
    setup_wns = min(setup.values())
    setup_tns = sum(slack for slack in setup.values() if slack < 0)
    setup_failing = sum(1 for slack in setup.values() if slack < 0)
    hold_wns = min(hold.values())
    hold_tns = sum(slack for slack in hold.values() if slack < 0)
    hold_failing = sum(1 for slack in hold.values() if slack < 0)

    cell_area, utilization = design_area(logs / "6_report.log")
    metrics_path = logs / "6_report.json"
    metrics = json.loads(read(metrics_path))
    core_area = float(metric(metrics, metrics_path, "finish__design__core__area"))
    die_area = float(metric(metrics, metrics_path, "finish__design__die__area"))
    cells = int(metric(metrics, metrics_path, "finish__design__instance__count__stdcell"))
    macros = int(metric(metrics, metrics_path, "finish__design__instance__count__macros"))
    macro_area = float(metric(metrics, metrics_path, "finish__design__instance__area__macros"))
    violations = route_violations(logs / "5_2_route.log", logs / "5_2_route.json")
    power = {corner: corner_power(reports / "6_finish.rpt", corner) for corner in ("WC", "BC")}
    clock = {corner: clock_tree(reports / f"6_clock_{corner}.rpt") for corner in ("WC", "BC")}
    clock_buffers = int(metric(metrics, metrics_path,
                               "finish__design__instance__count__class:clock_buffer"))
    hold_buffers = []
    for stage, prefix in (("4_1_cts", "cts"), ("5_1_grt", "globalroute")):
        stage_path = logs / f"{stage}.json"
        stage_metrics = json.loads(read(stage_path))
        key = f"{prefix}__design__instance__count__hold_buffer"
        hold_buffers.append(int(metric(stage_metrics, stage_path, key)))
    route_path = logs / "5_2_route.json"
    routed_nets = int(metric(json.loads(read(route_path)), route_path, "detailedroute__route__net"))

    other_hold = endpoint_slacks(reports / "6_hold_WC_endpoints.rpt")
    other_setup = endpoint_slacks(reports / "6_setup_BC_endpoints.rpt")
    other_hold_wns = min(other_hold.values())
    other_setup_wns = min(other_setup.values())

    ports = {}
    for check, corner in (("setup", "WC"), ("hold", "BC")):
        for side in ("inputs", "outputs"):
            slacks = endpoint_slacks(reports / f"6_{check}_{corner}_{side}.rpt")
            ports[check, side] = (min(slacks.values()),
                                  sum(1 for slack in slacks.values() if slack < 0), len(slacks))

    rows = [
        ("Setup WNS at WC, after route", f"{setup_wns:.1f} ps"),
        ("Setup TNS at WC", f"{setup_tns:.1f} ps over {setup_failing} endpoints"),
        ("Hold WNS at BC, after route", f"{hold_wns:.1f} ps"),
        ("Hold TNS at BC", f"{hold_tns:.1f} ps over {hold_failing} endpoints"),
        ("Hold WNS at WC", f"{other_hold_wns:.1f} ps"),
        ("Setup WNS at BC", f"{other_setup_wns:.1f} ps"),
    ]
    for (check, side), (worst, failing, count) in ports.items():
        where = "from the inputs" if side == "inputs" else "to the outputs"
        rows.append((f"Port paths {where}, {check}",
                     f"worst {worst:.1f} ps, {failing} of {count} endpoints failing"))
    readback = port_readback(reports / "port_reference.log")
    for check, match in readback.items():
        rows.append((f"Port {check} at {match['corner']}, read back",
                     f"{match['found']} ps on {match['port']}, {match['expected']} ps "
                     f"from {match['reference']}"))
    rows += [
        ("Core area", f"{core_area:,.0f} um2 (die {die_area:,.0f} um2)"),
        ("Cell and macro area, utilization", f"{cell_area:,.0f} um2, {utilization:.0f}%"),
        ("Standard cells", f"{cells:,}"),
        ("Macros", f"{macros} ({macro_area:,.0f} um2)"),
        ("Nets routed", f"{routed_nets:,}"),
        ("Router DRC violations", f"{violations}"),
        ("Hold buffers after CTS, after GRT", f"{hold_buffers[0]:,}, {hold_buffers[1]:,}"),
        ("Power at WC", f"{power['WC'] * 1e3:.1f} mW"),
        ("Power at BC", f"{power['BC'] * 1e3:.1f} mW"),
    ]
    for corner, check in (("WC", "setup"), ("BC", "hold")):
        (early, late), skew = clock[corner]
        rows.append((f"Clock tree at {corner}",
                     f"latency {early:.1f} to {late:.1f} ps, {check} skew {skew:.1f} ps"))
    rows.append(("Clock buffers", f"{clock_buffers:,}"))
    width = max(len(name) for name, _ in rows)
    for name, value in rows:
        print(f"{name:<{width}}  {value}")

    missed = []
    if setup_wns < 0:
        missed.append("setup at WC")
    if hold_wns < 0:
        missed.append("hold at BC")
    if other_hold_wns < 0:
        missed.append("hold at WC")
    if other_setup_wns < 0:
        missed.append("setup at BC")
    if violations:
        missed.append("routing DRC")
    for target in missed:
        print(f"FAIL {target}")
    return 1 if missed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, json.JSONDecodeError) as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        sys.exit(1)
