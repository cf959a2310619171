#!/usr/bin/env python3
"""Mutant equivalence proofs"""

import argparse
import csv
import hashlib
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent

# Files that a proof reads besides the row itself: the design's file list and every file it names,
# the macro ports, the unit constraints and the proof script. The checkers and the testbench are not
# read, so a change there keeps the proofs.
DESIGN_LIST = "rtl/kh_ifu.f"
PROOF_INPUTS = (DESIGN_LIST, "syn/fakeram_ports.sv", "syn/kh_unit.sdc", "tools/equiv_mutant.sh")

# Columns of the mutant table
COLUMNS = ["id", "file", "line", "old", "new", "unit", "kind", "operator", "test"]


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


def read_table(path):
    """Rows of the mutant table in order, or none when there is no table."""
    if not path.exists():
        return []
    lines = [line for line in path.read_text().splitlines() if not line.startswith("#")]
    rows = list(csv.DictReader(lines))
    for row in rows:
        if list(row.keys()) != COLUMNS or None in row.values():
            sys.exit(f"{path}: a row does not have the columns {','.join(COLUMNS)}")
    return rows


def read_listed(path):
    rows = []
    for line in path.read_text().splitlines():
        text = line.strip()
        if text and not text.startswith("#"):
            rows.append(text.split()[0])
    if not rows:
        sys.exit(f"equiv: {path} lists no row")
    return rows


def module_of(path):
    for line in path.read_text().splitlines():
        if line.startswith("module "):
            return line.split()[1].rstrip("(#;")
    sys.exit(f"equiv: no module in {path}")


def apply_row(row, tree):
    """Apply the row to the copy of rtl/ in tree, following its text if the line moved.

    Returns the changed line's number, or None and the reason the row cannot be applied.
    """
    path = tree / row["file"]
    if not path.exists():
        return None, "line gone (file missing)"
    lines = path.read_text().split("\n")
    index = int(row["line"]) - 1
    if not (0 <= index < len(lines) and lines[index] == row["old"]):
        matches = [number for number, line in enumerate(lines) if line == row["old"]]
        if len(matches) != 1:
            return None, "line gone"
        index = matches[0]
    lines[index] = row["new"]
    path.write_text("\n".join(lines))
    return index + 1, None


def prove(row, out):
    """Run one proof; returns the verdict line, the netlist size and the wall time."""
    work = (out / f"m{row['id']}").resolve()
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    tree = work / "tree"
    shutil.copytree(ROOT / "rtl", tree / "rtl")
    line, problem = apply_row(row, tree)
    if problem:
        return f"UNDECIDED {problem}", "", 0.0
    top = module_of(ROOT / row["file"])
    print(f"equiv: row {row['id']}, {row['file']}:{line}, module {top}", flush=True)

    # The make target holds the proof's command lines; its own status is not the verdict
    start = time.monotonic()
    proof = work / "proof"
    with (work / "proof.log").open("w") as log:
        subprocess.run(["make", "-s", "-C", str(ROOT), "mutant-proof", f"MODULE={top}", f"TREE={tree}",
                        f"DIR={proof}"], stdout=log, stderr=subprocess.STDOUT)
    seconds = time.monotonic() - start
    result = proof / "equivalence.result"
    verdict = result.read_text().strip() if result.exists() else "UNDECIDED no result"
    size_file = proof / "netlist_size.txt"
    size = size_file.read_text().strip() if size_file.exists() else ""
    return verdict, size, seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("rows", nargs="*", help="rows that must be proved equivalent")
    parser.add_argument("--listed", type=Path, help="also every row of this list of proved rows")
    parser.add_argument("--different", nargs="*", default=[], help="killed rows that must be found different")
    parser.add_argument("--table", type=Path, default=ROOT / "dv" / "mutants" / "table.csv")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "equiv")
    args = parser.parse_args()

    table = {row["id"]: row for row in read_table(args.table)}
    expected = {row: "EQUIVALENT" for row in args.rows}
    if args.listed:
        expected.update({row: "EQUIVALENT" for row in read_listed(args.listed)})
    for row in args.different:
        if row in expected:
            sys.exit(f"equiv: row {row} cannot be both equivalent and different")
        expected[row] = "DIFFERENT"
    if not expected:
        sys.exit("equiv: no rows given")
    missing = [row for row in expected if row not in table]
    if missing:
        sys.exit(f"equiv: no row {', '.join(missing)} in {args.table}")

    # Prove each row in turn
    results = []
    for row_id, wanted in expected.items():
        verdict, size, seconds = prove(table[row_id], args.out)
        good = verdict == wanted
        print(f"equiv: row {row_id} {verdict}, expected {wanted}, {seconds:.0f} s"
              f"{', ' + size if size else ''}{'' if good else ' MISMATCH'}", flush=True)
        if good and wanted == "EQUIVALENT":
            print(f"equiv: row {row_id} inputs={input_digest(table[row_id])}", flush=True)
        results.append((row_id, wanted, verdict, size, seconds, good))

    # Summary
    print()
    print(f"{'row':>4}  {'expected':<11} {'result':<40} {'wall s':>6}  netlist")
    for row_id, wanted, verdict, size, seconds, good in results:
        print(f"{row_id:>4}  {wanted:<11} {verdict:<40} {seconds:6.0f}  {size or 'size not reported'}")
    failures = [row_id for row_id, *_, good in results if not good]
    if failures:
        print(f"equiv: {len(failures)} of {len(results)} rows not as expected: {' '.join(failures)}")
        return 1
    print(f"equiv: all {len(results)} rows as expected")
    return 0


if __name__ == "__main__":
    sys.exit(main())
