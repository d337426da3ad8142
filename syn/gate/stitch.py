#!/usr/bin/env python3
"""Joins the glue, unit and level stage netlists of jmd_top into one netlist."""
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


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True, help="RTL of jmd_top, for the port list")
    parser.add_argument("--glue", required=True, help="jmd_top netlist with the units as black boxes")
    parser.add_argument("--unit", action="append", default=[], help="netlist of one unit")
    parser.add_argument("--stage", action="append", default=[], help="STAGE=netlist of one jmd_level")
    parser.add_argument("--library", action="append", default=[], help="cell or macro model file")
    parser.add_argument("-o", "--output", required=True)
    args = parser.parse_args()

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
