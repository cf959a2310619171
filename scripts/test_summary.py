#!/usr/bin/env python3
"""Collect test verdicts, apply the known-issue list and print the summary line."""

import argparse
import sys
from pathlib import Path


def read_known_issues(path):
    issues = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 1)
        if len(fields) < 2:
            sys.exit(f"{path}:{number}: an issue needs a name and a reason")
        issues[fields[0]] = fields[1]
    return issues


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--known", type=Path, required=True, help="known-issue list")
    parser.add_argument("results", nargs="+", type=Path, help="NAME.result files, one per test that must run")
    args = parser.parse_args()

    known = read_known_issues(args.known)
    passed = failed = known_failed = 0
    names = set()
    for path in args.results:
        name = path.stem
        names.add(name)
        verdict = path.read_text().strip() if path.exists() else "FAIL no result"
        if verdict == "PASS":
            passed += 1
            note = "  (listed as a known issue; it passes now)" if name in known else ""
            print(f"PASS   {name}{note}")
        elif name in known:
            known_failed += 1
            print(f"KNOWN  {name}: {verdict[5:]}; known issue: {known[name]}")
        else:
            failed += 1
            print(f"FAIL   {name}: {verdict[5:]}")

    others = [name for name in known if name not in names]
    for name in others:
        print(f"ISSUE  {name}: {known[name]}")
    print(f"{known_failed} known issues failed as listed, {len(others)} other known issues")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
