#!/usr/bin/env python3
"""Joins the netlists of the parts of jmd_top into one netlist.

The synthesized build fills the glue with unit and level stage netlists. The
routed build (--root) fills connecting units, level by level, with the final
netlists of the part layouts.
"""
import argparse
import os
import re
import sys

MODULE = re.compile(r"module\s+(\\\S+|[A-Za-z_][\w$]*)\s*\(")
DECLARATION = re.compile(r"\s*(input|output|inout|wire|reg)\s+(?:(?:wire|reg)\s+)?(?:signed\s+)?"
                         r"(?:\[(-?\d+):(-?\d+)\]\s+)?"
                         r"(\\\S+|[A-Za-z_][\w$]*)\s*;")
INSTANCE = re.compile(r"  ([A-Za-z_][\w$]*)\s+(#\(|(\\\S+|[A-Za-z_][\w$]*)\s*\()\s*$")
CONNECTION = re.compile(r"\s*\.(\w+)\((.*)\),?\s*$")
TOKEN = re.compile(r"\s*(\{|\}|,|\d+'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ_?]+|\\\S+|[A-Za-z_][\w$]*"
                   r"(?:\s*\[\s*\d+\s*(?::\s*\d+\s*)?\])?)")
SELECT = re.compile(r"([A-Za-z_][\w$]*)\s*\[\s*(\d+)\s*(?::\s*(\d+)\s*)?\]$")
KEYWORDS = {"wire", "reg", "input", "output", "inout", "assign", "always", "initial", "parameter",
            "localparam", "specify", "generate", "module", "endmodule", "function", "task"}
RTL_PORT = re.compile(r"\s*(input|output)\s+logic\b[^,/]*?(\w+)\s*,?\s*(?://.*)?$")


def fail(message):
    sys.exit(f"error: stitch: {message}")


class Module:
    """One module of a netlist: ports in order, declared widths and the types it instantiates."""

    def __init__(self, name, path, lines):
        self.name = name
        self.path = path
        self.lines = lines
        self.ports = []
        self.direction = {}
        self.width = {}
        self.types = set()
        header = MODULE.match(lines[0])
        text = lines[0][header.end():]
        index = 0
        while ");" not in text:
            index += 1
            text += lines[index]
        self.ports = [port.strip() for port in text[:text.index(");")].split(",") if port.strip()]
        for line in lines[index + 1:]:
            declaration = DECLARATION.match(line)
            if declaration:
                kind, left, right, name = declaration.groups()
                width = abs(int(left) - int(right)) + 1 if left is not None else 1
                self.width[name] = width
                if kind in ("input", "output", "inout"):
                    self.direction[name] = kind
                continue
            instance = INSTANCE.match(line)
            if instance and instance.group(1) not in KEYWORDS:
                self.types.add(instance.group(1))
        missing = [port for port in self.ports if port not in self.direction]
        if missing:
            fail(f"{path}: module {name} declares no direction for {', '.join(missing[:5])}")


def read_modules(path):
    """Every module of a Verilog netlist, in file order."""
    modules = []
    current = None
    with open(path) as text:
        for line in text:
            if current is None:
                header = MODULE.match(line)
                if header:
                    current = [line]
                    name = header.group(1)
            else:
                current.append(line)
                if line.startswith("endmodule"):
                    modules.append(Module(name, path, current))
                    current = None
    if current is not None:
        fail(f"{path}: module {name} has no endmodule")
    if not modules:
        fail(f"{path}: no module")
    return modules


def library_names(paths):
    """Module and primitive names defined by the simulation models."""
    names = set()
    for path in paths:
        with open(path, errors="replace") as text:
            for line in text:
                found = re.match(r"\s*(?:module|primitive)\s+([A-Za-z_][\w$]*)", line)
                if found:
                    names.add(found.group(1))
    return names


def expression_width(expression, module, where):
    """Bit count of a port connection in the glue, from its declarations."""
    width = 0
    position = 0
    expression = expression.strip()
    while position < len(expression):
        token = TOKEN.match(expression, position)
        if not token:
            fail(f"{where}: cannot read '{expression[position:position + 40]}'")
        position = token.end()
        word = token.group(1)
        if word in "{},":
            continue
        if "'" in word:
            width += int(word.split("'")[0])
            continue
        select = SELECT.match(word)
        if select and not word.startswith("\\"):
            name, left, right = select.groups()
            if name not in module.width:
                fail(f"{where}: {name} is not declared")
            width += abs(int(left) - int(right)) + 1 if right is not None else 1
        elif word in module.width:
            width += module.width[word]
        else:
            fail(f"{where}: {word} is not declared")
    return width


def rtl_ports(path):
    """Direction and name of every port of jmd_top in the RTL, in order."""
    ports = []
    inside = False
    with open(path) as text:
        for line in text:
            if re.match(r"\s*module\s+jmd_top\b", line):
                inside = True
            elif inside and re.match(r"\s*\);", line):
                break
            elif inside:
                port = RTL_PORT.match(line)
                if port:
                    ports.append((port.group(1), port.group(2)))
    if not ports:
        fail(f"{path}: no ports of jmd_top")
    return ports


def rewrite_glue(glue, parts):
    """Glue lines with the black box parameters dropped and each level stage renamed.

    Every black box instance is checked against the netlist that fills it:
    the same ports, each connected with the port's width.
    """
    lines = []
    used = {}
    lines_in = iter(glue.lines)
    for line in lines_in:
        instance = INSTANCE.match(line)
        if not instance or not instance.group(1).startswith("jmd_"):
            lines.append(line)
            continue
        kind = instance.group(1)
        parameters = {}
        if instance.group(2) == "#(":
            for line in lines_in:
                parameter = re.match(r"\s*\.(\w+)\((.*)\),?\s*$", line)
                if parameter:
                    parameters[parameter.group(1)] = parameter.group(2)
                    continue
                header = re.match(r"\s*\)\s*(\\\S+|[A-Za-z_][\w$]*)\s*\(\s*$", line)
                if not header:
                    fail(f"glue: cannot read the parameters of a {kind} instance at '{line.strip()}'")
                name = header.group(1)
                break
        else:
            name = instance.group(3)
        if kind == "jmd_level":
            stage = re.fullmatch(r"\d+'([bdh])([0-9a-fA-F]+)|(\d+)", parameters.get("STAGE", ""))
            if not stage:
                fail(f"glue: level instance {name} has no constant STAGE")
            if stage.group(3):
                value = int(stage.group(3))
            else:
                value = int(stage.group(2), {"b": 2, "d": 10, "h": 16}[stage.group(1)])
            kind = f"jmd_level_stage{value}"
        if kind not in parts:
            fail(f"glue: black box {kind} ({name}) has no netlist")
        if kind in used:
            fail(f"glue: black box {kind} is instantiated twice ({used[kind]} and {name})")
        used[kind] = name
        part = parts[kind]
        lines.append(f"  {kind} {name} (\n")

        connected = set()
        for line in lines_in:
            lines.append(line)
            if re.match(r"\s*\);", line):
                break
            connection = CONNECTION.match(line)
            if not connection:
                fail(f"glue: cannot read a connection of {name} at '{line.strip()[:60]}'")
            port, expression = connection.groups()
            if port not in part.direction:
                fail(f"glue: {name} connects {port}, which {part.path} does not have")
            width = expression_width(expression, glue, f"glue {name}.{port}")
            if width != part.width[port]:
                fail(f"glue: {name}.{port} is {width} bits wide, {part.path} has {part.width[port]}")
            connected.add(port)
        open_ports = [port for port in part.ports if port not in connected and part.direction[port] == "input"]
        if open_ports:
            fail(f"glue: inputs {', '.join(open_ports[:5])} of {name} are not connected")
    unused = sorted(set(parts) - set(used))
    if unused:
        fail(f"glue: netlists for {', '.join(unused)} are not instantiated")
    return lines, used



def parameter_value(text):
    """Integer value of a parameter as Yosys writes it, or the text itself."""
    text = text.strip()
    number = re.fullmatch(r"(\d+)?'([sS]?)([bBoOdDhH])([0-9a-fA-F_]+)", text)
    if number:
        width, signed, base, digits = number.groups()
        value = int(digits.replace("_", ""), {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()])
        if signed and width and value >= 1 << (int(width) - 1):
            value -= 1 << int(width)
        return value
    if re.fullmatch(r"-?\d+", text):
        return int(text)
    return text


class Netlist:
    """One netlist that make names: a connecting unit or a part layout."""

    def __init__(self, kind, name, module, path, params):
        self.kind = kind
        self.name = name
        self.module = module
        self.path = path
        words = params.split()
        if len(words) % 2:
            fail(f"{name}: parameters '{params}' are not name and value pairs")
        self.params = {key: parameter_value(value) for key, value in zip(words[::2], words[1::2])}
        self.loaded = None
        self.instances = []
        self.instance_params = None

    def load(self):
        if self.loaded is None:
            if not os.path.isfile(self.path):
                fail(f"{self.kind} {self.name}: {self.path} missing")
            modules = read_modules(self.path)
            if len(modules) != 1 or modules[0].name != self.module:
                fail(f"{self.path}: expected module {self.module} alone, found "
                     f"{', '.join(m.name for m in modules)}")
            self.loaded = modules[0]
        return self.loaded


def read_instance(lines_in, line, where):
    """Type, name, parameters and connection lines of one instance from its first line."""
    instance = INSTANCE.match(line)
    kind = instance.group(1)
    parameters = {}
    if instance.group(2) == "#(":
        for line in lines_in:
            parameter = re.match(r"\s*\.(\w+)\((.*)\),?\s*$", line)
            if parameter:
                parameters[parameter.group(1)] = parameter_value(parameter.group(2))
                continue
            header = re.match(r"\s*\)\s*(\\\S+|[A-Za-z_][\w$]*)\s*\(\s*$", line)
            if not header:
                fail(f"{where}: cannot read the parameters of a {kind} instance at '{line.strip()}'")
            name = header.group(1)
            break
    else:
        name = instance.group(3)
    connections = []
    for line in lines_in:
        if re.match(r"\s*\);", line):
            break
        connections.append(line)
    return kind, name, parameters, connections


def check_connections(parent, child, name, connections):
    """Every connection of an instance names a port of the child with its width."""
    connected = set()
    for line in connections:
        connection = CONNECTION.match(line)
        if not connection:
            fail(f"{parent.path}: cannot read a connection of {name} at '{line.strip()[:60]}'")
        port, expression = connection.groups()
        if port not in child.direction:
            fail(f"{parent.path}: {name} connects {port}, which {child.path} does not have")
        width = expression_width(expression, parent, f"{parent.name} {name}.{port}")
        if width != child.width[port]:
            fail(f"{parent.path}: {name}.{port} is {width} bits wide, {child.path} has {child.width[port]}")
        connected.add(port)
    open_ports = [port for port in child.ports if port not in connected and child.direction[port] == "input"]
    if open_ports:
        fail(f"{parent.path}: inputs {', '.join(open_ports[:5])} of {name} are not connected")


def stitch_routed(args):
    """Fills the connecting units from the root down and writes the netlist and its parts table."""
    netlists = {}
    for kind, entries in (("connect", args.connect), ("part", args.part)):
        for name, module, path, params in entries:
            if name in netlists:
                fail(f"{name} is given twice")
            netlists[name] = Netlist(kind, name, module, path, params)
    if args.root not in netlists or netlists[args.root].kind != "connect":
        fail(f"root {args.root} is not a connecting unit")
    modules = set(args.black_boxes.split()) | {netlist.module for netlist in netlists.values()}

    # Each black box goes to the one netlist of its module whose parameters
    # it carries. Instances that share a netlist must agree on every
    # parameter, so that one layout can stand for all of them.
    def resolve(kind, parameters, where):
        found = [netlist for netlist in netlists.values() if netlist.module == kind
                 and all(parameters.get(key) == value for key, value in netlist.params.items())]
        if len(found) != 1:
            names = ", ".join(netlist.name for netlist in found) or "none"
            fail(f"{where}: {kind} with {parameters} matches {names}, expected exactly one netlist")
        netlist = found[0]
        if netlist.instance_params is None:
            netlist.instance_params = parameters
        elif netlist.instance_params != parameters:
            differences = sorted(key for key in set(parameters) | set(netlist.instance_params)
                                 if parameters.get(key) != netlist.instance_params.get(key))
            fail(f"{where}: {kind} differs from the other instances of {netlist.name} in {differences}")
        return netlist

    order = []
    pending = [netlists[args.root]]
    netlists[args.root].instances.append(args.root)
    rewritten = {}
    while pending:
        unit = pending.pop(0)
        module = unit.load()
        order.append(unit)
        lines = []
        lines_in = iter(module.lines)
        for line in lines_in:
            instance = INSTANCE.match(line)
            if not instance or instance.group(1) not in modules:
                lines.append(line)
                continue
            kind, name, parameters, connections = read_instance(lines_in, line, unit.path)
            child = resolve(kind, parameters, f"{unit.name} {name}")
            check_connections(module, child.load(), name, connections)
            if not child.instances:
                if child.kind == "connect":
                    pending.append(child)
                else:
                    order.append(child)
            child.instances.append(f"{unit.name}/{name}")
            lines.append(f"  {child.name} {name} (\n")
            lines.extend(connections)
            lines.append("  );\n")
        rewritten[unit.name] = lines

    # Top ports as in the RTL
    root = netlists[args.root].load()
    if args.top:
        expected = rtl_ports(args.top)
        found = [(root.direction[port], port) for port in root.ports]
        if found != expected:
            fail(f"{root.name} ports differ from {args.top}: {len(expected)} in the RTL, "
                 f"{len(found)} in {root.path}")

    parts = [netlist for netlist in order if netlist.kind == "part"]
    unused = sorted(name for name, netlist in netlists.items() if netlist.kind == "part" and not netlist.instances)
    if unused and not args.partial:
        fail(f"parts {', '.join(unused)} are not instantiated")

    # The layouts write their parasitics next to their netlists
    for part in parts:
        spef = os.path.splitext(part.path)[0] + ".spef"
        if not os.path.isfile(spef):
            fail(f"part {part.name}: {spef} missing")
        part.spef = spef

    partial = f"{args.output}.partial"
    with open(partial, "w") as out:
        out.write(f"// Generated by syn/gate/stitch.py from the connecting units below {args.root} "
                  "and the routed parts\n")
        for netlist in order:
            if netlist.kind == "connect":
                name = root.name if netlist.name == args.root else netlist.name
                lines = rewritten[netlist.name]
            else:
                name = netlist.name
                lines = netlist.load().lines
            header = MODULE.match(lines[0])
            out.write(f"{lines[0][:header.start(1)]}{name}{lines[0][header.end(1):]}")
            out.writelines(lines[1:])
    os.replace(partial, args.output)

    table = os.path.splitext(args.output)[0] + ".parts"
    with open(f"{table}.partial", "w") as out:
        for part in parts:
            out.write(f"{part.name} {len(part.instances)} {part.spef}\n")
    os.replace(f"{table}.partial", table)

    units = [netlist for netlist in order if netlist.kind == "connect"]
    print(f"stitch: {root.name} from {len(units)} connecting units and {len(parts)} parts "
          f"({sum(len(part.instances) for part in parts)} instances), written to {args.output}")
    for part in parts:
        print(f"stitch: part {part.name}: {len(part.instances)} instances")
    if unused:
        print(f"stitch: not below {args.root}: {' '.join(unused)}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", help="RTL of jmd_top, for the port list")
    parser.add_argument("--glue", help="jmd_top netlist with the units as black boxes")
    parser.add_argument("--unit", action="append", default=[], help="netlist of one unit")
    parser.add_argument("--stage", action="append", default=[], help="STAGE=netlist of one jmd_level")
    parser.add_argument("--library", action="append", default=[], help="cell or macro model file")
    parser.add_argument("--root", help="connecting unit at the top of the routed netlist")
    parser.add_argument("--connect", nargs=4, action="append", default=[],
                        metavar=("NAME", "MODULE", "NETLIST", "PARAMS"),
                        help="connecting unit with its children as black boxes")
    parser.add_argument("--part", nargs=4, action="append", default=[],
                        metavar=("NAME", "MODULE", "NETLIST", "PARAMS"), help="final netlist of a layout")
    parser.add_argument("--black-boxes", default="", help="modules that the connecting units leave as black boxes")
    parser.add_argument("--partial", action="store_true", help="allow parts that the root does not use")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

    if args.root:
        stitch_routed(args)
        return
    if not args.top or not args.glue:
        fail("--top and --glue are needed without --root")

    for path in [args.top, args.glue] + args.unit + [item.partition("=")[2] for item in args.stage] \
            + args.library:
        if not os.path.isfile(path):
            fail(f"{path} missing")

    # Parts, each a single module after the stages are renamed
    parts = {}
    defined = {}
    sources = [(path, None) for path in args.unit]
    for item in args.stage:
        stage, _, path = item.partition("=")
        if not stage.isdigit() or not path:
            fail(f"--stage {item} is not STAGE=netlist")
        sources.append((path, int(stage)))
    for path, stage in sources:
        modules = read_modules(path)
        if len(modules) != 1:
            fail(f"{path}: {len(modules)} modules, expected one flattened unit")
        part = modules[0]
        if stage is not None:
            if part.name != "jmd_level":
                fail(f"{path}: module is {part.name}, not jmd_level")
            part.name = f"jmd_level_stage{stage}"
            part.lines[0] = part.lines[0].replace("module jmd_level(", f"module {part.name}(", 1)
        if part.name in defined:
            fail(f"module {part.name} is defined in {defined[part.name]} and in {path}")
        defined[part.name] = path
        parts[part.name] = part

    # Glue, with every unit a black box that it does not define
    glue_modules = read_modules(args.glue)
    if len(glue_modules) != 1 or glue_modules[0].name != "jmd_top":
        fail(f"{args.glue}: expected jmd_top alone, found {', '.join(m.name for m in glue_modules)}")
    glue = glue_modules[0]
    if "jmd_top" in defined:
        fail(f"module jmd_top is defined in {defined['jmd_top']} and in {args.glue}")

    # Top ports as in the RTL
    expected = rtl_ports(args.top)
    found = [(glue.direction[port], port) for port in glue.ports]
    if found != expected:
        differences = [f"{e} / {f}" for e, f in zip(expected, found) if e != f]
        fail(f"jmd_top ports differ from {args.top}: {len(expected)} in the RTL, {len(found)} in the glue, "
             f"first differences {differences[:3]}")

    glue_lines, used = rewrite_glue(glue, parts)

    # Every instantiated type has a definition or a simulation model
    library = library_names(args.library)
    all_modules = list(parts.values()) + [glue]
    for module in all_modules:
        known = set(defined) | library | ({"jmd_level"} if module is glue else set())
        unknown = sorted(module.types - known)
        if unknown:
            fail(f"{module.path}: {module.name} instantiates {', '.join(unknown[:5])} without a model")

    partial = f"{args.output}.partial"
    with open(partial, "w") as out:
        out.write("// Generated by syn/gate/stitch.py from the glue, unit and level stage netlists\n")
        out.writelines(glue_lines)
        for part in parts.values():
            out.writelines(part.lines)
    os.replace(partial, args.output)

    cells = sum(1 for module in all_modules for line in module.lines if INSTANCE.match(line))
    print(f"stitch: jmd_top with {len(used)} black boxes filled, {len(parts)} netlists, "
          f"{cells} instances, written to {args.output}")


if __name__ == "__main__":
    main()
