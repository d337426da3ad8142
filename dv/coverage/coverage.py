#!/usr/bin/env python3
"""Line, branch and cover-point figures of the jmd_top coverage runs."""

import argparse
import configparser
import glob
import hashlib
import os
import re
import subprocess
import sys
from collections import defaultdict

TARGET = 90.0
HEADER = "# SystemC::Coverage-3"
RECORD = re.compile(r"^C '(.*)' (\d+)$")
SUMMARY = re.compile(r"^\s*(\w+)\s*:\s*([\d.]+)%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)\s*$")
SECTIONS = [
    "Tests",
    "Totals",
    "Verilator summary",
    "Units",
    "Exclusions",
    "Cover points",
    "Issued modes",
    "Uncovered lines",
    "Uncovered branches",
]


class FlowError(Exception):
    """A file, a tool run or a number the flow needs is missing or unreadable."""


# Coverage data files

def parse_dat(path):
    if not os.path.isfile(path):
        raise FlowError(f"{path}: missing")
    records = []
    with open(path, encoding="utf-8", errors="strict") as f:
        lines = f.read().split("\n")
    if not lines or lines[0] != HEADER:
        raise FlowError(f"{path}: first line is not '{HEADER}'")
    for number, text in enumerate(lines[1:], start=2):
        if text == "":
            continue
        match = RECORD.match(text)
        if not match:
            raise FlowError(f"{path}:{number}: unparsed line: {text[:120]!r}")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item == "":
                continue
            key, sep, value = item.partition("\x02")
            if not sep:
                raise FlowError(f"{path}:{number}: field without a value: {item!r}")
            fields[key] = value
        for key in ("t", "f", "l"):
            if key not in fields:
                raise FlowError(f"{path}:{number}: record without '{key}'")
        records.append((fields, int(match.group(2)), text))
    return records


def expand_lines(spec, fallback):
    if not spec:
        return {fallback}
    lines = set()
    for part in spec.split(","):
        first, _, last = part.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            raise FlowError(f"line list {spec!r} not understood")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# Source points: the same statement in every instance and parameterization

class Point:
    def __init__(self, kind, path, line, column, arm):
        self.kind = kind
        self.path = path
        self.line = line
        self.column = column
        self.arm = arm
        self.count = 0
        self.copies = []
        self.lines = set()
        self.exclusion = None
        self.return_arm = False

    def where(self):
        return f"{self.path}:{self.line}"


def source_points(records):
    points = {}
    for fields, count, _ in records:
        key = (fields["t"], fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        point = points.get(key)
        if point is None:
            point = points[key] = Point(*key)
        point.count += count
        point.copies.append(count)
        if fields.get("S") or fields["t"] == "line":
            point.lines |= expand_lines(fields.get("S"), int(fields["l"]))
    return list(points.values())


def return_arms(points, root):
    """Arms that end in a return. Verilator 5.052 never counts them, even when they run."""
    returns = {}
    for point in points:
        if point.arm in ("block", "cond_then", "cond_else"):
            continue
        if point.path not in returns:
            with open(os.path.join(root, point.path), encoding="utf-8") as f:
                returns[point.path] = {n for n, text in enumerate(f, start=1)
                                       if re.search(r"\breturn\b", text.split("//")[0])}
        point.return_arm = bool(point.lines & returns[point.path])


# Exclusions

def synthesis_off_lines(path):
    """Lines inside `ifndef SYNTHESIS blocks, which only assertions and their helpers use."""
    inside = set()
    stack = []
    with open(path, encoding="utf-8") as f:
        for number, text in enumerate(f, start=1):
            word = text.strip().split()
            directive = word[0] if word else ""
            if directive in ("`ifdef", "`ifndef"):
                stack.append(directive == "`ifndef" and len(word) > 1 and word[1] == "SYNTHESIS")
            elif directive in ("`else", "`elsif"):
                if not stack:
                    raise FlowError(f"{path}:{number}: {directive} without `ifdef")
                stack[-1] = False
            elif directive == "`endif":
                if not stack:
                    raise FlowError(f"{path}:{number}: `endif without `ifdef")
                stack.pop()
            elif any(stack):
                inside.add(number)
    if stack:
        raise FlowError(f"{path}: unterminated `ifdef")
    return inside


class Exclusion:
    def __init__(self, name, section, root):
        self.name = name
        self.reason = " ".join(section.get("reason", "").split())
        if not self.reason:
            raise FlowError(f"exclusion [{name}] has no reason")
        self.region = section.get("region")
        self.unreachable = section.getboolean("unreachable", fallback=False)
        self.kinds = section.get("points", "line branch").split()
        self.arm = section.get("arm")
        self.lines = defaultdict(set)
        if self.region is not None:
            if self.region != "ifndef SYNTHESIS":
                raise FlowError(f"exclusion [{name}]: unknown region {self.region!r}")
            for pattern in section.get("files", "").split():
                paths = sorted(glob.glob(os.path.join(root, pattern)))
                if not paths:
                    raise FlowError(f"exclusion [{name}]: no file matches {pattern}")
                for path in paths:
                    self.lines[os.path.relpath(path, root)] |= synthesis_off_lines(path)
        else:
            path = section.get("file")
            match = section.get("match")
            through = section.get("through")
            if not path or not match:
                raise FlowError(f"exclusion [{name}] needs either region or file and match")
            full = os.path.join(root, path)
            if not os.path.isfile(full):
                raise FlowError(f"exclusion [{name}]: {path} missing")
            with open(full, encoding="utf-8") as f:
                text = f.read().split("\n")
            hits = [n for n, line in enumerate(text, start=1) if match in line]
            if len(hits) != 1:
                raise FlowError(f"exclusion [{name}]: '{match}' found on {len(hits)} lines of {path}, not one")
            last = hits[0]
            if through:
                ends = [n for n, line in enumerate(text, start=1) if n >= hits[0] and through in line]
                if not ends:
                    raise FlowError(f"exclusion [{name}]: '{through}' not found after line {hits[0]} of {path}")
                last = ends[0]
            self.lines[path] |= set(range(hits[0], last + 1))
        self.points = []

    def covers(self, point):
        if point.kind not in self.kinds or (self.arm and point.arm != self.arm):
            return False
        return point.line in self.lines.get(point.path, ())


def load_exclusions(path, root):
    if not os.path.isfile(path):
        raise FlowError(f"{path}: missing")
    parser = configparser.ConfigParser(interpolation=None)
    parser.optionxform = str
    parser.read(path, encoding="utf-8")
    if not parser.sections():
        raise FlowError(f"{path}: no exclusions read")
    return [Exclusion(name, parser[name], root) for name in parser.sections()]


# Tests

def test_results(runs, seed, tests):
    passed, failed = [], []
    for test in tests:
        rc_path = os.path.join(runs, f"{test}.s{seed}.rc")
        log_path = os.path.join(runs, f"{test}.s{seed}.log")
        dat_path = os.path.join(runs, f"{test}.s{seed}.dat")
        for path in (rc_path, log_path):
            if not os.path.isfile(path):
                raise FlowError(f"{path}: missing, so test {test} did not run")
        text = open(rc_path, encoding="utf-8").read().strip()
        if not text.isdigit():
            raise FlowError(f"{rc_path}: exit status {text!r} not understood")
        status = int(text)
        log = open(log_path, encoding="utf-8", errors="replace").read().splitlines()
        verdict = status == 0 and "PASS" in log and not any("FAIL" in x or "Error" in x for x in log)
        if verdict:
            if not os.path.isfile(dat_path):
                raise FlowError(f"{dat_path}: missing for passing test {test}")
            passed.append((test, dat_path))
        else:
            first = next((x for x in log if "FAIL" in x or "Error" in x), "no PASS line")
            reason = "timed out" if status == 124 else f"exit status {status}"
            failed.append((test, f"{reason}: {first.strip()[:160]}"))
    return passed, failed


def check_sources(model, root):
    path = os.path.join(model, "sources.sha256")
    if not os.path.isfile(path):
        raise FlowError(f"{path}: missing")
    changed = []
    with open(path, encoding="utf-8") as f:
        for number, text in enumerate(f, start=1):
            digest, _, name = text.rstrip("\n").partition("  ")
            if len(digest) != 64 or not name:
                raise FlowError(f"{path}:{number}: unparsed line: {text.strip()!r}")
            full = os.path.join(root, name)
            if not os.path.isfile(full) or hashlib.sha256(open(full, "rb").read()).hexdigest() != digest:
                changed.append(name)
    if changed:
        raise FlowError(f"changed since the coverage build, so make coverage must run again: {' '.join(changed)}")


def run(command):
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise FlowError(f"{' '.join(command)} exited with {result.returncode}: {result.stderr.strip()[:400]}")
    return result.stdout


# Cover points

def declared_cover_points(path):
    if not os.path.isfile(path):
        raise FlowError(f"{path}: missing")
    text = open(path, encoding="utf-8").read()
    labels = re.findall(r"^\s*(c_\w+)\s*:\s*\n\s*cover property", text, re.M)
    crosses = re.findall(r"^\s*(\w+)\s*:\s*cross\b", text, re.M)
    groups = re.findall(r"^\s*covergroup\s+(\w+)", text, re.M)
    if not labels or not crosses or not groups:
        raise FlowError(f"{path}: no cover properties, covergroup or cross found")
    return labels, groups, crosses


def cover_counts(records, source):
    properties = defaultdict(int)
    bins = defaultdict(int)
    for fields, count, _ in records:
        if fields["t"] == "user" and fields["f"] == source:
            properties[fields.get("o", "")] += count
        elif fields["t"] == "covergroup" and fields["f"] == source:
            name = fields.get("h")
            if not name:
                raise FlowError(f"covergroup bin without a name in {source}")
            bins[name] += count
    return properties, bins


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure(hit, total):
    return f"{percent(hit, total):6.2f}% ({hit}/{total})"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True, help="folder for the report and merged data")
    parser.add_argument("--model", required=True, help="folder of the coverage build of the RTL")
    parser.add_argument("--runs", required=True, help="folder of the test runs")
    parser.add_argument("--seed", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--known-fail", default="",
                        help="tests listed as known issues, whose failure is reported but does not fail the target")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--root", default=".")
    args = parser.parse_args()

    root = args.root
    build = args.build
    tests = args.tests.split()
    known = set(args.known_fail.split())
    failures = []
    report = []

    def out(text=""):
        report.append(text)

    def section(title):
        out()
        out(title)
        out("-" * len(title))

    # Runs and merge
    if not tests:
        raise FlowError("no tests given")
    check_sources(args.model, root)
    passed, failed = test_results(args.runs, args.seed, tests)
    for test, why in failed:
        if test not in known:
            failures.append(f"test {test} failed ({why}), so its coverage is not merged")
    if not passed:
        raise FlowError("no test passed, nothing to merge")
    merged = os.path.join(build, "merged.dat")
    rtl_dat = os.path.join(build, "rtl.dat")
    annotate = os.path.join(build, "annotate")
    run(["verilator_coverage", "--write", merged] + [dat for _, dat in passed])
    records = parse_dat(merged)

    # RTL line and branch points only
    rtl = [r for r in records if r[0]["f"].startswith("rtl/") and r[0]["t"] in ("line", "branch")]
    if not rtl:
        raise FlowError(f"{merged}: no line or branch points of rtl/")
    with open(rtl_dat, "w", encoding="utf-8") as f:
        f.write(HEADER + "\n")
        for _, _, text in rtl:
            f.write(text + "\n")

    # Verilator's own figures, per point and parameterization, as a cross-check of the parse
    summary = {}
    for text in run(["verilator_coverage", "--report", "summary", rtl_dat]).splitlines():
        match = SUMMARY.match(text)
        if match:
            summary[match.group(1)] = (int(match.group(3)), int(match.group(4)))
    for kind in ("line", "branch"):
        if kind not in summary:
            raise FlowError(f"verilator_coverage --report summary gave no '{kind}' figure")
        raw = [r for r in rtl if r[0]["t"] == kind]
        mine = (sum(1 for r in raw if r[1] > 0), len(raw))
        if mine != summary[kind]:
            raise FlowError(f"{kind} points: verilator_coverage counts {summary[kind]}, this script {mine}")

    if os.path.isdir(annotate):
        for old in glob.glob(os.path.join(annotate, "**", "*"), recursive=True):
            if os.path.isfile(old):
                os.remove(old)
    run(["verilator_coverage", "--annotate", annotate, "--annotate-all", "--annotate-min", "1", rtl_dat])
    rtl_files = sorted({r[0]["f"] for r in rtl})
    for path in rtl_files:
        if not os.path.isfile(os.path.join(annotate, os.path.basename(path))):
            raise FlowError(f"annotated source of {path} missing from {annotate}")

    # Exclusions
    points = source_points(rtl)
    return_arms(points, root)
    exclusions = load_exclusions(args.exclusions, root)
    for point in points:
        for exclusion in exclusions:
            if exclusion.covers(point):
                point.exclusion = exclusion
                exclusion.points.append(point)
                break
    for exclusion in exclusions:
        if not exclusion.points:
            failures.append(f"exclusion [{exclusion.name}] matches no coverage point")
        if exclusion.unreachable:
            for point in exclusion.points:
                if point.count:
                    failures.append(f"exclusion [{exclusion.name}] claims {point.where()} unreachable, "
                                    f"but it was hit {point.count} times")

    # Lines: a source line is covered when every line point holding it was hit
    line_state = {}
    for point in points:
        if point.kind != "line" or point.exclusion:
            continue
        for line in point.lines:
            key = (point.path, line)
            line_state[key] = line_state.get(key, True) and point.count > 0
    branches = [p for p in points if p.kind == "branch" and not p.exclusion]

    units = defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), covered in line_state.items():
        units[path][0] += covered
        units[path][1] += 1
    for point in branches:
        units[point.path][2] += point.count > 0
        units[point.path][3] += 1
    line_hit = sum(u[0] for u in units.values())
    line_total = sum(u[1] for u in units.values())
    branch_hit = sum(u[2] for u in units.values())
    branch_total = sum(u[3] for u in units.values())
    if not line_total or not branch_total:
        raise FlowError("no line or branch left after exclusions")

    # The same after exclusions, but counting every parameterization of a statement apart
    copies = {}
    for kind in ("line", "branch"):
        counts = [c for p in points if p.kind == kind and not p.exclusion for c in p.copies]
        copies[kind] = (sum(1 for c in counts if c), len(counts))

    # Uncovered lines of an arm ending in return may still have run
    unmeasured = set()
    for point in points:
        if point.kind == "line" and point.return_arm and not point.exclusion:
            unmeasured |= {(point.path, line) for line in point.lines}
    unmeasured_branches = sum(1 for p in branches if p.return_arm and not p.count)
    uncovered_lines = sorted(k for k, covered in line_state.items() if not covered)

    # Cover points
    labels, groups, crosses = declared_cover_points(args.cover_points)
    source = os.path.relpath(args.cover_points, root)
    properties, bins = cover_counts(records, source)
    per_test = {}
    for test, dat in passed:
        data = parse_dat(dat)
        if not any(c for f, c, _ in data if f["f"].startswith("rtl/")):
            raise FlowError(f"{dat}: no point of rtl/ was hit, so the data was not written by the model")
        per_test[test] = cover_counts(data, source)[0]
    for label in labels:
        if label not in properties:
            raise FlowError(f"cover point {label} missing from the coverage data")
        if properties[label] == 0:
            failures.append(f"cover point {label} never hit")
    cross_bins = {}
    for group in groups:
        for cross in crosses:
            prefix = f"{group}.{cross}."
            found = {name[len(prefix):]: count for name, count in bins.items() if name.startswith(prefix)}
            if found:
                cross_bins[f"{group}.{cross}"] = found
    if len(cross_bins) != len(crosses):
        raise FlowError(f"cross bins missing from the coverage data: found {sorted(cross_bins)}")

    # Report
    models = sorted({os.path.basename(f)[:-3] for f in rtl_files if f.startswith("rtl/asap7/")})
    rams = f"RAM macro models {' '.join(models)}" if models else "RAM flop arrays only"
    out(f"jmd_top coverage, full build, seed {args.seed}, {rams}")
    section("Tests")
    for test, _ in passed:
        out(f"  {test:16s} PASS")
    for test, why in failed:
        mark = "FAIL, known issue, not merged," if test in known else "FAIL"
        out(f"  {test:16s} {mark} {why}")
    for test, _ in passed:
        if test in known:
            out(f"  {test} is listed in KNOWN_FAIL but passed, so take it off the list")

    section("Totals")
    out(f"  lines     {figure(line_hit, line_total)}  target {TARGET:.0f}%")
    out(f"  branches  {figure(branch_hit, branch_total)}  target {TARGET:.0f}%")
    out(f"  Of the uncovered, {len(set(uncovered_lines) & unmeasured)} lines and {unmeasured_branches} branches "
        "are arms ending in return, which Verilator never counts.")
    out("  Lines are source lines of rtl/ under Verilator line points, and branches are Verilator")
    out("  branch points. Both merge every instance and parameterization of a statement.")

    section("Verilator summary")
    out("  Points counted per parameterization, as verilator_coverage --report summary gives them for")
    out("  rtl.dat, before and after the exclusions")
    for kind in ("line", "branch"):
        out(f"  {kind:8s}  {figure(*summary[kind])}  {figure(*copies[kind])}")

    section("Units")
    out(f"  {'file':32s} {'lines':>22s} {'branches':>22s}")
    for path in sorted(units):
        u = units[path]
        line_text = figure(u[0], u[1]) if u[1] else "none"
        branch_text = figure(u[2], u[3]) if u[3] else "none"
        out(f"  {path:32s} {line_text:>22s} {branch_text:>22s}")

    section("Exclusions")
    for exclusion in exclusions:
        hit = sum(1 for p in exclusion.points if p.count)
        out(f"  [{exclusion.name}] {len(exclusion.points)} points, {hit} of them hit")
        out(f"    {exclusion.reason}")

    section("Cover points")
    for label in labels:
        who = [t for t, counts in per_test.items() if counts.get(label, 0)]
        out(f"  {label:28s} {properties[label]:10d}  {' '.join(who) if who else 'no test'}")

    section("Issued modes")
    for name, found in sorted(cross_bins.items()):
        hit = sum(1 for c in found.values() if c)
        out(f"  {name}: {hit} of {len(found)} bins hit")
        missing = sorted(b for b, c in found.items() if c == 0)
        for start in range(0, len(missing), 4):
            out("    never: " + "  ".join(missing[start:start + 4]))
        for bin_name in missing:
            failures.append(f"cover point {name} bin {bin_name} never hit")

    sources = {}

    def text_of(path, line):
        if path not in sources:
            with open(os.path.join(root, path), encoding="utf-8") as f:
                sources[path] = f.read().split("\n")
        lines = sources[path]
        return lines[line - 1].strip() if 0 < line <= len(lines) else ""

    section("Uncovered lines")
    out("  Lines marked 'return arm' belong to an arm that ends in return. Verilator never counts")
    out("  such an arm, so they stay uncovered here whether they ran or not.")
    for path, line in uncovered_lines:
        mark = "  (return arm)" if (path, line) in unmeasured else ""
        out(f"  {path}:{line}: {text_of(path, line)}{mark}")

    section("Uncovered branches")
    for point in sorted((p for p in branches if not p.count), key=lambda p: (p.path, p.line, p.arm)):
        mark = "  (return arm)" if point.return_arm else ""
        out(f"  {point.where()}: {point.arm}: {text_of(point.path, point.line)}{mark}")

    if percent(line_hit, line_total) < TARGET:
        failures.append(f"line coverage {percent(line_hit, line_total):.2f}% below {TARGET:.0f}%")
    if percent(branch_hit, branch_total) < TARGET:
        failures.append(f"branch coverage {percent(branch_hit, branch_total):.2f}% below {TARGET:.0f}%")

    out()
    out("Result")
    out("------")
    for failure in failures:
        out(f"  FAIL {failure}")
    if not failures:
        out("  PASS")

    text = "\n".join(report) + "\n"
    for title in SECTIONS:
        if f"\n{title}\n{'-' * len(title)}\n" not in text:
            raise FlowError(f"report section '{title}' missing")
    path = os.path.join(build, "report.txt")
    with open(path, "w", encoding="utf-8") as f:
        f.write(text)

    # The console gets everything up to the uncovered lists
    print(text.split("\nUncovered lines\n")[0].rstrip())
    print(f"\nReport: {path}, annotated sources: {annotate}")
    for failure in failures:
        print(f"coverage: FAIL {failure}")
    if failures:
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except FlowError as error:
        print(f"coverage: error: {error}", file=sys.stderr)
        sys.exit(2)
