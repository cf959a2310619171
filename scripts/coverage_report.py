#!/usr/bin/env python3
"""Merge Verilator coverage data and report the RTL's line, branch and cover-point figures."""

import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

from pinned_failures import failure_form, judge, read_failures, split_pins, unseen_pins

SIMULATION_ONLY_OPEN = re.compile(r"^\s*`ifndef\s+SYNTHESIS\b")
SYNTHESIS_ONLY_OPEN = re.compile(r"^\s*`ifdef\s+SYNTHESIS\b")
CONDITIONAL_OPEN = re.compile(r"^\s*`(ifdef|ifndef)\b")
CONDITIONAL_ELSE = re.compile(r"^\s*`(else|elsif)\b")
CONDITIONAL_END = re.compile(r"^\s*`endif\b")
COVERAGE_PRAGMA = re.compile(r"verilator\s+coverage_(off|on)")


class ReportError(Exception):
    pass


def read_file_list(path, seen=None):
    """Source files of a Verilator file list, following nested -f lines."""
    seen = seen if seen is not None else set()
    files = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        text = line.split("//")[0].strip()
        if not text or text.startswith("#"):
            continue
        if text.startswith("-f "):
            nested = text[3:].strip()
            if nested in seen:
                continue
            seen.add(nested)
            files += read_file_list(nested, seen)
        elif text.startswith("-") or text.startswith("+"):
            raise ReportError(f"{path}:{number}: option {text} in a file list is not understood")
        else:
            files.append(text)
    return files


def read_named_list(path, fields):
    """Lines of NAME and FIELDS-1 more fields, the last of which takes the rest of the line."""
    entries = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        parts = text.split(None, fields - 1)
        if len(parts) < fields:
            raise ReportError(f"{path}:{number}: needs {fields} fields")
        entries[parts[0]] = parts[1:] if fields > 2 else parts[1]
    return entries


def parse_point(line, source):
    """One line of coverage.dat: C '<key><value>...' count."""
    match = re.fullmatch(r"C '(.*)' (\d+)", line)
    if not match:
        raise ReportError(f"{source}: cannot parse line: {line[:120]!r}")
    fields = {}
    for item in match.group(1).split("\x01"):
        if not item:
            continue
        key, separator, value = item.partition("\x02")
        if not separator:
            raise ReportError(f"{source}: field without a value: {item!r}")
        fields[key] = value
    for key in ("f", "l", "page"):
        if key not in fields:
            raise ReportError(f"{source}: point without {key}: {line[:120]!r}")
    return fields, int(match.group(2))


def read_coverage(paths):
    """Sum the counts of every point over all runs."""
    points = defaultdict(int)
    info = {}
    for path in paths:
        text = Path(path).read_text(errors="strict")
        lines = text.splitlines()
        if not lines or not lines[0].startswith("# SystemC::Coverage"):
            raise ReportError(f"{path}: not a Verilator coverage file")
        for line in lines[1:]:
            if not line.strip():
                continue
            fields, count = parse_point(line, path)
            key = tuple(sorted(fields.items()))
            points[key] += count
            info[key] = fields
    return [(info[key], count) for key, count in points.items()]


def span_lines(fields):
    """Source lines that a line point stands for (the S field, else its own line)."""
    spans = fields.get("S")
    if not spans:
        return [int(fields["l"])]
    lines = []
    for part in spans.split(","):
        if "-" in part:
            first, last = part.split("-")
            lines += range(int(first), int(last) + 1)
        elif part:
            lines.append(int(part))
    return lines


class Exclusions:
    """Rules of the exclusion file: KIND | FILE GLOB | PATTERN | REASON."""

    def __init__(self, path, rtl_files):
        self.rules = []
        self.excluded = defaultdict(dict)
        for number, line in enumerate(Path(path).read_text().splitlines(), 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|")]
            if len(parts) != 4 or not all(parts):
                raise ReportError(f"{path}:{number}: needs KIND | FILE GLOB | PATTERN | REASON")
            kind, glob, pattern, reason = parts
            if kind not in ("region", "line"):
                raise ReportError(f"{path}:{number}: kind {kind} is neither region nor line")
            rule = {"number": number, "kind": kind, "glob": glob, "pattern": pattern,
                    "reason": reason, "lines": 0}
            self.rules.append(rule)
            for source in rtl_files:
                if fnmatch.fnmatch(source, glob):
                    self.apply(rule, source)
        for rule in self.rules:
            if rule["lines"] == 0:
                raise ReportError(f"{path}:{rule['number']}: rule matches no RTL line ({rule['pattern']})")

    def apply(self, rule, source):
        text = Path(source).read_text().splitlines()
        if rule["kind"] == "line":
            expression = re.compile(rule["pattern"])
            for number, line in enumerate(text, 1):
                if expression.search(line):
                    self.excluded[source][number] = rule
                    rule["lines"] += 1
            return
        function = re.fullmatch(r"function (\w+)", rule["pattern"])
        if function:
            # A function from its header to its endfunction
            header = re.compile(r"^\s*function\b.*\b" + function.group(1) + r"\s*\(")
            inside = False
            for number, line in enumerate(text, 1):
                if not inside and header.search(line):
                    inside = True
                if inside:
                    self.excluded[source][number] = rule
                    rule["lines"] += 1
                    if re.match(r"^\s*endfunction\b", line):
                        inside = False
            return
        if rule["pattern"] != "simulation only":
            raise ReportError(f"region rule {rule['number']}: the pattern is 'simulation only' or 'function NAME'")
        # Simulation-only code: `ifndef SYNTHESIS up to its `else or `endif, and the `else part of
        # an `ifdef SYNTHESIS
        stack = []
        for number, line in enumerate(text, 1):
            if CONDITIONAL_OPEN.match(line):
                stack.append("sim" if SIMULATION_ONLY_OPEN.match(line)
                             else "synth" if SYNTHESIS_ONLY_OPEN.match(line) else "other")
            elif CONDITIONAL_ELSE.match(line) and stack:
                stack[-1] = {"sim": "synth", "synth": "sim"}.get(stack[-1], stack[-1])
            elif CONDITIONAL_END.match(line) and stack:
                stack.pop()
            elif "sim" in stack:
                self.excluded[source][number] = rule
                rule["lines"] += 1

    def rule_of(self, source, line):
        return self.excluded.get(source, {}).get(line)


def check_pragmas(rtl_files):
    """Exclusions live in one file, so the RTL carries no coverage pragma."""
    found = []
    for source in rtl_files:
        for number, line in enumerate(Path(source).read_text().splitlines(), 1):
            if COVERAGE_PRAGMA.search(line):
                found.append(f"{source}:{number}")
    if found:
        raise ReportError("coverage pragmas in the RTL, move them to the exclusion file: " + ", ".join(found))


def read_times(paths, kind):
    """Start and end of each build or run in seconds since the epoch, then its CPU seconds."""
    times = {}
    for path in paths:
        path = Path(path)
        if not path.is_file():
            raise ReportError(f"no time file {path} for a {kind}")
        values = path.read_text().split()
        try:
            start, end = int(values[0]), int(values[1])
            cpu = sum(float(value) for value in values[2:])
        except (ValueError, IndexError):
            raise ReportError(f"{path}: cannot parse the times of the {kind}: {path.read_text()!r}")
        if len(values) < 4 or len(values) % 2 or end < start:
            raise ReportError(f"{path}: needs start, end and user and system seconds of the {kind}")
        times[path.name.split(".")[0]] = (start, end, cpu)
    return times


def print_times(label, times):
    if not times:
        print(f"  {label}: none")
        return
    durations = sorted(((end - start, name) for name, (start, end, _cpu) in times.items()), reverse=True)
    first = min(start for start, _end, _cpu in times.values())
    last = max(end for _start, end, _cpu in times.values())
    cpu = sum(cpu for _start, _end, cpu in times.values())
    longest = ", ".join(f"{name} {seconds} s" for seconds, name in durations[:3])
    print(f"  {len(times)} {label}: {sum(seconds for seconds, _name in durations)} s of wall time and "
          f"{cpu:.0f} s of CPU summed, {last - first} s from the first start to the last end")
    print(f"    longest: {longest}")


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl-list", required=True, help="file list of the RTL that the figures cover")
    parser.add_argument("--exclusions", required=True, help="exclusion file")
    parser.add_argument("--known", required=True, help="known-issue list")
    parser.add_argument("--tests", required=True, help="tests that Verilator skips or is known to fail")
    parser.add_argument("--failure-line", required=True,
                        help="the testbench's own failure line in a Verilator run (regular expression whose one "
                        "group is the message)")
    parser.add_argument("--cover-module", default="kh_cover_points", help="module of the test-plan cover points")
    parser.add_argument("--line-target", type=float, default=90.0)
    parser.add_argument("--branch-target", type=float, default=90.0)
    parser.add_argument("--results", nargs="*", default=[], help="NAME.result of every Verilator run, with its data in NAME.dat")
    parser.add_argument("--cover-logs", nargs="*", default=[], help="logs of the simulator's top-level runs")
    parser.add_argument("--top-tests", default="", help="names of the top-level tests")
    parser.add_argument("--test-list", default="dv/tests/top_tests.txt", help="top-level test list")
    parser.add_argument("--build-times", nargs="*", default=[], help="NAME.build.time of every build: "
                        "its start and end in seconds since the epoch, then its user and system CPU seconds")
    parser.add_argument("--missed", help="write every missed line and branch with its source text here")
    args = parser.parse_args()

    failures = []
    try:
        rtl_files = [source for source in read_file_list(args.rtl_list) if source.endswith(".sv")]
        check_pragmas(rtl_files)
        try:
            form = failure_form(args.failure_line)
        except ValueError as error:
            raise ReportError(str(error))
        exclusions = Exclusions(args.exclusions, rtl_files)
        known = {}
        for name, rest in read_named_list(args.known, 2).items():
            try:
                known[name] = split_pins(rest, f"{args.known}: {name}")
            except ValueError as error:
                raise ReportError(str(error))
        verilator_tests = {}
        for name, (kind, rest) in read_named_list(args.tests, 3).items():
            try:
                pins, reason = split_pins(rest, f"{args.tests}: {name}")
            except ValueError as error:
                raise ReportError(str(error))
            if kind not in ("skip", "fails"):
                raise ReportError(f"{args.tests}: {name} has kind {kind}, not skip or fails")
            if not reason.strip():
                raise ReportError(f"{args.tests}: {name} gives no reason")
            if kind == "fails" and not pins:
                raise ReportError(f"{args.tests}: {name} fails in Verilator but has no pin")
            if kind == "skip" and pins:
                raise ReportError(f"{args.tests}: {name} is skipped and cannot have a pin")
            verilator_tests[name] = (kind, pins, reason.strip())

        # Verdicts. A failing run counts as known only when it ended at the testbench's own verdict
        # and every error line matches a pin, of verilator_tests.txt or else of the known-issue list.
        runs_table = []
        data = []
        for result in args.results:
            name = Path(result).stem
            verdict = Path(result).read_text().strip() if Path(result).is_file() else "FAIL no result"
            listed = verilator_tests.get(name)
            if verdict == "PASS":
                note = "  (listed as failing in Verilator; it passes now)" if listed and listed[0] == "fails" else ""
                runs_table.append(("PASS", name, note))
            else:
                if listed and listed[0] == "fails":
                    pins, reason = listed[1], listed[2]
                elif name in known:
                    pins, reason = known[name][0], f"known issue of make test: {known[name][1]}"
                else:
                    pins, reason = None, ""
                problem = judge(verdict, read_failures(result), pins, form) if pins is not None else "not listed"
                if problem:
                    runs_table.append(("FAIL", name, f": {verdict}" + ("" if problem == "not listed" else
                                                                      f"; listed, but {problem}")))
                    continue
                unseen = "".join(f" (no failure line matched {pin})" for pin in unseen_pins(read_failures(result), pins, form))
                runs_table.append(("KNOWN", name, f": failed as pinned; {reason}{unseen}"))
            path = Path(result).with_suffix(".dat")
            if not path.is_file():
                raise ReportError(f"no coverage data from {path}")
            data.append(path)
        # A top-level run writes every point of kh_ifu, hit or not, so its data makes the full set
        # of lines and branches, and a unit that no run reaches counts as missed
        top_names = set(args.top_tests.split())
        if top_names and not any(path.stem in top_names for path in data):
            raise ReportError("no top-level run left coverage data, so the set of the RTL's points is unknown")
        points = read_coverage(data)
        builds = read_times(args.build_times, "build")
        runs = read_times([Path(result).with_suffix(".time") for result in args.results], "run")
    except (ReportError, OSError, UnicodeDecodeError) as error:
        print(f"coverage: {error}")
        return 1

    # Runs
    print("Runs")
    run_names = set()
    passed = 0
    for kind, name, text in runs_table:
        run_names.add(name)
        print(f"  {kind:6} {name}{text}")
        if kind == "PASS":
            passed += 1
        elif kind == "FAIL":
            failures.append(f"run {name} failed{text}")
    skipped = {name: entry[2] for name, entry in verilator_tests.items() if entry[0] == "skip"}
    top_tests = args.top_tests.split()
    for name in top_tests:
        if name not in run_names and name not in skipped and args.test_list not in skipped:
            failures.append(f"top-level test {name} did not run in Verilator and is not listed as skipped")
    for name, entry in verilator_tests.items():
        if entry[0] == "fails" and name not in run_names:
            failures.append(f"{args.tests} lists {name} as failing, but no such run is in this report")
        if entry[0] == "skip" and name not in (args.test_list, *top_tests) and not name.startswith("unit_"):
            failures.append(f"{args.tests} skips {name}, which is no test")
    skipped_count = 0
    for name, reason in sorted(skipped.items()):
        if name == args.test_list:
            names = [test for test in top_tests if test not in run_names]
            if len(names) != len(top_tests):
                failures.append(f"{name} is listed as skipped but some of its tests ran")
            print(f"  SKIP   every test of {name} ({len(names)} tests): {reason}")
            skipped_count += len(names)
            continue
        if name in run_names:
            failures.append(f"{name} is listed as skipped but ran")
        print(f"  SKIP   {name}: {reason}")
        skipped_count += 1
    print(f"  {passed} of {len(args.results)} runs passed, {skipped_count} tests not run in Verilator")

    # Lines and branches of the RTL, summed over instances and runs
    line_hits = defaultdict(dict)
    branch_hits = defaultdict(dict)
    excluded_points = defaultdict(int)
    covers = []
    rtl_set = set(rtl_files)
    for fields, count in points:
        source = fields["f"]
        page = fields["page"]
        if page.startswith("v_user/"):
            covers.append((fields, count))
            continue
        if source not in rtl_set:
            continue
        line = int(fields["l"])
        rule = exclusions.rule_of(source, line)
        if rule:
            excluded_points[rule["number"]] += 1
            continue
        if page.startswith("v_line/"):
            for spanned in span_lines(fields):
                if exclusions.rule_of(source, spanned):
                    continue
                line_hits[source][spanned] = line_hits[source].get(spanned, 0) + count
        elif page.startswith("v_branch/"):
            key = (line, fields.get("n", ""), fields.get("o", ""))
            branch_hits[source][key] = branch_hits[source].get(key, 0) + count
        else:
            failures.append(f"unknown coverage page {page} in {source}")

    print()
    print("Lines and branches of the RTL (rtl/kh_ifu.f), after exclusions")
    print(f"  {'File':46} {'Lines':>16} {'Branches':>16}")
    total = [0, 0, 0, 0]
    for source in rtl_files:
        lines = line_hits.get(source, {})
        branches = branch_hits.get(source, {})
        figures = (sum(1 for count in lines.values() if count), len(lines),
                   sum(1 for count in branches.values() if count), len(branches))
        for index in range(4):
            total[index] += figures[index]
        if figures[1] == 0 and figures[3] == 0:
            print(f"  {source:46} {'no points':>16} {'no points':>16}")
            continue
        print(f"  {source:46} {figures[0]:5}/{figures[1]:<5} {percent(figures[0], figures[1]):4.1f}%"
              f" {figures[2]:5}/{figures[3]:<5} {percent(figures[2], figures[3]):4.1f}%")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(f"  {'Sum':46} {total[0]:5}/{total[1]:<5} {line_percent:4.1f}%"
          f" {total[2]:5}/{total[3]:<5} {branch_percent:4.1f}%")
    if total[1] == 0 or total[3] == 0:
        failures.append("no line or branch point of the RTL was found")
    if line_percent < args.line_target:
        failures.append(f"line coverage {line_percent:.1f}% is below {args.line_target:.0f}%")
    if branch_percent < args.branch_target:
        failures.append(f"branch coverage {branch_percent:.1f}% is below {args.branch_target:.0f}%")

    if args.missed:
        with open(args.missed, "w") as missed:
            for source in rtl_files:
                text = Path(source).read_text().splitlines()
                for line in sorted(number for number, count in line_hits.get(source, {}).items() if not count):
                    missed.write(f"{source}:{line}: line: {text[line - 1].strip()}\n")
                for key in sorted(key for key, count in branch_hits.get(source, {}).items() if not count):
                    missed.write(f"{source}:{key[0]}: branch {key[2]}: {text[key[0] - 1].strip()}\n")
        print(f"  missed lines and branches: {args.missed}")

    print()
    print("Exclusions")
    for rule in exclusions.rules:
        print(f"  rule {rule['number']}: {rule['kind']} {rule['glob']} '{rule['pattern']}': "
              f"{rule['lines']} source lines, {excluded_points[rule['number']]} points; {rule['reason']}")

    # Test-plan cover points
    print()
    print("Test-plan cover points")
    plan = defaultdict(int)
    checker = defaultdict(int)
    for fields, count in covers:
        # Verilator's data folds the cover points of a generate loop into one name, so the
        # test-plan points are counted from the lines that every top-level run prints instead
        if fields["page"] == f"v_user/{args.cover_module}":
            continue
        module = fields["page"].split("/", 1)[1]
        checker[f"{module}.{fields.get('o', '')}"] += count
    # Every passing or known-failing run reaches the testbench's report, which prints the counts
    verilator_logs = []
    for result, (kind, name, _text) in zip(args.results, runs_table):
        if name in top_tests:
            verilator_logs.append((Path(result).with_suffix(".log"), kind != "FAIL"))
    logs_read = {"Verilator": 0, "simulator": 0}
    for kind, logs in (("Verilator", verilator_logs), ("simulator", [(log, True) for log in args.cover_logs])):
        for log, required in logs:
            path = Path(log)
            lines = []
            if path.is_file():
                lines = [line for line in path.read_text(errors="replace").splitlines()
                         if line.startswith("cover point: ")]
            if not lines:
                if required:
                    failures.append(f"no cover point line in {log}" if path.is_file() else f"no log {log}")
                continue
            logs_read[kind] += 1
            for line in lines:
                match = re.fullmatch(r"cover point: \S*\.u_cover_points\.(\S+) (\d+)", line.strip())
                if not match:
                    failures.append(f"{log}: cannot parse {line!r}")
                    continue
                plan[match.group(1)] += int(match.group(2))
    print(f"  counted in {logs_read['Verilator']} logs of top-level Verilator runs and "
          f"{logs_read['simulator']} logs of the simulator's top-level runs")
    if not plan:
        failures.append(f"no cover point of {args.cover_module} in the data")
    for name in sorted(plan):
        hits = plan[name]
        issue = known[f"cover:{name}"][1] if f"cover:{name}" in known else None
        if hits:
            note = "  (listed as a known issue; it is hit now)" if issue else ""
            print(f"  {hits:10}  {name}{note}")
        elif issue:
            print(f"  {hits:10}  {name}  KNOWN: {issue}")
        else:
            print(f"  {hits:10}  {name}  NEVER HIT")
            failures.append(f"cover point {name} was never hit")
    for name in known:
        if name.startswith("cover:") and name[len("cover:"):] not in plan:
            failures.append(f"known issue {name} names no cover point")

    print()
    print("Cover properties of the unit checkers (reported, not judged)")
    for name in sorted(checker):
        print(f"  {checker[name]:10}  {name}")

    print()
    print("Time")
    print_times("builds", builds)
    print_times("Verilator runs", runs)
    spans = list(builds.values()) + list(runs.values())
    if spans:
        first = min(start for start, _end, _cpu in spans)
        last = max(end for _start, end, _cpu in spans)
        print(f"  from the start of the first build to the end of the last run: {last - first} s")

    print()
    if failures:
        for failure in failures:
            print(f"coverage: FAIL {failure}")
        return 1
    print(f"coverage: PASS lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
          f"{len(plan)} cover points")
    return 0


if __name__ == "__main__":
    sys.exit(main())
