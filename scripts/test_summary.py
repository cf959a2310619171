#!/usr/bin/env python3
"""Collect test verdicts, apply the known-issue list and print the summary line."""

import argparse
import sys
from pathlib import Path

from pinned_failures import failure_form, judge, read_failures, split_pins, unseen_pins


def read_known_issues(path):
    issues = {}
    errors = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split(None, 1)
        where = f"{path}:{number}"
        try:
            pins, reason = split_pins(fields[1] if len(fields) > 1 else "", where)
        except ValueError as error:
            errors.append(str(error))
            continue
        if not reason.strip():
            errors.append(f"{where}: an issue needs a name and a reason")
            continue
        if fields[0] in issues:
            errors.append(f"{where}: {fields[0]} is listed twice")
        issues[fields[0]] = (pins, reason.strip())
    return issues, errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--known", type=Path, required=True, help="known-issue list")
    parser.add_argument("--tests", help="names of every test, so that each listed test is checked for a pin")
    parser.add_argument("--failure-line", required=True,
                        help="the testbench's own failure line (regular expression whose one group is the message)")
    parser.add_argument("results", nargs="+", type=Path, help="NAME.result files, one per test that must run")
    args = parser.parse_args()
    try:
        form = failure_form(args.failure_line)
    except ValueError as error:
        parser.error(str(error))

    known, list_errors = read_known_issues(args.known)
    if args.tests is not None:
        tests = set(args.tests.split())
        for name, (pins, _reason) in known.items():
            if name in tests and not pins:
                list_errors.append(f"{args.known}: {name} names a test but has no pin")
            if pins and name not in tests and not name.startswith("formal:"):
                list_errors.append(f"{args.known}: {name} has a pin but names no test")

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
            continue
        if name not in known:
            failed += 1
            print(f"FAIL   {name}: {verdict[5:]}")
            continue

        # A listed test fails as known only at its own verdict, with every error line pinned
        pins, reason = known[name]
        failures = read_failures(path)
        problem = judge(verdict, failures, pins, form)
        if problem:
            failed += 1
            print(f"FAIL   {name}: {verdict[5:]}; listed as a known issue, but {problem}")
            continue
        known_failed += 1
        print(f"KNOWN  {name}: {len(failures)} failure lines, each as pinned; known issue: {reason}")
        for pin in unseen_pins(failures, pins, form):
            print(f"         (no failure line matched {pin})")

    others = [name for name in known if name not in names]
    for name in others:
        print(f"ISSUE  {name}: {known[name][1]}")
    for error in list_errors:
        print(f"LIST   {error}")
    print(f"{known_failed} known issues failed as listed, {len(others)} other known issues")
    print(f"{passed} passed, {failed} failed" + (f", {len(list_errors)} errors in the known-issue list" if list_errors else ""))
    return 1 if failed or list_errors else 0


if __name__ == "__main__":
    sys.exit(main())
