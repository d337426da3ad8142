#!/usr/bin/env python3
"""Draw and run the one-line RTL mutants listed in dv/mutants/mutants.tsv."""

import argparse
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
FIELDS = ["id", "file", "line", "kind", "operator", "old", "new", "test", "waiver"]

# Units whose lines count as control logic; the rest is datapath
CONTROL = {
    "jmd_csr", "jmd_csr_axil", "jmd_ctx", "jmd_jobq", "jmd_jobq_ctx", "jmd_axi_rd",
    "jmd_sched", "jmd_sched_share", "jmd_ingress", "jmd_ingress_rx", "jmd_ingress_credit",
    "jmd_egress", "jmd_egress_pack", "jmd_egress_out", "jmd_page_pool", "jmd_chst_bank",
    "jmd_sqrd_ctrl", "jmd_sqrd_wb", "jmd_fifo", "jmd_rr_arb",
}

# The test that runs each unit
TESTS = {
    "jmd_csr": "csr", "jmd_csr_axil": "csr", "jmd_ctx": "ctx", "jmd_jobq": "axi",
    "jmd_jobq_ctx": "axi", "jmd_axi_rd": "axi", "jmd_sched": "sched",
    "jmd_sched_share": "sched", "jmd_ingress": "pool", "jmd_ingress_rx": "pool",
    "jmd_ingress_credit": "pool", "jmd_egress": "pool", "jmd_egress_pack": "pool",
    "jmd_egress_out": "pool", "jmd_page_pool": "pool", "jmd_chst": "chst",
    "jmd_chst_bank": "chst", "jmd_rot": "rot", "jmd_soft": "soft", "jmd_lvl": "lvl-full-s15",
    "jmd_bmrg": "bmrg-full-s15", "jmd_bitonic_merge": "bmrg-full-s15", "jmd_merge_cell": "bmrg-full-s15",
    "jmd_level": "lvl-full-s15", "jmd_fifo": "common", "jmd_rr_arb": "common", "jmd_cmul": "common",
    "jmd_ram_sp": "common", "jmd_ram_1r1w": "common", "jmd_sqrd": "sqrd-full", "jmd_sqrd_ctrl": "sqrd-full",
    "jmd_sqrd_dp": "sqrd-full", "jmd_sqrd_lane": "sqrd-full", "jmd_sqrd_scalar": "sqrd-full", "jmd_sqrd_tree": "sqrd-full",
    "jmd_sqrd_wb": "sqrd-full", "jmd_rsqrt": "sqrd-full",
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


def candidates(path):
    """Lines of logic in one RTL file, up to its assertion section."""
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if "`ifndef SYNTHESIS" in text:
                break
            if SKIP.search(text) or "assert" in text or "$" in text:
                continue
            if any(re.search(pattern, text) for _, pattern, _ in OPERATORS):
                rows.append((number, text.rstrip("\n")))
    return rows


def mutate(text):
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, text):
            return name, re.sub(pattern, replacement, text, count=1)
    return None, None


def shuf(lines, count, seed):
    # shuf reads its randomness from a file, so a hash chain of the seed makes the draw repeatable
    block = hashlib.sha256(seed.encode()).digest()
    with open("/tmp/jmd_mutant_seed", "wb") as handle:
        for _ in range(2048):
            block = hashlib.sha256(block).digest()
            handle.write(block)
    out = subprocess.run(["shuf", "-n", str(count), "--random-source=/tmp/jmd_mutant_seed"],
                         input="\n".join(lines), capture_output=True, text=True, check=True).stdout
    return out.splitlines()


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader((l for l in handle if not l.startswith("#")), delimiter="\t"))


def draw(args):
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    pools = {"control": [], "datapath": []}
    for name in sorted(os.listdir("rtl")) + [f"common/{n}" for n in sorted(os.listdir("rtl/common"))]:
        unit = os.path.basename(name)[:-3]
        if not name.endswith(".sv") or unit not in TESTS:
            continue
        kind = "control" if unit in CONTROL else "datapath"
        for number, _ in candidates(f"rtl/{name}"):
            if (f"rtl/{name}", str(number)) not in taken:
                pools[kind].append(f"rtl/{name}:{number}")
    next_id = len(rows) + 1
    for kind in ("control", "datapath"):
        for entry in shuf(pools[kind], args.count // 2, f"{args.seed}-{kind}"):
            path, number = entry.rsplit(":", 1)
            text = open(path).read().splitlines()[int(number) - 1]
            operator, new = mutate(text)
            unit = os.path.basename(path)[:-3]
            rows.append({"id": f"M{next_id:02d}", "file": path, "line": number, "kind": kind,
                         "operator": operator, "old": text.strip(), "new": new.strip(),
                         "test": TESTS[unit], "waiver": ""})
            next_id += 1
    with open(TABLE, "w", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is applied to a copy of the RTL, never to the product.\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def run(args):
    rows = [r for r in read_table() if not args.ids or r["id"] in args.ids]
    root = os.path.join(args.build, "mutants")
    survivors = []
    for row in rows:
        copy = os.path.join(root, row["id"])
        shutil.rmtree(copy, ignore_errors=True)
        files = subprocess.run(["git", "ls-files"], capture_output=True, text=True, check=True).stdout.split()
        for name in files:
            os.makedirs(os.path.join(copy, os.path.dirname(name)), exist_ok=True)
            shutil.copy2(name, os.path.join(copy, name))
        lines = open(os.path.join(copy, row["file"])).read().split("\n")
        index = int(row["line"]) - 1
        if index >= len(lines) or lines[index].strip() != row["old"]:
            print(f"{row['id']} line gone: {row['file']}:{row['line']}")
            survivors.append(row["id"])
            continue
        lines[index] = lines[index].replace(row["old"], row["new"])
        open(os.path.join(copy, row["file"]), "w").write("\n".join(lines))
        target = f"test-{row['test']}"
        try:
            result = subprocess.run(["make", "-C", copy, target, "BUILD=build"],
                                    capture_output=True, text=True, timeout=args.timeout)
        except subprocess.TimeoutExpired:
            print(f"{row['id']} {row['file']}:{row['line']} {target}: wall-clock timeout, not a kill")
            survivors.append(row["id"])
            continue
        log = result.stdout + result.stderr
        # A failing run counts as a kill only if the simulation itself ran and left its log
        ran = any(name == "sim.log" or os.path.basename(folder) == "logs"
                  for folder, _, names in os.walk(os.path.join(copy, "build")) for name in names)
        killed = result.returncode != 0 and ran
        status = "killed" if killed else ("build error" if result.returncode else "survived")
        print(f"{row['id']} {row['file']}:{row['line']} {target}: {status}")
        if not killed and not row["waiver"]:
            survivors.append(row["id"])
        if killed:
            shutil.rmtree(copy, ignore_errors=True)
    if survivors:
        print(f"not killed: {' '.join(survivors)}")
        sys.exit(1)
    print("PASS")


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    drawer = sub.add_parser("draw")
    drawer.add_argument("--count", type=int, default=30)
    drawer.add_argument("--seed", default="juvisy")
    runner = sub.add_parser("run")
    runner.add_argument("--build", default="build")
    runner.add_argument("--timeout", type=int, default=1800)
    runner.add_argument("ids", nargs="*")
    args = parser.parse_args()
    draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    main()
