#!/usr/bin/env python3
"""Check one place-and-route run from its reports and print its figures.

Fails on a missing report or section, a line it cannot parse, a negative
slack, an unrouted net or a router DRC violation. A unit with a port clock
also fails on a missing crossing line or a crossing path that misses half a
core period.
"""
import os
import re
import sys

SLACK = re.compile(r"slack (\w+) (setup|hold) worst (-?[\d.]+) ps total (-?[\d.]+) ps$")
ROUTE_VIOLATIONS = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
NETS = re.compile(r"nets signal (\d+) unrouted (\d+)$")
CELLS = re.compile(r"cells logic (\d+) macros (\d+)$")
CLOCK = re.compile(r"clock (\w+) period ([\d.]+) ps$")
CROSSING_START = re.compile(r"crossing ")
CROSSING = re.compile(
    r"crossing (\w+) (\w+)->(\w+) endpoints (\d+) worst_arrival (-?[\d.]+) ps "
    r"worst_slack (-?[\d.]+) ps limit ([\d.]+) ps$")
NO_CROSSING = re.compile(
    r"crossing (\w+) (\w+)->(\w+) endpoints 0 worst_arrival none ps worst_slack none ps limit none ps$")
# port_clk of the port units, the three port clocks of the top's own logic
PORT_CLOCKS = ("port_clk", "lan_a_clk", "lan_b_clk", "interlink_clk")
PORT_CLOCK = re.compile(r"^\s*input\s+(\w+)\s*;", re.MULTILINE)
DRC_START = re.compile(r"violation type:")
DRC_DETAIL = re.compile(r"\s+(srcs:|bbox|comment:|type:|layer:)")
CORNERS = ("WC", "BC")


def fail(errors, message):
    errors.append(message)


def read(path, errors):
    if not os.path.isfile(path):
        fail(errors, f"missing report {path}")
        return None
    with open(path, errors="replace") as handle:
        return handle.read().splitlines()


def check_crossings(work, name, periods, crossings, figures, errors):
    """Every crossing path of a unit with port clocks must meet half a core period.

    A port unit must have crossing paths both ways. The top's own logic need
    have none, but every direction between its four clocks must be reported.
    """
    netlist = os.path.join(work, f"{name}.v")
    if not os.path.isfile(netlist):
        fail(errors, f"missing netlist {netlist}")
        return
    with open(netlist, errors="replace") as handle:
        inputs = set(PORT_CLOCK.findall(handle.read()))
    port_clocks = [clock for clock in PORT_CLOCKS if clock in inputs]
    if not port_clocks:
        if crossings:
            fail(errors, "crossing lines in a unit without a port clock")
        return

    # The limit is the rule's, so a report that carries another one fails.
    for clock in ["clk_core"] + port_clocks:
        if clock not in periods:
            fail(errors, f"no {clock} period line in bnl_signoff.txt")
    if "clk_core" not in periods:
        return
    expected = periods["clk_core"] / 2
    figures["crossing_limit"] = f"{expected:.1f}"
    clocks = ["clk_core"] + port_clocks
    directions = [(start, end) for start in clocks for end in clocks if start != end]
    for key in crossings:
        if key[0] not in CORNERS or (key[1], key[2]) not in directions:
            fail(errors, f"crossing line for {key[0]} {key[1]}->{key[2]}, which the unit cannot have")
    for corner in CORNERS:
        for start, end in directions:
            key = (corner, start, end)
            label = f"{corner} {start}->{end}"
            if key not in crossings:
                fail(errors, f"no crossing line for {label}")
                continue
            endpoints, arrival, slack, limit = crossings[key]
            if endpoints == 0:
                figures[f"{corner}_{start}_to_{end}"] = "0"
                if "port_clk" in port_clocks:
                    fail(errors, f"no crossing paths found for {label}")
                continue
            figures[f"{corner}_{start}_to_{end}"] = f"{endpoints}/{arrival:.1f}/{slack:.1f}"
            if abs(limit - expected) > 0.01:
                fail(errors, f"crossing limit of {label} is {limit} ps, not half the core period ({expected} ps)")
            if slack < 0:
                fail(errors, f"negative crossing slack for {label}: {slack} ps")
            if arrival > expected:
                fail(errors, f"crossing arrival for {label} is {arrival} ps, above {expected} ps")


def main():
    work, name = sys.argv[1], sys.argv[2]
    reports = os.path.join(work, "reports", "asap7", name, "base")
    errors = []
    figures = {"unit": name}

    # Flow exit and wall time
    wall = read(os.path.join(work, "wall_seconds"), errors)
    if wall is not None:
        if len(wall) != 2 or not wall[0].isdigit() or not wall[1].startswith("flow exit "):
            fail(errors, f"cannot parse {work}/wall_seconds")
        else:
            figures["wall_min"] = f"{int(wall[0]) / 60:.1f}"
            if wall[1] != "flow exit 0":
                fail(errors, f"the flow stopped with {wall[1]}")

    # Slack, routing and cells
    signoff = read(os.path.join(reports, "bnl_signoff.txt"), errors)
    slacks = {}
    periods = {}
    crossings = {}
    if signoff is not None:
        for line in signoff:
            line = line.strip()
            if not line:
                continue
            match = SLACK.match(line)
            if match:
                corner, check, worst, total = match.groups()
                slacks[(corner, check)] = (float(worst), float(total))
                continue
            match = CLOCK.match(line)
            if match:
                periods[match.group(1)] = float(match.group(2))
                continue
            if CROSSING_START.match(line):
                match = CROSSING.match(line)
                empty = NO_CROSSING.match(line)
                if match:
                    corner, start, end, endpoints, arrival, slack, limit = match.groups()
                    figures_of_line = (int(endpoints), float(arrival), float(slack), float(limit))
                elif empty:
                    corner, start, end = empty.groups()
                    figures_of_line = (0, None, None, None)
                else:
                    fail(errors, f"cannot parse crossing line in bnl_signoff.txt: {line}")
                    continue
                if (corner, start, end) in crossings:
                    fail(errors, f"second crossing line for {corner} {start}->{end}")
                crossings[(corner, start, end)] = figures_of_line
                continue
            match = NETS.match(line)
            if match:
                figures["nets"] = int(match.group(1))
                figures["unrouted"] = int(match.group(2))
                continue
            match = CELLS.match(line)
            if match:
                figures["cells"] = int(match.group(1))
                figures["macros"] = int(match.group(2))
                continue
            fail(errors, f"unparsed line in bnl_signoff.txt: {line}")
        for corner in CORNERS:
            for check in ("setup", "hold"):
                if (corner, check) not in slacks:
                    fail(errors, f"no {check} slack of corner {corner}")
                    continue
                worst, total = slacks[(corner, check)]
                figures[f"{corner}_{check}"] = f"{worst:.1f}/{total:.1f}"
                if worst < 0 or total < 0:
                    fail(errors, f"negative {check} slack at {corner}: worst {worst} total {total}")
        check_crossings(work, name, periods, crossings, figures, errors)
        for key in ("nets", "cells"):
            if key not in figures:
                fail(errors, f"no {key} line in bnl_signoff.txt")
        if figures.get("unrouted", 0):
            fail(errors, f"{figures['unrouted']} nets without wires")

    # Router DRC
    drc = read(os.path.join(reports, "5_route_drc.rpt"), errors)
    if drc is not None:
        violations = 0
        for line in drc:
            if not line.strip():
                continue
            if DRC_START.match(line):
                violations += 1
            elif not DRC_DETAIL.match(line):
                fail(errors, f"unparsed line in 5_route_drc.rpt: {line}")
        figures["drc"] = violations
        if violations:
            fail(errors, f"{violations} router DRC violations")

    # The report is empty when the router ends clean, so its log must agree.
    route_log = read(os.path.join(work, "logs", "asap7", name, "base", "5_2_route.log"), errors)
    if route_log is not None:
        counts = [int(m.group(1)) for m in map(ROUTE_VIOLATIONS.search, route_log) if m]
        if not counts:
            fail(errors, "no final violation count in 5_2_route.log")
        elif drc is not None and counts[-1] != figures["drc"]:
            fail(errors, f"router log ends with {counts[-1]} violations, report has {figures['drc']}")

    print(" ".join(f"{key}={value}" for key, value in figures.items()))
    for error in errors:
        print(f"FAIL {name}: {error}")
    if not errors:
        print(f"PASS {name}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
