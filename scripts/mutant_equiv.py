#!/usr/bin/env python3
"""Prove a mutant row equivalent to the design with Yosys and ABC.

The row is applied to a copy of rtl/ as scripts/mutants.py applies it. Yosys reads the module of the
row's file from both trees with kh_ram_1rw as a black box, turns every RAM instance into ports
(expose -evert, so both sides see the same read data and their RAM inputs are compared), converts
the asynchronous resets to synchronous logic with rst_n a free input, and writes a miter as AIGER
with every flop starting at zero. ABC's dprove (sequential sweeping and induction) then proves
that the miter output never rises; anything short of that is reported as not proved.
"""

import argparse
import csv
import hashlib
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

SIDE = """read_slang syn/fakeram_ports.sv -f rtl/kh_ifu.f --top {top} --blackboxed-module kh_ram_1rw
hierarchy -top {top}
proc
flatten
expose -evert t:kh_ram_1rw*
hierarchy -top {top}
async2sync
opt_clean
rename {top} {side}
write_rtlil {out}
"""

MITER = """read_rtlil {gold}
read_rtlil {gate}
miter -equiv -flatten gold gate miter
hierarchy -top miter
opt -fast
techmap
opt -fast
dffunmap
setundef -undriven -zero
setundef -init -zero
aigmap
write_aiger -zinit {aig}
"""


# Files that a proof reads besides the row itself: the design's file list, every file it names and
# the macro ports. The checkers and the testbench are not read, so a change there keeps the proofs.
DESIGN_LIST = "rtl/kh_ifu.f"
PROOF_INPUTS = (DESIGN_LIST, "syn/fakeram_ports.sv")


def proof_files(root=ROOT):
    files = [root / name for name in PROOF_INPUTS]
    for line in (root / DESIGN_LIST).read_text().splitlines():
        entry = line.split("//")[0].strip()
        if not entry:
            continue
        if entry.startswith(("-", "+")):
            sys.exit(f"equiv: {DESIGN_LIST} holds an option ({entry}) that the input digest cannot follow")
        files.append(root / entry)
    return files


def input_digest(row, root=ROOT):
    """SHA-256 of the row's fields and of every file a proof of it reads."""
    digest = hashlib.sha256()
    for field in ("file", "line", "old", "new"):
        digest.update(f"{field}={row[field]}\n".encode())
    for path in proof_files(root):
        if not path.is_file():
            sys.exit(f"equiv: proof input {path.relative_to(root)} is missing")
        digest.update(f"{path.relative_to(root)}\n".encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()


def read_row(table, row_id):
    lines = [line for line in table.read_text().splitlines() if not line.startswith("#")]
    for row in csv.DictReader(lines):
        if row["id"] == row_id:
            return row
    sys.exit(f"equiv: no row {row_id} in {table}")


def module_of(path):
    for line in path.read_text().splitlines():
        if line.startswith("module "):
            return line.split()[1].rstrip("(#;")
    sys.exit(f"equiv: no module in {path}")


def run(command, log, cwd=None):
    print(f"equiv: {' '.join(command)}")
    with log.open("w") as handle:
        status = subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT).returncode
    if status != 0:
        sys.exit(f"equiv: exit status {status}, see {log}")


def main():
    parser = argparse.ArgumentParser(description=__doc__, formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("row")
    parser.add_argument("--table", type=Path, default=ROOT / "dv" / "mutants" / "table.csv")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "equiv")
    args = parser.parse_args()
    row = read_row(args.table, args.row)
    inputs = input_digest(row)
    out = (args.out / f"m{args.row}").resolve()
    if out.exists():
        shutil.rmtree(out)
    out.mkdir(parents=True)

    # Gate tree: a copy of rtl/ with the row applied
    gate_tree = out / "gate"
    shutil.copytree(ROOT / "rtl", gate_tree / "rtl")
    (gate_tree / "syn").symlink_to(ROOT / "syn")
    path = gate_tree / row["file"]
    lines = path.read_text().split("\n")
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and lines[index] == row["old"]):
        matches = [number for number, line in enumerate(lines) if line == row["old"]]
        if len(matches) != 1:
            sys.exit(f"equiv: the line of row {args.row} is gone")
        index = matches[0]
    lines[index] = row["new"]
    path.write_text("\n".join(lines))
    top = module_of(ROOT / row["file"])
    print(f"equiv: row {args.row}, {row['file']}:{index + 1}, module {top}")

    # Elaborate both sides, then build and write the miter
    start = time.monotonic()
    for side, tree in (("gold", ROOT), ("gate", gate_tree)):
        script = out / f"{side}.ys"
        script.write_text(SIDE.format(top=top, side=side, out=out / f"{side}.il"))
        run(["yosys", "-q", "-s", str(script)], out / f"{side}.log", cwd=tree)
    script = out / "miter.ys"
    script.write_text(MITER.format(gold=out / "gold.il", gate=out / "gate.il", aig=out / "miter.aig"))
    run(["yosys", "-q", "-s", str(script)], out / "miter.log")

    # Prove the miter with ABC
    log = out / "dprove.log"
    run(["yosys-abc", "-c", f"read_aiger {out / 'miter.aig'}; print_stats; dprove"], log)
    seconds = time.monotonic() - start
    text = log.read_text()
    print(text.strip())
    if "Networks are equivalent" in text:
        print(f"equiv: row {args.row} proved equivalent in {seconds:.1f} s")
        print(f"equiv: row {args.row} inputs {inputs}")
        return 0
    print(f"equiv: row {args.row} not proved ({seconds:.1f} s), see {log}")
    return 1


if __name__ == "__main__":
    sys.exit(main())
