#!/usr/bin/env python3
"""Checks every connection between units of jmd_top from the units' port path slack.

Each unit is timed alone against a flip-flop (or a macro) on the other side
of every port. Where both sides of a connection hold logic, the path through
both must still fit the clock period with the wire between the units. Every
path from an input to an output of a unit (a feedthrough) is listed, and a
connection fails when a path across it starts at an input of its driver or
ends at an output of its load, that is, not at a register or macro.
"""
import re
import sys

PERIOD = 2500
WIRE = 100
FLOP_INPUT = 201
FLOP_OUTPUT = 128
MACRO_INPUT = 318
MACRO_OUTPUT = 150
MACRO_INPUTS = re.compile(r"i_(qh|row|soft)_rd_data$")
MACRO_OUTPUTS = re.compile(r"o_(qh|row|soft)_rd(_ctx|_bank|_half|_last)?$")


def budget(port):
    """Delay the unit's own SDC gave the other side of the port."""
    if port.startswith("i_"):
        return MACRO_INPUT if MACRO_INPUTS.match(port) else FLOP_INPUT
    return MACRO_OUTPUT if MACRO_OUTPUTS.match(port) else FLOP_OUTPUT


def read_log(log):
    """Design name, worst slack per port and feedthroughs from a synth_sta.tcl log."""
    design = None
    slack = {}
    feedthroughs = []
    counted = None
    with open(log) as text:
        for line in text:
            fields = line.split()
            if line.startswith("design: "):
                design = fields[1]
            elif line.startswith("port: "):
                if len(fields) != 3:
                    sys.exit(f"error: {log}: cannot parse {line.strip()}")
                slack[fields[1]] = None if fields[2] == "none" else float(fields[2])
            elif line.startswith("feedthrough: "):
                if len(fields) != 4:
                    sys.exit(f"error: {log}: cannot parse {line.strip()}")
                feedthroughs.append((fields[1], fields[2], float(fields[3])))
            elif line.startswith("feedthroughs: "):
                if len(fields) != 2 or not fields[1].isdigit():
                    sys.exit(f"error: {log}: cannot parse {line.strip()}")
                counted = int(fields[1])
    if design is None or not slack:
        sys.exit(f"error: {log}: no design or port lines")
    if counted is None:
        sys.exit(f"error: {log}: no feedthrough section (timing run before the check was added)")
    if counted != len(feedthroughs):
        sys.exit(f"error: {log}: {counted} feedthroughs counted but {len(feedthroughs)} listed")
    return design, slack, feedthroughs


def connections(top):
    """(module, port, signal) for every port connection of every unit instance."""
    found = []
    module = None
    with open(top) as text:
        for line in text:
            start = re.match(r"\s*(jmd_\w+)\s*(#\(|\w+\s*\()", line)
            if start:
                module = start.group(1)
                continue
            pin = re.match(r"\s*\.(\w+)\s*\(\s*(\w+)", line)
            if module and pin:
                found.append((module, pin.group(1), pin.group(2)))
            if re.match(r"\s*\);", line):
                module = None
    return found


def main():
    top, logs = sys.argv[1], sys.argv[2:]
    units = {}
    through_in = {}
    through_out = {}
    for log in logs:
        design, slack, feedthroughs = read_log(log)
        units[design] = slack
        for in_port, out_port, ft_slack in feedthroughs:
            print(f"feedthrough: {design}.{in_port} -> {design}.{out_port} {ft_slack:.1f} ps")
            through_in.setdefault(design, {}).setdefault(in_port, []).append(out_port)
            through_out.setdefault(design, {}).setdefault(out_port, []).append(in_port)
        if not feedthroughs:
            print(f"feedthrough: {design} none")
    drivers = {}
    loads = {}
    for module, port, signal in connections(top):
        if not port.startswith(("i_", "o_")) or port in ("i_clk", "i_rst_n") or module not in units:
            continue
        if port not in units[module]:
            sys.exit(f"error: no slack for {module}.{port}")
        side = drivers if port.startswith("o_") else loads
        side.setdefault(signal, []).append((module, port))

    # Signals indexed by stage are taken whole, so every level stage output
    # is paired with every load of the same array (conservative)
    failing = 0
    unregistered = 0
    checked = 0
    worst = None
    for signal, sources in drivers.items():
        for source, out_port in sources:
            for sink, in_port in loads.get(signal, []):
                starts = through_out.get(source, {}).get(out_port, [])
                ends = through_in.get(sink, {}).get(in_port, [])
                if starts or ends:
                    unregistered += 1
                    where = [f"starts at {source}.{port}" for port in starts]
                    where += [f"ends at {sink}.{port}" for port in ends]
                    print(f"failing: {source}.{out_port} -> {sink}.{in_port} "
                          f"not register to register ({', '.join(where)})")
                out_slack = units[source][out_port]
                in_slack = units[sink][in_port]
                if out_slack is None or in_slack is None:
                    continue
                checked += 1
                margin = (out_slack + budget(out_port) + in_slack + budget(in_port)
                          - PERIOD - WIRE)
                if worst is None or margin < worst[0]:
                    worst = (margin, f"{source}.{out_port} -> {sink}.{in_port}")
                if margin < 0:
                    failing += 1
                    print(f"failing: {source}.{out_port} -> {sink}.{in_port} {margin:.1f} ps")
    if worst is None:
        sys.exit("error: no connection between timed units")
    print(f"between units: {checked} connections, {failing} failing, "
          f"worst {worst[0]:.1f} ps {worst[1]}, {unregistered} not register to register")
    sys.exit(1 if failing or unregistered else 0)


if __name__ == "__main__":
    main()
