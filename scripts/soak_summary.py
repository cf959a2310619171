#!/usr/bin/env python3
"""Seed soak summary"""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

THROUGHPUT = re.compile(r"^throughput: (\d+) committed uops / (\d+) cycles")
TB_ERROR = re.compile(r"test failure: ")
ANY_ERROR = re.compile(r"\berror\b", re.IGNORECASE)


def read_list(path):
    lines = {}
    for text in path.read_text().splitlines():
        fields = text.split()
        if not fields or fields[0].startswith("#"):
            continue
        lines[fields[0]] = (" ".join(fields[1:-1]), int(fields[-1]))
    return lines


def first_error(log):
    # Take the testbench's own message first, then any other error line
    if not log.exists():
        return "no log"
    text = log.read_text(errors="replace").splitlines()
    for line in text:
        if TB_ERROR.search(line):
            return line.strip()
    for line in text:
        if ANY_ERROR.search(line) and "warning" not in line.lower():
            return line.strip()
    return "no error line in the log"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", type=Path, required=True, help="top-level test list")
    parser.add_argument("--templates", required=True, help="template line names, in table order")
    parser.add_argument("results", nargs="+", type=Path, help="TEMPLATE_seedN.result files")
    args = parser.parse_args()

    listed = read_list(args.list)
    listed_seeds = defaultdict(set)
    for plusargs, seed in listed.values():
        listed_seeds[plusargs].add(seed)

    rows = defaultdict(lambda: {"runs": 0, "new": 0, "passed": 0, "failed": 0, "uops": 0, "cycles": 0})
    failures = []
    unparsed = []

    # Collect each run
    for template in args.templates.split():
        if template not in listed:
            unparsed.append(f"{template}: not a line of {args.list}")
    for path in args.results:
        match = re.fullmatch(r"(.+)_seed(\d+)", path.stem)
        if not match or match.group(1) not in listed:
            unparsed.append(f"{path}: not a run of a template line")
            continue
        template, seed = match.group(1), int(match.group(2))
        row = rows[template]
        row["runs"] += 1
        if seed not in listed_seeds[listed[template][0]]:
            row["new"] += 1
        verdict = path.read_text().strip() if path.exists() else "FAIL no result"
        log = path.with_suffix(".log")
        if verdict == "PASS":
            row["passed"] += 1
            figures = None
            for line in log.read_text(errors="replace").splitlines():
                found = THROUGHPUT.match(line)
                if found:
                    figures = (int(found.group(1)), int(found.group(2)))
            if figures is None:
                unparsed.append(f"{log}: passed without a throughput line")
            else:
                row["uops"] += figures[0]
                row["cycles"] += figures[1]
        else:
            row["failed"] += 1
            failures.append((template, seed, listed[template][0], verdict, first_error(log)))

    # Table
    header = f"{'template':<24} {'plusargs':<34} {'runs':>5} {'new':>5} {'pass':>5} {'fail':>5} {'uops':>10} {'cycles':>11}"
    print(header)
    print("-" * len(header))
    total = defaultdict(int)
    for template in args.templates.split():
        if template not in rows:
            unparsed.append(f"{template}: no run of this template line was given")
            continue
        row = rows[template]
        print(f"{template:<24} {listed[template][0]:<34} {row['runs']:>5} {row['new']:>5} {row['passed']:>5} "
              f"{row['failed']:>5} {row['uops']:>10} {row['cycles']:>11}")
        for key, value in row.items():
            total[key] += value
    print("-" * len(header))
    print(f"{'total':<24} {'':<34} {total['runs']:>5} {total['new']:>5} {total['passed']:>5} "
          f"{total['failed']:>5} {total['uops']:>10} {total['cycles']:>11}")
    print("uops and cycles count passing runs only")

    # Failing runs and unreadable results
    for template, seed, plusargs, verdict, error in failures:
        print(f"FAIL {template} seed {seed} ({plusargs}): {verdict}: {error}")
    for message in unparsed:
        print(f"UNPARSED {message}")
    return 1 if failures or unparsed else 0


if __name__ == "__main__":
    sys.exit(main())
