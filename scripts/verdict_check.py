#!/usr/bin/env python3
"""Verdict check of run_test.sh, test_summary.py and coverage_report.py on planted runs"""

import argparse
import subprocess
import sys
import tempfile
from dataclasses import dataclass
from pathlib import Path

SCRIPTS = Path(__file__).resolve().parent
TEST = "planted_loop"
STEADY = "planted_steady"
GONE = "planted_gone"
MARKER = "test failure: "
COVER_LINE = "cover point: tb.u_cover_points.planted_point 1"
TIME_LIMIT = 20
HANG_LIMIT = 1

PINNED = "requirement not met: cache share 35.7% over passes 20 to 50, at least 85% required"
SECOND = "requirement not met: 3 allocations of the thrashed set followed"
COUNTED = "requirement not met: 64 of 1194 ways followed"
OTHER = "reference model: uop 12 at 00800c0140 has next PC 00800c0150, expected 00800c0144"

PIN = f'pin="{PINNED}"'
REASON = "planted reason"


@dataclass
class Case:
    title: str
    expected: str
    log: tuple = ()
    test_failed: bool = True
    after: tuple = ()
    ending: str = "exit"
    known: str = f"{TEST} {PIN} {REASON}"
    verilator: str = ""
    paths: tuple = ("test", "coverage")
    refusal: str = ""
    gap: str = ""


# Expected verdicts: KNOWN and PASS leave the target passing, FAIL fails it on the test's run and
# REFUSED fails it on the lists
CASES = [
    Case("pinned message at the test's own TEST FAILED", "KNOWN", (("error", PINNED),)),
    Case("pin-re matching a counted message whole", "KNOWN", (("error", COUNTED),),
         known=f'{TEST} pin-re="requirement not met: \\d+ of \\d+ ways followed" {REASON}'),
    Case("two messages, each matched by one of two pins", "KNOWN", (("error", PINNED), ("error", SECOND)),
         known=f'{TEST} {PIN} pin="{SECOND}" {REASON}'),
    Case("another message than the pinned one", "FAIL", (("error", OTHER),)),
    Case("pinned message and an unpinned one", "FAIL", (("error", PINNED), ("error", OTHER))),
    Case("pinned message and a bound checker's failed assertion", "FAIL", (("error", PINNED), ("assertion", ""))),
    Case("pinned message, then a $fatal that ends the run", "FAIL", (("error", PINNED), ("fatal", "gave up")),
         test_failed=False, ending="fatal"),
    Case("pinned message, then the run stops without TEST FAILED", "FAIL", (("error", PINNED),),
         test_failed=False),
    Case("pinned message and TEST FAILED, then a crash by a signal", "FAIL", (("error", PINNED),),
         ending="signal"),
    Case("pinned message and TEST FAILED, then a simulator run-time error", "FAIL", (("error", PINNED),),
         after=(("runtime", ""),)),
    Case("simulator run-time error in a run that prints TEST PASSED", "FAIL", (("runtime", ""),),
         test_failed=False),
    Case("pinned message and the same text after the marker in a checker's error", "FAIL",
         (("error", PINNED), ("checker", PINNED))),
    Case("pinned message, then no end within the time limit", "FAIL", (("error", PINNED),),
         test_failed=False, ending="hang"),
    Case("pinned message and TEST FAILED, then no end within the time limit", "FAIL", (("error", PINNED),),
         ending="hang"),
    Case("TEST FAILED without an error line", "FAIL"),
    Case("pin-re matching only the start of the message", "FAIL", (("error", PINNED),),
         known=f'{TEST} pin-re="requirement not met: cache share" {REASON}'),
    Case("pin-re matching only the middle of the message", "FAIL", (("error", PINNED),),
         known=f'{TEST} pin-re="cache share [0-9]+\\.[0-9]%" {REASON}'),
    Case("pin-re with choices of literal numbers", "KNOWN", (("error", COUNTED),),
         known=f'{TEST} pin-re="requirement not met: (4|64) of (174|1194) ways followed" {REASON}'),
    Case("pin-re of any text and another message", "FAIL", (("error", OTHER),),
         known=f'{TEST} pin-re=".*" {REASON}', paths=("test",)),
    Case("pin equal to the start of the message", "FAIL", (("error", PINNED),),
         known=f'{TEST} pin="requirement not met: cache share 35.7%" {REASON}'),
    Case("message pinned for another test", "FAIL", (("error", PINNED),),
         known=f"{STEADY} {PIN} {REASON}"),
    Case("listed without a pin and failing", "FAIL", (("error", PINNED),), known=f"{TEST} {REASON}"),
    Case("not listed and failing", "FAIL", (("error", PINNED),), known=""),
    Case("not listed and passing", "PASS", test_failed=False, known=""),
    Case("listed with a pin and passing", "PASS", test_failed=False),

    # Lists of make test
    Case("listed without a pin and passing", "REFUSED", test_failed=False, known=f"{TEST} {REASON}",
         paths=("test",), refusal=f"{TEST} names a test but has no pin"),
    Case("pin on a name that is no test", "REFUSED", test_failed=False, known=f"{GONE} {PIN} {REASON}",
         paths=("test",), refusal=f"{GONE} has a pin but names no test"),
    Case("pin on a name that is no test beside a pinned failure", "REFUSED", (("error", PINNED),),
         known=f"{TEST} {PIN} {REASON}\n{GONE} {PIN} {REASON}", paths=("test",),
         refusal=f"{GONE} has a pin but names no test"),

    # Pins that could match more than the known message
    Case("pin-re of any text", "REFUSED", test_failed=False, known=f'{TEST} pin-re=".*" {REASON}',
         refusal="pin-re refused at '.*'"),
    Case("pin-re with a choice of text", "REFUSED", test_failed=False,
         known=f'{TEST} pin-re="requirement not met: (64|all) of 1194 ways followed" {REASON}',
         refusal="pin-re refused at '(64|all)"),

    # Verilator's own list of failing tests
    Case("fails line: pinned message", "KNOWN", (("error", PINNED),), known="",
         verilator=f"{TEST} fails {PIN} {REASON}", paths=("coverage",)),
    Case("fails line: another message", "FAIL", (("error", OTHER),), known="",
         verilator=f"{TEST} fails {PIN} {REASON}", paths=("coverage",)),
    Case("fails line: pinned message and a failed assertion", "FAIL", (("error", PINNED), ("assertion", "")),
         known="", verilator=f"{TEST} fails {PIN} {REASON}", paths=("coverage",)),
    Case("fails line: pinned message without TEST FAILED", "FAIL", (("error", PINNED),), test_failed=False,
         known="", verilator=f"{TEST} fails {PIN} {REASON}", paths=("coverage",)),
    Case("fails line: pin-re matching only part of the message", "FAIL", (("error", PINNED),), known="",
         verilator=f'{TEST} fails pin-re="requirement not met" {REASON}', paths=("coverage",)),
    Case("fails line: message pinned only in the known-issue list", "FAIL", (("error", PINNED),),
         verilator=f'{TEST} fails pin="{OTHER}" {REASON}', paths=("coverage",)),
    Case("fails line without a pin", "REFUSED", (("error", PINNED),), known="",
         verilator=f"{TEST} fails {REASON}", paths=("coverage",), refusal="fails in Verilator but has no pin"),
    Case("fails line on a name that is no test", "REFUSED", test_failed=False, known="",
         verilator=f"{GONE} fails {PIN} {REASON}", paths=("coverage",),
         refusal=f"lists {GONE} as failing, but no such run is in this report"),
]


def read_samples(path):
    samples = {}
    for line in Path(path).read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        kind, separator, text = line.partition(": ")
        if not separator:
            raise SystemExit(f"verdict-check: {path}: cannot parse {line!r}")
        samples[kind] = text
    for kind in ("error", "assertion", "fatal", "checker", "runtime"):
        if kind not in samples:
            raise SystemExit(f"verdict-check: {path} has no {kind} line")
    return samples


class Simulator:
    """How one simulator reports errors, and how its runs end"""

    def __init__(self, label, errors, fail_status, samples, failure_line):
        self.label = label
        self.errors = errors
        self.failure_line = failure_line
        self.fail_status = int(fail_status)
        self.samples = read_samples(samples)

    def line(self, kind, message):
        text = self.samples[kind]
        return text.replace("MESSAGE", MARKER + message if kind in ("error", "checker") else message)

    # Plant the log and a command that prints it and ends as the case says
    def plant(self, folder, name, case):
        lines = [self.line(kind, message) for kind, message in case.log]
        lines.append(COVER_LINE)
        lines.append("TEST FAILED" if case.test_failed else "TEST PASSED")
        lines += [self.line(kind, message) for kind, message in case.after]
        if case.ending == "fatal":
            lines = [line for line in lines if not line.startswith("TEST ")]
        (folder / f"{name}.out").write_text("\n".join(lines) + "\n")
        status = self.fail_status if case.log or case.after else 0
        ending = {"exit": f"exit {status}", "fatal": "exit 1", "signal": "kill -SEGV $$",
                  "hang": "exec sleep 30"}[case.ending]
        script = folder / f"{name}.sh"
        script.write_text(f"ulimit -c 0\ncat '{folder / name}.out'\n{ending}\n")
        return ["sh", str(script)], HANG_LIMIT if case.ending == "hang" else TIME_LIMIT

    def run(self, folder, results, name, case):
        command, limit = self.plant(folder, name, case)
        subprocess.run([str(SCRIPTS / "run_test.sh"), "--errors", self.errors, "--fail-status",
                        str(self.fail_status), name, str(results), str(limit), *command],
                       check=True, capture_output=True, text=True)


def verdict_of(output, status, name):
    """KNOWN, PASS, FAIL or REFUSED from a script's output and exit status"""
    words = [line.split()[0] for line in output.splitlines()
             if len(line.split()) > 1 and line.split()[1].rstrip(":") == name]
    word = words[0] if words else ""
    if status == 0:
        return word if word in ("KNOWN", "PASS") else f"exit 0 without a verdict ({word or 'no line'})"
    return "FAIL" if word == "FAIL" else "REFUSED"


def summary_verdict(simulator, work, case):
    results = work / "results"
    results.mkdir()
    simulator.run(work, results, TEST, case)
    known = work / "known_issues.txt"
    known.write_text("# Planted list\n" + case.known + "\n")
    done = subprocess.run([sys.executable, str(SCRIPTS / "test_summary.py"), "--known", str(known),
                           "--tests", f"{TEST} {STEADY}", "--failure-line", simulator.failure_line,
                           str(results / f"{TEST}.result")],
                          capture_output=True, text=True)
    if done.stderr.strip():
        return f"crashed: {done.stderr.strip().splitlines()[-1]}", done.stdout + done.stderr
    return verdict_of(done.stdout, done.returncode, TEST), done.stdout


def write_data(path):
    """Coverage data of one line and one branch of the planted RTL, both hit"""
    def point(fields, count):
        text = "".join(f"\x01{key}\x02{value}" for key, value in fields)
        return f"C '{text}' {count}\n"
    path.write_text("# SystemC::Coverage-3\n"
                    + point((("f", "rtl/planted.sv"), ("l", "3"), ("n", "0"), ("page", "v_line/planted"),
                             ("o", "block"), ("S", "3")), 5)
                    + point((("f", "rtl/planted.sv"), ("l", "3"), ("n", "1"), ("page", "v_branch/planted"),
                             ("o", "if")), 2))


def coverage_verdict(simulator, work, case):
    runs = work / "runs"
    (work / "rtl").mkdir()
    runs.mkdir()
    (work / "rtl/planted.sv").write_text("module planted;\n  logic x;\n  always_comb x = 1'b1;\nendmodule\n")
    (work / "rtl.f").write_text("rtl/planted.sv\n")
    (work / "exclusions.txt").write_text("line | rtl/planted.sv | ^endmodule | planted rule\n")
    (work / "known_issues.txt").write_text("# Planted list\n" + case.known + "\n")
    (work / "verilator_tests.txt").write_text("# Planted list\n" + case.verilator + "\n")
    (work / "tests.txt").write_text(f"{TEST} +test=planted 1\n{STEADY} +test=planted 1\n")
    (work / "top.build.time").write_text("100 160 50.0 3.0\n")
    simulator.run(work, runs, TEST, case)
    simulator.run(work, runs, STEADY, Case("steady", "PASS", test_failed=False))
    for name in (TEST, STEADY):
        write_data(runs / f"{name}.dat")
        (runs / f"{name}.time").write_text("170 180 9.0 1.0\n")
    done = subprocess.run([sys.executable, str(SCRIPTS / "coverage_report.py"), "--rtl-list", "rtl.f",
                           "--exclusions", "exclusions.txt", "--known", "known_issues.txt",
                           "--tests", "verilator_tests.txt", "--failure-line", simulator.failure_line,
                           "--top-tests", f"{TEST} {STEADY}",
                           "--test-list", "tests.txt", "--build-times", "top.build.time",
                           "--results", f"runs/{TEST}.result", f"runs/{STEADY}.result"],
                          cwd=work, capture_output=True, text=True)
    if done.stderr.strip():
        return f"crashed: {done.stderr.strip().splitlines()[-1]}", done.stdout + done.stderr
    if done.returncode == 0 and "coverage: PASS" not in done.stdout:
        return "exit 0 without coverage: PASS", done.stdout
    return verdict_of(done.stdout, done.returncode, TEST), done.stdout


def listed_issues(path):
    names = set()
    for line in Path(path).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            names.add(line.split()[0])
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--known", required=True, help="the project's known-issue list, which names each open gap")
    parser.add_argument("--sim-errors", required=True, help="error line of the simulator of make test (ERE)")
    parser.add_argument("--sim-fail-status", required=True, help="its exit status after an error")
    parser.add_argument("--sim-samples", required=True, help="its error lines, one of each kind")
    parser.add_argument("--sim-failure-line", required=True, help="its form of the testbench's own failure line")
    parser.add_argument("--cov-errors", required=True, help="error line of the Verilator runs of make coverage")
    parser.add_argument("--cov-fail-status", required=True, help="their exit status after an error")
    parser.add_argument("--cov-samples", required=True, help="their error lines, one of each kind")
    parser.add_argument("--cov-failure-line", required=True, help="their form of the testbench's own failure line")
    parser.add_argument("--keep", help="keep the planted runs in this folder")
    args = parser.parse_args()

    simulators = {"test": Simulator("make test", args.sim_errors, args.sim_fail_status, args.sim_samples,
                                    args.sim_failure_line),
                  "coverage": Simulator("make coverage", args.cov_errors, args.cov_fail_status, args.cov_samples,
                                        args.cov_failure_line)}
    judges = {"test": summary_verdict, "coverage": coverage_verdict}
    listed = listed_issues(args.known)
    failures = []
    gaps = 0
    checked = 0
    with tempfile.TemporaryDirectory(prefix="verdict_check_") as scratch:
        root = Path(args.keep) if args.keep else Path(scratch)
        root.mkdir(parents=True, exist_ok=True)
        for number, case in enumerate(CASES, 1):
            for path in case.paths:
                work = root / f"{path}_{number:02}"
                if work.exists():
                    subprocess.run(["rm", "-rf", str(work)], check=True)
                work.mkdir()
                try:
                    seen, output = judges[path](simulators[path], work, case)
                except (OSError, subprocess.CalledProcessError) as error:
                    seen, output = f"could not run: {error}", ""
                checked += 1
                if seen == "REFUSED" and case.refusal not in output:
                    seen = "REFUSED for another reason"
                label = f"{simulators[path].label}: {case.title}"

                # Report an open gap as such while it stays open and listed
                if case.gap:
                    if case.gap not in listed:
                        failures.append(f"{label}: gap {case.gap} is not in {args.known}")
                    if seen == case.expected:
                        failures.append(f"{label}: {seen} as expected, so remove the gap mark {case.gap}")
                        print(f"verdict-check: FIXED  {label}: {seen}")
                    else:
                        gaps += 1
                        print(f"verdict-check: GAP    {label}: expected {case.expected}, seen {seen} ({case.gap})")
                    continue
                if seen == case.expected:
                    print(f"verdict-check: ok     {label}: {seen}")
                    continue
                failures.append(f"{label}: expected {case.expected}, seen {seen}")
                print(f"verdict-check: WRONG  {label}: expected {case.expected}, seen {seen}")
                for line in output.splitlines()[-12:]:
                    print(f"    {line}")

    for failure in failures:
        print(f"verdict-check: FAIL {failure}")
    print(f"verdict-check: {checked} cases, {checked - gaps - len(failures)} as expected, {gaps} known gaps, "
          f"{len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
