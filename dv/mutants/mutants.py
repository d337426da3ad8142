#!/usr/bin/env python3
"""Draw and run the deliberate one-line RTL test bugs of dv/mutants/mutants.tsv."""

import argparse
import csv
import glob
import hashlib
import os
import re
import shutil
import subprocess
import sys
import threading
import time

TABLE = "dv/mutants/mutants.tsv"
HEADER = ("# Deliberate test bugs, not design changes. Each row is applied to a copy of the tree\n"
          "# by dv/mutants/mutants.py and run against its test. The product never contains them.\n")
FIELDS = ["id", "file", "line", "kind", "operator", "old", "new", "test", "result", "killed_by",
          "waiver"]

# Tests made of several testbench builds, each in its own folder
PARTS = {"apri": "apri-*-d*"}

# Units whose lines count as control logic; the rest is datapath
CONTROL = {
    "jmd_csr", "jmd_csr_axil", "jmd_ctx", "jmd_jobq", "jmd_jobq_ctx", "jmd_axi_rd",
    "jmd_sched", "jmd_sched_share", "jmd_ingress", "jmd_ingress_rx", "jmd_ingress_credit",
    "jmd_egress", "jmd_egress_pack", "jmd_egress_out", "jmd_egress_rsv", "jmd_egress_chain",
    "jmd_egress_store", "jmd_page_pool", "jmd_chst_bank",
    "jmd_chst_control", "jmd_sqrd_ctrl", "jmd_sqrd_wb", "jmd_fifo", "jmd_rr_arb",
    "jmd_apri", "jmd_apri_rx", "jmd_apri_credit", "jmd_apri_chain", "jmd_sched_apri",
}

# The test that runs each unit
TESTS = {
    "jmd_csr": "csr", "jmd_csr_axil": "csr", "jmd_ctx": "ctx", "jmd_jobq": "axi",
    "jmd_jobq_ctx": "axi", "jmd_axi_rd": "axi", "jmd_sched": "sched",
    "jmd_sched_share": "sched", "jmd_ingress": "pool", "jmd_ingress_rx": "pool",
    "jmd_ingress_credit": "pool", "jmd_egress": "pool", "jmd_egress_pack": "pool",
    "jmd_egress_out": "pool", "jmd_egress_rsv": "pool", "jmd_egress_chain": "pool",
    "jmd_egress_store": "pool", "jmd_page_pool": "pool", "jmd_chst": "chst",
    "jmd_chst_bank": "chst", "jmd_chst_control": "chst", "jmd_chst_qh_store": "chst",
    "jmd_chst_row_store": "chst", "jmd_chst_soft_store": "chst", "jmd_rot": "rot",
    "jmd_rot_operand": "rot", "jmd_rot_sum": "rot", "jmd_soft": "soft", "jmd_lvl": "lvl-full-s15",
    "jmd_lvl_cancel": "lvl-full-s15", "jmd_lvl_enumerate": "lvl-full-s15", "jmd_lvl_metric": "lvl-full-s15",
    "jmd_bmrg": "bmrg-full-s15", "jmd_bitonic_merge": "bmrg-full-s15", "jmd_merge_cell": "bmrg-full-s15",
    "jmd_level": "lvl-full-s15", "jmd_fifo": "common", "jmd_rr_arb": "common", "jmd_cmul": "common",
    "jmd_ram_sp": "common", "jmd_ram_1r1w": "common", "jmd_sqrd": "sqrd-full", "jmd_sqrd_ctrl": "sqrd-full",
    "jmd_sqrd_dp": "sqrd-full", "jmd_sqrd_lane": "sqrd-full", "jmd_sqrd_scalar": "sqrd-full", "jmd_sqrd_tree": "sqrd-full",
    "jmd_sqrd_wb": "sqrd-full", "jmd_rsqrt": "sqrd-full", "jmd_sqrd_job": "sqrd-full",
    "jmd_sqrd_load": "sqrd-full", "jmd_sqrd_tag": "sqrd-full", "jmd_sqrd_matrix": "sqrd-full",
    "jmd_sqrd_operand": "sqrd-full", "jmd_sqrd_accum": "sqrd-full", "jmd_sqrd_result": "sqrd-full",
    "jmd_apri": "apri", "jmd_apri_rx": "apri", "jmd_apri_credit": "apri", "jmd_apri_chain": "apri",
    "jmd_apri_write": "apri", "jmd_apri_read": "apri", "jmd_apri_delay": "apri",
    "jmd_soft_prior": "soft", "jmd_soft_sort": "soft", "jmd_sched_apri": "sched",
}

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-eq", r"!=(?!=)", "=="),
    ("lt-le", r"(?<![<\s])\s<\s(?![<=])", " <= "),
    ("ge-gt", r"\s>=\s", " > "),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("plus-minus", r"(?<![+])\s\+\s(?![+])", " - "),
    ("minus-plus", r"(?<![-])\s-\s(?![-])", " + "),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("not-drop", r"!(?=[a-z_(])", ""),
]

# Declarations, loop headers, reset branches and elaboration checks are not drawn
SKIP = re.compile(r"^\s*(?://|input|output|logic|localparam|parameter|typedef|import|module|end|`|for\s*\()"
                  r"|i_rst_n|_W\s*!=|%")

# How a failing simulation was stopped, tried on each log line in order
ASSERTION = re.compile(r"Assertion failed|'assert' failed")
WATCHDOG = re.compile(r"time-out|timeout|timed out|watchdog", re.IGNORECASE)
FAILURE = re.compile(r"FAIL|\bERROR\b")

# Compiler levels of the mutant and reference builds. The top-level harness
# uses the same ones: the model builds in about half the time of -Os and runs
# as fast.
OPT = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]

# Rows that may survive on a written reason alone
MAX_WAIVED = 2

# Parts of a Verilator build that do not depend on the RTL
RUNTIME = ("verilated*.o", "verilated*.d")


def candidates(path):
    """Lines of logic in one RTL file, up to its assertion section."""
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            # Without its newline, so that an operator ending the line is not drawn
            text = text.rstrip("\n")
            if "`ifndef SYNTHESIS" in text:
                break
            if SKIP.search(text) or "assert" in text or "$" in text:
                continue
            if any(re.search(pattern, text) for _, pattern, _ in OPERATORS):
                rows.append((number, text))
    return rows


def mutate(text):
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, text):
            return name, re.sub(pattern, replacement, text, count=1)
    return None, None


def shuf(lines, count, seed, scratch):
    # shuf reads its randomness from a file, so a hash chain of the seed makes the draw repeatable
    block = hashlib.sha256(seed.encode()).digest()
    source = os.path.join(scratch, "shuf_seed")
    with open(source, "wb") as handle:
        for _ in range(2048):
            block = hashlib.sha256(block).digest()
            handle.write(block)
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                         input="\n".join(lines), capture_output=True, text=True, check=True).stdout
    return out.splitlines()


def read_table():
    with open(TABLE) as handle:
        rows = list(csv.DictReader((l for l in handle if not l.startswith("#")), delimiter="\t"))
    for row in rows:
        for field in FIELDS:
            row[field] = row.get(field) or ""
    return rows


def write_table(rows):
    # Notes on rows that left the table follow the header and are kept
    with open(TABLE) as handle:
        notes = [l for l in handle if l.startswith("# Left the table:")]
    with open(TABLE, "w", newline="") as handle:
        handle.write(HEADER)
        handle.writelines(notes)
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n",
                                extrasaction="ignore")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    pools = {"control": [], "datapath": []}
    for name in sorted(os.listdir("rtl")) + [f"common/{n}" for n in sorted(os.listdir("rtl/common"))]:
        unit = os.path.basename(name)[:-3]
        if not name.endswith(".sv") or unit not in TESTS:
            continue
        if args.unit and not unit.startswith(args.unit):
            continue
        if args.file and f"rtl/{name}" not in args.file:
            continue
        kind = "control" if unit in CONTROL else "datapath"
        for number, _ in candidates(f"rtl/{name}"):
            if (f"rtl/{name}", str(number)) not in taken:
                pools[kind].append(f"rtl/{name}:{number}")
    os.makedirs(args.build, exist_ok=True)
    # Numbers of rows that left the table are not given out again
    with open(TABLE) as handle:
        numbers = [int(n) for n in re.findall(r"\bM(\d+)\b", handle.read())]
    next_id = max(numbers, default=0) + 1
    # A row that left the table is replaced from its own unit, of either kind
    if args.file:
        units = "+".join(os.path.basename(f)[:-3] for f in args.file)
        draws = [(pools["control"] + pools["datapath"], args.count, f"{args.seed}-{units}")]
    elif args.unit:
        draws = [(pools["control"] + pools["datapath"], args.count, f"{args.seed}-{args.unit}")]
    else:
        draws = [(pools[kind], args.count // 2, f"{args.seed}-{kind}") for kind in ("control", "datapath")]
    for pool, count, seed in draws:
        for entry in shuf(pool, count, seed, args.build):
            path, number = entry.rsplit(":", 1)
            text = open(path).read().splitlines()[int(number) - 1]
            operator, new = mutate(text)
            unit = os.path.basename(path)[:-3]
            kind = "control" if unit in CONTROL else "datapath"
            rows.append({"id": f"M{next_id:02d}", "file": path, "line": number, "kind": kind,
                         "operator": operator, "old": text.strip(), "new": new.strip(),
                         "test": TESTS[unit], "result": "", "killed_by": "", "waiver": ""})
            next_id += 1
    write_table(rows)


def locate(row):
    """Line number of the row's old text: its own line, or the one line that holds it now."""
    lines = open(row["file"]).read().split("\n")
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index + 1, ""
    hits = [n + 1 for n, text in enumerate(lines) if text.strip() == row["old"]]
    if len(hits) == 1:
        return hits[0], f"moved from line {row['line']}"
    if not hits:
        return None, "line gone"
    return None, f"line {row['line']} changed and the text is on lines {hits}"


def test_log(build, test):
    """Simulation log written by make test-<test>."""
    match = re.fullmatch(r"top-(reduced-)?(.+)", test)
    if match:
        return os.path.join(build, "tb_reduced" if match.group(1) else "tb_full", "logs",
                            match.group(2) + ".log")
    return os.path.join(build, test, "sim.log")


def sim_text(build, test):
    """Simulation log of a test, or the logs of its parts in the order they ran; None if missing."""
    if test in PARTS:
        paths = sorted(glob.glob(os.path.join(build, PARTS[test], "sim.log")), key=os.path.getmtime)
    else:
        paths = [test_log(build, test)] if os.path.exists(test_log(build, test)) else []
    if not paths:
        return None
    return "".join(open(path, errors="replace").read() for path in paths)


def classify(log):
    """assertion, watchdog or mismatch from the first failure line of a simulation log."""
    for line in log.splitlines():
        if ASSERTION.search(line):
            return "assertion"
        if FAILURE.search(line):
            return "watchdog" if WATCHDOG.search(line) else "mismatch"
    return ""


def copy_tree(source, target):
    shutil.rmtree(target, ignore_errors=True)
    files = subprocess.run(["git", "-C", source, "ls-files"], capture_output=True, text=True,
                           check=True).stdout.split()
    for name in files:
        if os.path.isfile(os.path.join(source, name)):
            os.makedirs(os.path.join(target, os.path.dirname(name)), exist_ok=True)
            shutil.copy2(os.path.join(source, name), os.path.join(target, name))


def make_test(tree, build, test, timeout, log_path):
    """Runs make test-<test>: returns exit status (None on time-out), seconds and log text."""
    start = time.time()
    with open(log_path, "w") as log:
        process = subprocess.Popen(["make", "-C", tree, f"test-{test}", f"BUILD={build}", "JOBS=1"] + OPT,
                                   stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            status = None
    return status, time.time() - start, sim_text(build, test)


def file_list(tree, name):
    """Absolute paths of a Verilator file list and the defines it sets."""
    files, defines = [], []
    with open(os.path.join(tree, name)) as handle:
        words = handle.read().split()
    index = 0
    while index < len(words):
        word = words[index]
        if word == "-f":
            more, extra = file_list(tree, words[index + 1])
            files += more
            defines += extra
            index += 1
        elif word.startswith("+define+"):
            defines += word[len("+define+"):].split("+")
        else:
            files.append(os.path.join(tree, word))
        index += 1
    return files, defines


def run_logged(command, log_path, timeout, cwd=None):
    """Runs one command into a log: exit status, None on time-out."""
    with open(log_path, "a") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT, cwd=cwd,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            return None


def equiv_test(source, tree, build, row, timeout):
    """Simulation of dv/mutants/<test>.sv with the mutated module renamed beside the original."""
    start = time.time()
    work = os.path.join(build, row["test"])
    os.makedirs(work, exist_ok=True)
    module = os.path.basename(row["file"])[:-3]
    text = open(os.path.join(tree, row["file"])).read()
    renamed, count = re.subn(rf"\bmodule\s+{module}\b", f"module {module}_mutant", text)
    if count != 1:
        return None, time.time() - start, None
    with open(os.path.join(work, f"{module}_mutant.sv"), "w") as handle:
        handle.write(renamed)
    files, _ = file_list(source, "rtl/jmd_full.f")
    status = run_logged(["verilator", "--binary", "--timing", "--assert", "-Wall", "-Wno-fatal",
                         os.path.join(source, "rtl/lint_waivers.vlt"), "--x-assign", "unique",
                         "--x-initial", "unique", "--timescale", "1ns/1ps", "-j", "1"]
                        + sum([["-MAKEFLAGS", flag] for flag in OPT], [])
                        + files + [os.path.join(work, f"{module}_mutant.sv"),
                                   os.path.join(source, "dv/mutants", row["test"] + ".sv"),
                                   "--top-module", row["test"], "--Mdir", work, "-o", "sim"],
                        os.path.join(work, "build.log"), timeout)
    if status != 0:
        return status, time.time() - start, None
    sim = os.path.join(work, "sim.log")
    status = run_logged([os.path.join(work, "sim"), "+verilator+rand+reset+2", "+verilator+seed+1"],
                        sim, timeout - (time.time() - start))
    return status, time.time() - start, open(sim, errors="replace").read()


def netlist_test(source, tree, build, row, timeout):
    """Yosys netlists of every listed module, original and mutant, in both shipped builds.

    netlist-macro reads the design with JMD_ASAP7 defined, so that the RAM
    wrappers map their larger arrays onto macros.
    """
    start = time.time()
    kind, modules = row["test"].split(":", 1)
    macro = kind == "netlist-macro"
    work = os.path.join(build, kind)
    os.makedirs(work, exist_ok=True)
    log = []
    for build_name in ("full", "reduced"):
        for top in modules.split(","):
            texts = []
            for side, root in (("original", source), ("mutant", tree)):
                files, defines = file_list(root, f"rtl/jmd_{build_name}.f")
                options = ""
                # The macros are black boxes, as in synthesis, so a netlist names
                # every macro the wrappers pick
                if macro:
                    models, _ = file_list(root, "rtl/asap7/asap7_models.f")
                    files = models + files
                    defines = defines + ["JMD_ASAP7"]
                    options = " ".join(f"--blackboxed-module {os.path.basename(m)[:-3]}"
                                       for m in models)
                flags = " ".join(f"-D {d}" for d in defines)
                netlist = os.path.join(work, f"{top}_{build_name}_{side}.il")
                script = (f"read_slang {flags} {options} --top {top} {' '.join(files)}; "
                          f"hierarchy -top {top}; proc; opt_clean; write_rtlil {netlist}")
                status = run_logged(["yosys", "-q", "-p", script], os.path.join(work, "yosys.log"),
                                    timeout - (time.time() - start))
                if status != 0:
                    return status, time.time() - start, None
                # Source locations name the tree they were read from
                texts.append([l for l in open(netlist) if not l.lstrip().startswith("attribute \\src")])
            same = texts[0] == texts[1]
            note = ""
            if macro:
                cells = [l.split()[1].lstrip("\\") for l in texts[0]
                         if re.match(r"\s*cell \\fake(ram7|regfile)_", l)]
                # Without a macro the define did not reach the wrappers, and
                # the comparison would be of the flop arrays
                if not cells:
                    with open(os.path.join(work, "yosys.log"), "a") as handle:
                        handle.write(f"{top} {build_name}: no macro in the original netlist\n")
                    return 1, time.time() - start, None
                note = ", " + ", ".join(f"{cells.count(c)} {c}" for c in sorted(set(cells)))
            log.append(f"{'' if same else 'FAIL '}{top} {build_name}: "
                       f"{'same netlist' if same else 'netlist differs'} ({len(texts[0])} lines{note})")
    text = "\n".join(log) + "\n"
    with open(os.path.join(work, "sim.log"), "w") as handle:
        handle.write(text)
    return (1 if "FAIL" in text else 0), time.time() - start, text


def sby_test(source, tree, build, row, timeout):
    """SymbiYosys proof of dv/mutants/<name>.sv on the mutant tree, in both shipped builds."""
    start = time.time()
    name = row["test"].split(":", 1)[1]
    work = os.path.join(build, "sby")
    os.makedirs(work, exist_ok=True)
    log = []
    for build_name in ("full", "reduced"):
        files, defines = file_list(tree, f"rtl/jmd_{build_name}.f")
        files = [f for f in files if os.path.basename(f) != "jmd_top.sv"]
        flags = " ".join(f"-D {d}" for d in defines + ["SYNTHESIS"])
        # The cover task shows that the asserted cases do occur
        job = f"{name}_{build_name}"
        with open(os.path.join(work, job + ".sby"), "w") as handle:
            handle.write(f"[tasks]\nprove\ncover\n\n[options]\nprove: mode prove\nprove: depth 2\n"
                         f"cover: mode cover\ncover: depth 20\ntimeout {timeout}\n\n"
                         f"[engines]\nsmtbmc yices\n\n[script]\n"
                         f"read_slang {flags} --top {name} {' '.join(files)} "
                         f"{os.path.join(source, 'dv/mutants', name + '.sv')}\n"
                         f"prep -flatten -top {name}\n")
        status = run_logged(["sby", "-f", job + ".sby"], os.path.join(work, "sby.log"),
                            timeout - (time.time() - start), cwd=work)
        verdicts = {}
        for task in ("prove", "cover"):
            status_file = os.path.join(work, f"{job}_{task}", "status")
            verdicts[task] = open(status_file).read().split()[0] if os.path.exists(status_file) else ""
        if status is None or verdicts["cover"] != "PASS" or verdicts["prove"] not in ("PASS", "FAIL"):
            return status if status else 1, time.time() - start, None
        log.append(f"{name} {build_name}: proved" if verdicts["prove"] == "PASS"
                   else f"FAIL {name} {build_name}: assertion fails")
    text = "\n".join(log) + "\n"
    with open(os.path.join(work, "sim.log"), "w") as handle:
        handle.write(text)
    return (1 if "FAIL" in text else 0), time.time() - start, text


class Runner:
    def __init__(self, args, rows):
        self.args = args
        self.rows = rows
        self.root = os.path.join(args.build, "mutants")
        self.lock = threading.Condition()
        self.reference = {}  # test -> "pass" or the reason it cannot be used
        self.results = {}

    def run_reference(self, test):
        build = os.path.join(self.root, "reference")
        shutil.rmtree(os.path.dirname(test_log(build, test)), ignore_errors=True)
        if test in PARTS:
            for part in glob.glob(os.path.join(build, PARTS[test])):
                shutil.rmtree(part, ignore_errors=True)
        os.makedirs(build, exist_ok=True)
        status, seconds, text = make_test(os.getcwd(), build, test, self.args.timeout,
                                          os.path.join(build, f"{test}.log"))
        if status == 0 and text is not None:
            verdict = "pass"
        elif status is None:
            verdict = "reference run timed out"
        elif text is None:
            verdict = "reference build failed"
        else:
            verdict = "reference run fails without a mutant"
        print(f"reference test-{test}: {verdict} ({seconds:.0f} s)", flush=True)
        return verdict

    def run_mutant(self, row):
        work = os.path.join(self.root, row["id"])
        tree = os.path.join(work, "tree")
        build = os.path.join(work, "build")
        shutil.rmtree(work, ignore_errors=True)
        copy_tree(os.getcwd(), tree)
        path = os.path.join(tree, row["file"])
        lines = open(path).read().split("\n")
        index = row["at"] - 1
        lines[index] = lines[index].replace(row["old"], row["new"], 1)
        with open(path, "w") as handle:
            handle.write("\n".join(lines))
        if row["test"].startswith("equiv_"):
            return self.verdict(*equiv_test(os.getcwd(), tree, build, row, self.args.timeout))
        if row["test"].startswith("sby:"):
            result, how, seconds = self.verdict(*sby_test(os.getcwd(), tree, build, row,
                                                          self.args.timeout))
            return result, "proof" if how else how, seconds
        if row["test"].startswith(("netlist:", "netlist-macro:")):
            result, how, seconds = self.verdict(*netlist_test(os.getcwd(), tree, build, row,
                                                              self.args.timeout))
            return result, "netlist difference" if how else how, seconds

        # The runtime objects of the reference build are valid for every mutant of the test
        test_dir = os.path.dirname(test_log(build, row["test"]))
        if row["test"].startswith("top-"):
            test_dir = os.path.dirname(test_dir)
        reference_dir = test_dir.replace(build, os.path.join(self.root, "reference"), 1)
        model_dir = os.path.join(reference_dir, "model") if row["test"].startswith("top-") else reference_dir
        target_dir = os.path.join(test_dir, "model") if row["test"].startswith("top-") else test_dir
        pairs = [(model_dir, target_dir)]
        if row["test"] in PARTS:
            pairs = [(part, os.path.join(build, os.path.basename(part)))
                     for part in glob.glob(os.path.join(self.root, "reference", PARTS[row["test"]]))]
        for model_dir, target_dir in pairs:
            os.makedirs(target_dir, exist_ok=True)
            for pattern in RUNTIME:
                for name in glob.glob(os.path.join(model_dir, pattern)):
                    copy = shutil.copy2(name, target_dir)
                    # Verilator rewrites its makefile, which the runtime objects
                    # depend on, so they are dated past this run to be kept.
                    later = time.time() + self.args.timeout
                    os.utime(copy, (later, later))

        status, seconds, text = make_test(tree, build, row["test"], self.args.timeout,
                                          os.path.join(work, "make.log"))
        return self.verdict(status, seconds, text)

    @staticmethod
    def verdict(status, seconds, text):
        how = classify(text) if text is not None else ""
        if status is None:
            result = "wall-clock time-out"
        elif text is None:
            result = "build error"
        elif status == 0:
            result = "survived"
        elif how:
            result = "killed"
        else:
            result = "failed without a check"
        return result, how, seconds

    def task(self, row):
        test = row["test"]
        with self.lock:
            while test not in self.reference:
                self.lock.wait()
            verdict = self.reference[test]
        if verdict != "pass":
            return verdict, "", 0.0
        return self.run_mutant(row)

    def worker(self, queue):
        while True:
            with self.lock:
                if not queue:
                    return
                kind, item = queue.pop(0)
            if kind == "reference":
                verdict = self.run_reference(item)
                with self.lock:
                    self.reference[item] = verdict
                    self.lock.notify_all()
            else:
                try:
                    result, how, seconds = self.task(item)
                except Exception as error:  # reported as an unexpected result of the row
                    result, how, seconds = f"runner error: {error}", "", 0.0
                with self.lock:
                    self.results[item["id"]] = (result, how, seconds)
                print(f"{item['id']} {item['file']}:{item['at']} test-{item['test']}: {result}"
                      f"{' by ' + how if how else ''} ({seconds:.0f} s)", flush=True)

    def run(self):
        tests = []
        for row in self.rows:
            if row["test"].startswith(("equiv_", "netlist:", "netlist-macro:", "sby:")):
                self.reference[row["test"]] = "pass"
            elif row["test"] not in tests:
                tests.append(row["test"])
        # References first, then the mutants of the slowest tests
        weight = {r["test"]: sum(o["test"] == r["test"] for o in self.rows) for r in self.rows}
        queue = [("reference", t) for t in sorted(tests, key=lambda t: -weight[t])]
        queue += [("mutant", r) for r in sorted(self.rows, key=lambda r: -weight[r["test"]])]
        threads = [threading.Thread(target=self.worker, args=(queue,)) for _ in range(self.args.jobs)]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()


def run(args):
    start = time.time()
    rows = read_table()
    selected = [r for r in rows if not args.ids or r["id"] in args.ids]
    root = os.path.join(args.build, "mutants")
    os.makedirs(root, exist_ok=True)

    runnable = []
    outcome = {}
    for row in selected:
        at, note = locate(row)
        if at is None:
            outcome[row["id"]] = (note, "", 0.0)
            continue
        if note:
            print(f"{row['id']} {row['file']}: {note} to line {at}")
        row["at"] = at
        runnable.append(row)

    runner = Runner(args, runnable)
    runner.run()
    outcome.update(runner.results)

    # A waived row is expected to survive, every other row to be killed
    unexpected = []
    report = []
    for row in selected:
        result, how, seconds = outcome[row["id"]]
        expected = "survived" if row["waiver"] else "killed"
        if result != expected:
            unexpected.append(row["id"])
        shown = result
        if row["waiver"] and result == "survived":
            shown = "equivalent" if row["waiver"].startswith("equivalent:") else "waived"
        report.append([row["id"], row["file"], str(row.get("at", "")), row["test"], shown, how or "-",
                       f"{seconds:.0f}", row["waiver"]])

    with open(os.path.join(root, "results.tsv"), "w") as handle:
        handle.write("id\tfile\tline\ttest\tresult\tkilled_by\tseconds\twaiver\n")
        for line in report:
            handle.write("\t".join(line) + "\n")
    count = {status: sum(1 for line in report if line[4] == status)
             for status in ("killed", "equivalent", "waived")}
    print(f"{len(report)} rows: {count['killed']} killed, {count['equivalent']} equivalent, "
          f"{count['waived']} waived, {len(unexpected)} unexpected, "
          f"{time.time() - start:.0f} s with {args.jobs} jobs; results in {root}/results.tsv")
    waivers = [r["id"] for r in rows if r["waiver"] and not r["waiver"].startswith("equivalent:")]
    if len(waivers) > MAX_WAIVED:
        print(f"FAIL: {len(waivers)} rows waived ({' '.join(waivers)}), at most {MAX_WAIVED} may be")
        sys.exit(1)
    if unexpected:
        print(f"FAIL: unexpected result for {' '.join(unexpected)}")
        sys.exit(1)
    print("PASS")


def record(args):
    """Writes the results and line numbers of the last run into the table."""
    rows = read_table()
    with open(os.path.join(args.build, "mutants", "results.tsv")) as handle:
        results = {r["id"]: r for r in csv.DictReader(handle, delimiter="\t")}
    for row in rows:
        if row["id"] in results:
            result = results[row["id"]]
            if result["line"]:
                row["line"] = result["line"]
            row["result"] = result["result"]
            row["killed_by"] = "" if result["killed_by"] == "-" else result["killed_by"]
    write_table(rows)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    drawer = sub.add_parser("draw")
    drawer.add_argument("--count", type=int, default=30)
    drawer.add_argument("--seed", default="juvisy")
    drawer.add_argument("--build", default="build")
    drawer.add_argument("--unit", help="draw only from the files of this unit, for example jmd_egress")
    drawer.add_argument("--file", action="append",
                        help="draw only from this RTL file, for example rtl/jmd_csr.sv (repeatable)")
    runner = sub.add_parser("run")
    runner.add_argument("--build", default="build")
    runner.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    runner.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per test run")
    runner.add_argument("ids", nargs="*")
    recorder = sub.add_parser("record")
    recorder.add_argument("--build", default="build")
    args = parser.parse_args()
    args.build = os.path.abspath(args.build)
    {"draw": draw, "run": run, "record": record}[args.command](args)


if __name__ == "__main__":
    main()
