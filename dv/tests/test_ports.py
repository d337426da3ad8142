#!/usr/bin/env python3
"""Runs syn/ports.py on hand-written timing logs and checks its verdicts."""
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
CASES = ROOT / "dv/tests/cases/ports"
SCRIPT = ROOT / "syn/ports.py"
UNITS = ["jmd_src", "jmd_mid", "jmd_hop", "jmd_dst"]

PERIOD = 2500
WIRE = 100

# Delays the logs were written from (ps): the arrival at each jmd_src output,
# the path from each jmd_dst input to its register and every feedthrough.
# A port of jmd_mid or jmd_hop carries only its feedthrough, so timed alone it
# adds the budget of the far port: 128 ps after an input, 201 ps before an
# output.
src = {"fit": 900, "slow": 1400, "near": 600, "far": 800, "long": 700}
dst = {"fit": 1200, "slow": 1100, "near": 500, "far": 850, "long": 550}
mid = {"near": 500, "far": 700, "long": 600}
hop = {"long": 500, "back": 200}
AFTER_INPUT = 128
BEFORE_OUTPUT = 201


def margin(*delays):
    """Period left over a route of the given delays, a wire per hop."""
    return PERIOD - sum(delays) - WIRE * (len(delays) - 1)


EXPECTED = {
    "jmd_src.o_fit -> jmd_dst.i_fit": margin(src["fit"], dst["fit"]),
    "jmd_src.o_slow -> jmd_dst.i_slow": margin(src["slow"], dst["slow"]),
    "jmd_src.o_near -> jmd_mid.i_near": margin(src["near"], mid["near"] + AFTER_INPUT),
    "jmd_src.o_near -> jmd_mid.i_near -> jmd_mid.o_near -> jmd_dst.i_near":
        margin(src["near"], mid["near"], dst["near"]),
    "jmd_mid.o_near -> jmd_dst.i_near": margin(BEFORE_OUTPUT + mid["near"], dst["near"]),
    "jmd_src.o_far -> jmd_mid.i_far": margin(src["far"], mid["far"] + AFTER_INPUT),
    "jmd_src.o_far -> jmd_mid.i_far -> jmd_mid.o_far -> jmd_dst.i_far":
        margin(src["far"], mid["far"], dst["far"]),
    "jmd_mid.o_far -> jmd_dst.i_far": margin(BEFORE_OUTPUT + mid["far"], dst["far"]),
    "jmd_src.o_long -> jmd_mid.i_long": margin(src["long"], mid["long"] + AFTER_INPUT),
    "jmd_src.o_long -> jmd_mid.i_long -> jmd_mid.o_long -> jmd_hop.i_long":
        margin(src["long"], mid["long"], hop["long"] + AFTER_INPUT),
    "jmd_src.o_long -> jmd_mid.i_long -> jmd_mid.o_long -> jmd_hop.i_long -> jmd_hop.o_long"
    " -> jmd_dst.i_long": margin(src["long"], mid["long"], hop["long"], dst["long"]),
    "jmd_mid.o_long -> jmd_hop.i_long": margin(BEFORE_OUTPUT + mid["long"],
                                               hop["long"] + AFTER_INPUT),
    "jmd_mid.o_long -> jmd_hop.i_long -> jmd_hop.o_long -> jmd_dst.i_long":
        margin(BEFORE_OUTPUT + mid["long"], hop["long"], dst["long"]),
    "jmd_hop.o_long -> jmd_dst.i_long": margin(BEFORE_OUTPUT + hop["long"], dst["long"]),
    "jmd_hop.o_back -> jmd_hop.i_back": margin(BEFORE_OUTPUT + hop["back"],
                                               hop["back"] + AFTER_INPUT),
    "jmd_hop.o_back -> jmd_hop.i_back -> jmd_hop.o_back -> jmd_hop.i_back":
        margin(BEFORE_OUTPUT + hop["back"], hop["back"], hop["back"] + AFTER_INPUT),
}
LOOP = "jmd_hop.o_back -> jmd_hop.i_back -> jmd_hop.o_back -> jmd_hop.i_back -> jmd_hop.o_back"
WORST = "jmd_src.o_long -> jmd_mid.i_long -> jmd_mid.o_long -> jmd_hop.i_long -> jmd_hop.o_long" \
    " -> jmd_dst.i_long"

errors = []


def run(folder, top="jmd_top.sv", units=UNITS):
    logs = [str(folder / f"{unit}.log") for unit in units]
    return subprocess.run([sys.executable, str(SCRIPT), "--all", str(folder / top)] + logs,
                          capture_output=True, text=True)


def expect(condition, message):
    if not condition:
        errors.append(message)


# Verdicts and margins
result = run(CASES)
print(result.stdout, end="")
seen = {}
loops = []
for line in result.stdout.splitlines():
    route = re.match(r"(connection|chain|failing): ([-+][0-9.]+) ps (.+?): ", line)
    if route:
        seen[route.group(3)] = (route.group(1), float(route.group(2)))
    elif line.startswith("failing: loop "):
        loops.append(line[len("failing: loop "):])
for path, value in EXPECTED.items():
    verdict = "failing" if value < 0 else "chain" if path.count("->") > 1 else "connection"
    if path not in seen:
        errors.append(f"no line for {path}")
    elif seen[path] != (verdict, value):
        errors.append(f"{path}: {seen[path]} printed, {verdict} {value:+.1f} expected")
expect(set(seen) == set(EXPECTED), f"routes not expected: {sorted(set(seen) - set(EXPECTED))}")
expect(loops == [LOOP], f"loops {loops}, expected {LOOP}")
expect("not chained: jmd_mid.i_ext -> jmd_mid.o_ext meets a port of the top" in result.stdout,
       "feedthrough at the top's ports not reported")
failing = sum(value < 0 for value in EXPECTED.values()) + 1
summary = (f"between units: 10 connections, 7 chains, {failing} failing, "
           f"worst {min(EXPECTED.values()):+.1f} ps {WORST}")
expect(summary in result.stdout.splitlines(), f"summary is not: {summary}")
expect(result.returncode == 1, f"exit status {result.returncode} with failing routes")


# Broken inputs must stop the check with an error
def broken(name, edit, message, units=UNITS):
    with tempfile.TemporaryDirectory() as folder:
        folder = Path(folder)
        for source in CASES.iterdir():
            shutil.copy(source, folder)
        edit(folder)
        result = run(folder, units=units)
        if result.returncode == 0 or message not in result.stderr:
            errors.append(f"{name}: exit status {result.returncode}, stderr {result.stderr!r}")


def rewrite(path, old, new):
    text = path.read_text()
    assert old in text, f"{old!r} not in {path.name}"
    path.write_text(text.replace(old, new))


broken("missing log", lambda folder: (folder / "jmd_dst.log").unlink(), "jmd_dst.log missing")
broken("no feedthrough section",
       lambda folder: rewrite(folder / "jmd_dst.log", "feedthroughs: 0\n", ""),
       "no feedthrough section")
broken("unparsed line",
       lambda folder: rewrite(folder / "jmd_dst.log", "port: i_far 1449.0", "port: i_far 1449.0 ps"),
       "cannot parse")
broken("port without slack",
       lambda folder: rewrite(folder / "jmd_dst.log", "port: i_far 1449.0\n", ""),
       "no slack for jmd_dst.i_far")
broken("unit without log", lambda folder: None, "no timing log for jmd_dst", units=UNITS[:3])

for error in errors:
    print(f"FAIL: {error}")
if errors:
    sys.exit(1)
print("PASS")
