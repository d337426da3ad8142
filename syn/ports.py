#!/usr/bin/env python3
"""Times the connections between units of jmd_top from the units' port slack."""
import argparse
import os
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


def delay(slack, *ports):
    """Our own delay on a path between the given ports, from its slack."""
    # The slack is the period less this delay (clock to output or setup
    # included) and the budgets of the ports, which already hold the wire to
    # the neighbour. The wire is added back once per hop.
    return PERIOD - slack - sum(budget(port) for port in ports)


def read_log(log):
    """Design name, worst slack per port and feedthroughs from a synth_sta.tcl log."""
    if not os.path.isfile(log):
        sys.exit(f"error: {log} missing")
    design = None
    slack = {}
    feedthroughs = []
    counted = None
    with open(log) as text:
        for line in text:
            fields = line.split()
            try:
                if line.startswith("Error"):
                    sys.exit(f"error: {log}: {line.strip()}")
                elif line.startswith("design: "):
                    design = fields[1]
                elif line.startswith("port: "):
                    if len(fields) != 3:
                        raise ValueError
                    slack[fields[1]] = None if fields[2] == "none" else float(fields[2])
                elif line.startswith("feedthrough: "):
                    if len(fields) != 4:
                        raise ValueError
                    feedthroughs.append((fields[1], fields[2], float(fields[3])))
                elif line.startswith("feedthroughs: "):
                    if len(fields) != 2 or not fields[1].isdigit():
                        raise ValueError
                    counted = int(fields[1])
            except (ValueError, IndexError):
                sys.exit(f"error: {log}: cannot parse {line.strip()}")
    if design is None or not slack:
        sys.exit(f"error: {log}: no design or port lines")
    if counted is None:
        sys.exit(f"error: {log}: no feedthrough section")
    if counted != len(feedthroughs):
        sys.exit(f"error: {log}: {counted} feedthroughs counted but {len(feedthroughs)} listed")
    for in_port, out_port, _ in feedthroughs:
        for port in (in_port, out_port):
            if slack.get(port) is None:
                sys.exit(f"error: {log}: feedthrough port {port} has no port slack")
    return design, slack, feedthroughs


def top_ports(top):
    """Port names of the top module itself."""
    names = set()
    with open(top) as text:
        for line in text:
            if re.match(r"\s*\);", line):
                break
            if re.match(r"\s*(input|output)\b", line):
                names.add(re.findall(r"\w+", line.split("//")[0])[-1])
    return names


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
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--all", action="store_true",
                        help="print every connection, not only chains and failing ones")
    parser.add_argument("top")
    parser.add_argument("logs", nargs="+")
    args = parser.parse_args()
    top, logs = args.top, args.logs
    if not os.path.isfile(top):
        sys.exit(f"error: {top} missing")

    # Units and their feedthroughs
    units = {}
    through = {}
    for log in logs:
        design, slack, feedthroughs = read_log(log)
        units[design] = slack
        for in_port, out_port, ft_slack in feedthroughs:
            ft_delay = delay(ft_slack, in_port, out_port)
            print(f"feedthrough: {design}.{in_port} -> {design}.{out_port} "
                  f"slack {ft_slack:.1f} ps, delay {ft_delay:.1f} ps")
            through.setdefault((design, in_port), []).append((out_port, ft_delay))
        if not feedthroughs:
            print(f"feedthrough: {design} none")

    # Connections between units
    outside = top_ports(top)
    drivers = {}
    loads = {}
    signal_of = {}
    missing = set()
    for module, port, signal in connections(top):
        if not port.startswith(("i_", "o_")) or port in ("i_clk", "i_rst_n"):
            continue
        if module not in units:
            missing.add(module)
            continue
        if port not in units[module]:
            sys.exit(f"error: no slack for {module}.{port}")
        signal_of[(module, port)] = signal
        side = drivers if port.startswith("o_") else loads
        side.setdefault(signal, []).append((module, port))

    # At a port of jmd_top the budget stands for the outside world, and no
    # unit is on the other side to chain with
    for (unit, in_port), outs in sorted(through.items()):
        for out_port, _ in outs:
            if {signal_of.get((unit, in_port)), signal_of.get((unit, out_port))} & outside:
                print(f"not chained: {unit}.{in_port} -> {unit}.{out_port} meets a port of the top")

    # Routes from every unit output, through any feedthroughs, to every input
    # they reach. Signals indexed by stage are taken whole, so every level
    # stage output meets every load of the same array (conservative). A port
    # slack is the worst over every path of the port, feedthroughs included,
    # so the arrival at an output and the path after an input are bounds.
    routes = []

    def follow(route, pieces, passed):
        unit, out_port = route[-1]
        for sink, in_port in loads.get(signal_of.get((unit, out_port)), []):
            hop = route + [(sink, in_port)]
            wired = pieces + [("wire", WIRE)]
            in_slack = units[sink][in_port]
            if in_slack is not None:
                routes.append((hop, wired + [("input", delay(in_slack, in_port))], False))
            for next_port, ft_delay in through.get((sink, in_port), []):
                step = (sink, in_port, next_port)
                if step in passed:
                    routes.append((hop + [(sink, next_port)], None, True))
                    continue
                follow(hop + [(sink, next_port)], wired + [("feedthrough", ft_delay)],
                       passed | {step})

    for signal, sources in drivers.items():
        for source, out_port in sources:
            out_slack = units[source][out_port]
            if out_slack is not None:
                follow([(source, out_port)], [("arrival", delay(out_slack, out_port))], set())

    connections_checked = 0
    chains = 0
    failing = 0
    worst = None
    for route, pieces, loop in routes:
        path = " -> ".join(f"{unit}.{port}" for unit, port in route)
        chained = len(route) > 2
        connections_checked += not chained
        chains += chained
        if loop:
            failing += 1
            print(f"failing: loop {path}")
            continue
        total = sum(value for _, value in pieces)
        margin = PERIOD - total
        if worst is None or margin < worst[0]:
            worst = (margin, path)
        failing += margin < 0
        if chained or margin < 0 or args.all:
            sums = " + ".join(f"{name} {value:.1f}" for name, value in pieces)
            verdict = "failing" if margin < 0 else "chain" if chained else "connection"
            print(f"{verdict}: {margin:+.1f} ps {path}: {sums} = {total:.1f} ps")
    if worst is None:
        sys.exit("error: no connection between timed units")
    print(f"between units: {connections_checked} connections, {chains} chains, {failing} failing, "
          f"worst {worst[0]:+.1f} ps {worst[1]}")
    if missing:
        sys.exit(f"error: no timing log for {', '.join(sorted(missing))}")
    sys.exit(1 if failing else 0)


if __name__ == "__main__":
    main()
