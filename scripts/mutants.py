#!/usr/bin/env python3
"""One-line RTL mutants"""

import argparse
import concurrent.futures
import csv
import os
import random
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

from mutant_equiv import COLUMNS, apply_row, input_digest, read_table
from source_text import matching_close

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build" / "mutants"
SEED = 7151
HEADER = "# Deliberate test bugs, one line each. make mutants applies them to copies in build/mutants only."
SHARED = ["dv", "tools", "scripts", "syn", "Makefile"]
RUN_SECONDS = 3600

# Only the testbench's own TEST FAILED or error lines at the simulator's failing status kill a
# mutant. A crash, another exit status, a run without a verdict or a missing result is no kill.
KILL = re.compile(r"FAIL (printed TEST FAILED|\d+ error lines and no TEST FAILED line)")
PROOF_SECONDS = 3600

CONTROL_WORDS = re.compile(
    r"\b\w*(valid|ready|enable|_en|state|stall|flush|redirect|squash|kill|full|empty|hit|miss|"
    r"done|start|request|grant|busy|pending|retry|select)\w*\b"
)
SKIP = re.compile(
    r"^\s*(//|`|\*|/\*|module\b|endmodule|input\b|output\b|inout\b|logic\b|wire\b|reg\b|localparam\b|"
    r"parameter\b|typedef\b|import\b|package\b|endpackage|function\b|endfunction|task\b|endtask|"
    r"end\b|begin\b|else\s*$|else\s+begin\s*$|default:\s*begin\s*$|endcase|always|initial|generate|"
    r"endgenerate|genvar\b|for\s*\(|\$|assert|assume|cover|\)|\);|[a-z_]\w*\s+u_\w+)"
)


# Operators: each takes the code part of a line and gives the mutated text, or None
def negate_condition(code):
    match = re.search(r"\b(if)\s*\(", code)
    if not match:
        return None
    open_index = match.end() - 1
    close_index = matching_close(code, open_index)
    if close_index is None:
        return None
    condition = code[open_index + 1:close_index]
    return f"{code[:open_index]}(!({condition})){code[close_index + 1:]}"


def stuck_enable(code):
    match = re.search(r"\b(if)\s*\(", code)
    if not match:
        return None
    open_index = match.end() - 1
    close_index = matching_close(code, open_index)
    if close_index is None or not CONTROL_WORDS.search(code[open_index:close_index]):
        return None
    return f"{code[:open_index]}(1'b1){code[close_index + 1:]}"


def swap_and_or(code):
    if "&&" in code:
        return code.replace("&&", "||", 1)
    if "||" in code:
        return code.replace("||", "&&", 1)
    return None


def swap_equality(code):
    match = re.search(r"(?<![=!<>])(==|!=)(?!=)", code)
    if not match:
        return None
    new = "!=" if match.group(1) == "==" else "=="
    return code[:match.start()] + new + code[match.end():]


def paren_depth(code, position):
    return code[:position].count("(") - code[:position].count(")")


def shift_relation(code):
    for match in re.finditer(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])", code):
        if paren_depth(code, match.start()) <= 0:
            continue
        new = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
        return code[:match.start()] + new + code[match.end():]
    return None


def plus_minus_one(code):
    match = re.search(r"([+-])\s*1(?!['\w.])", code)
    if not match:
        match = re.search(r"([+-])\s*1'(b1|d1)", code)
    if not match:
        return None
    new = "-" if match.group(1) == "+" else "+"
    return code[:match.start()] + new + code[match.start() + 1:]


def invert_bit(code):
    match = re.search(r"1'b([01])", code)
    if not match:
        return None
    return code[:match.start()] + "1'b" + ("0" if match.group(1) == "1" else "1") + code[match.end():]


def swap_mux(code):
    question = code.find("?")
    if question < 0:
        return None
    depth = 0
    for index in range(question + 1, len(code)):
        character = code[index]
        if character in "([{":
            depth += 1
        elif character in ")]}":
            depth -= 1
            if depth < 0:
                end = index
                break
        elif character == ":" and depth == 0:
            colon = index
            for stop in range(colon + 1, len(code) + 1):
                if stop == len(code) or (code[stop] in ";,)" and
                                         code[colon + 1:stop].count("(") == code[colon + 1:stop].count(")")):
                    end = stop
                    break
            true_arm = code[question + 1:colon].strip()
            false_arm = code[colon + 1:end].strip()
            if not true_arm or not false_arm or "?" in false_arm:
                return None
            return f"{code[:question + 1]} {false_arm} : {true_arm}{code[end:]}"
    return None


OPERATORS = {
    "negate condition": negate_condition,
    "stuck enable": stuck_enable,
    "swap && and ||": swap_and_or,
    "swap == and !=": swap_equality,
    "shift < and <=": shift_relation,
    "swap +1 and -1": plus_minus_one,
    "invert a bit": invert_bit,
    "swap mux arms": swap_mux,
}


def split_comment(line):
    index = line.find("//")
    return (line, "") if index < 0 else (line[:index], line[index:])


def mutations(line):
    if SKIP.match(line) or not line.strip():
        return {}
    code, comment = split_comment(line)
    found = {}
    for name, operator in OPERATORS.items():
        new = operator(code)
        if new is not None and new != code:
            found[name] = new + comment
    return found


def rtl_lines(path):
    """Numbered lines outside simulation-only blocks (`ifndef SYNTHESIS)."""
    stack = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        directive = re.match(r"\s*`(ifdef|ifndef|else|endif)\b\s*(\w*)", line)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                stack.append([name == "SYNTHESIS", word == "ifndef" and name == "SYNTHESIS"])
            elif word == "else" and stack and stack[-1][0]:
                stack[-1][1] = not stack[-1][1]
            elif word == "endif" and stack:
                stack.pop()
            continue
        if not any(simulation_only for _, simulation_only in stack):
            yield number, line


def kind_of(line):
    code, _ = split_comment(line)
    if re.search(r"\b(if|case)\b|\?|&&|\|\||==|!=", code) or CONTROL_WORDS.search(code):
        return "control"
    return "data"


# Table and unit list
def read_units(path):
    units = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        fields = text.split()
        if len(fields) != 5 or fields[2] not in ("yes", "no") or not fields[1].isdigit():
            sys.exit(f"{path}:{number}: expected: unit share joined(yes|no) test files")
        units[fields[0]] = {"share": int(fields[1]), "joined": fields[2] == "yes", "test": fields[3],
                            "files": fields[4].split(",")}
    return units


def write_table(path, rows):
    path.parent.mkdir(parents=True, exist_ok=True)
    with path.open("w", newline="") as handle:
        handle.write(HEADER + "\n")
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def random_source():
    path = BUILD / "random_source"
    BUILD.mkdir(parents=True, exist_ok=True)
    path.write_bytes(random.Random(SEED).randbytes(1 << 20))
    return path


def shuffle_pick(candidates, count, source):
    if count <= 0 or not candidates:
        return []
    with tempfile.NamedTemporaryFile("w", suffix=".txt", delete=False) as handle:
        handle.write("\n".join(candidates) + "\n")
        name = handle.name
    try:
        output = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", name],
                                check=True, capture_output=True, text=True).stdout
    finally:
        os.unlink(name)
    return output.split()


def read_dropped(path):
    """Rows taken out of the table: id, file, line and the reason, one a line."""
    dropped = []
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                number, file, line_number = line.split()[:3]
                dropped.append((int(number), file, line_number))
    return dropped


def draw(args):
    units = read_units(args.units)
    rows = read_table(args.table)
    dropped = read_dropped(args.table.with_name("dropped.txt"))
    # A dropped row's line is never drawn again, and its id is never reused
    taken = {(row["file"], row["line"]) for row in rows} | {(file, line) for _, file, line in dropped}
    next_id = max([int(row["id"]) for row in rows] + [number for number, _, _ in dropped], default=0) + 1
    source = random_source()

    for unit in args.names:
        if unit not in units:
            sys.exit(f"{unit} is not in {args.units}")
        config = units[unit]
        need = config["share"] - sum(1 for row in rows if row["unit"] == unit)
        if need <= 0:
            print(f"draw: {unit} already has its share of {config['share']} rows")
            continue

        # List the lines that an operator can change, by kind
        candidates = {"control": [], "data": []}
        texts = {}
        for file in config["files"]:
            path = ROOT / file
            if not path.exists():
                sys.exit(f"draw: {file} of unit {unit} is missing")
            for number, line in rtl_lines(path):
                if (file, str(number)) in taken or not mutations(line):
                    continue
                key = f"{file}:{number}"
                texts[key] = line
                candidates[kind_of(line)].append(key)

        control = (need + 1) // 2
        picked = shuffle_pick(candidates["control"], control, source)
        picked += shuffle_pick(candidates["data"], need - len(picked), source)
        if len(picked) < need:
            rest = [key for key in candidates["control"] if key not in picked]
            picked += shuffle_pick(rest, need - len(picked), source)
        print(f"draw: {unit}: {len(candidates['control'])} control and {len(candidates['data'])} data lines, "
              f"{len(picked)} drawn of {need}")

        for key in picked:
            file, number = key.rsplit(":", 1)
            line = texts[key]
            options = mutations(line)
            operator = sorted(options)[random.Random(f"{SEED}:{key}").randrange(len(options))]
            rows.append({"id": str(next_id), "file": file, "line": number, "old": line,
                         "new": options[operator], "unit": unit, "kind": kind_of(line),
                         "operator": operator, "test": config["test"]})
            print(f"draw: m{next_id} {key} {operator}")
            next_id += 1
    write_table(args.table, rows)


def prepare_copy(row):
    copy = BUILD / f"m{row['id']}"
    if copy.exists():
        shutil.rmtree(copy)
    copy.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    for name in SHARED:
        (copy / name).symlink_to(ROOT / name)
    (copy / "build").mkdir()
    (copy / "build" / "kernels").symlink_to(ROOT / "build" / "kernels")

    # A control copy keeps the RTL as it is
    if not row.get("file"):
        return copy, None

    _, problem = apply_row(row, copy)
    return (None, problem) if problem else (copy, None)


def run_row(row):
    copy, problem = prepare_copy(row)
    if problem:
        return row, "gone", problem
    make = ["make", "-s", "-C", str(copy)]
    # A mutant builds when the simulator compiles it and the shipped build still passes slang
    for target in (["compile-test", f"TEST={row['test']}"], ["lint-slang"]):
        build = subprocess.run(make + target, capture_output=True, text=True)
        if build.returncode != 0:
            return row, "no build", f"does not build ({target[0]})"
    try:
        subprocess.run(make + ["run-test", f"TEST={row['test']}"], capture_output=True, text=True,
                       timeout=RUN_SECONDS)
    except subprocess.TimeoutExpired:
        return row, "timeout", "wall-clock time-out"
    result = copy / "build" / "test" / f"{row['test']}.result"
    verdict = result.read_text().strip() if result.exists() else "FAIL no result"
    if verdict == "PASS":
        return row, "survived", "test passed"
    if verdict.startswith("FAIL time limit"):
        return row, "timeout", verdict[5:]
    if KILL.fullmatch(verdict):
        return row, "killed", verdict[5:]
    return row, "no verdict", f"{verdict[5:]}, which is no kill"


def read_waivers(path):
    """Row ids with their reasons, one a line; also the format of the list of proved rows."""
    waivers = {}
    if path.exists():
        for line in path.read_text().splitlines():
            text = line.strip()
            if text and not text.startswith("#"):
                fields = text.split(None, 1)
                if len(fields) < 2:
                    sys.exit(f"{path}: a waiver needs a row id and a reason")
                waivers[fields[0]] = fields[1]
    return waivers


def recorded_inputs(text):
    """The inputs=DIGEST field that starts a line of equivalent.txt, or None."""
    field = text.split(None, 1)[0] if text.strip() else ""
    return field[len("inputs="):] if field.startswith("inputs=") else None


def check_proof(row, record, table):
    """Whether a survivor listed as proved is proved on the inputs of this run, and how."""
    digest = input_digest(row)
    if recorded_inputs(record) == digest:
        return row, True, "inputs unchanged since the recorded proof"
    command = [sys.executable, str(ROOT / "scripts" / "mutant_equiv.py"), row["id"], "--table", str(table)]
    print(f"mutants: m{row['id']} changed since its recorded proof, proving it again", flush=True)
    try:
        status = subprocess.run(command, capture_output=True, text=True, timeout=PROOF_SECONDS).returncode
    except subprocess.TimeoutExpired:
        return row, False, "the proof ran out of time"
    if status != 0:
        return row, False, f"the proof ended with status {status}"
    return row, True, f"proved again, record inputs={digest} in the list"


def run(args):
    units = read_units(args.units)
    rows = read_table(args.table)
    if args.joined:
        joined = [name for name, config in units.items() if config["joined"]]
        if not joined:
            print(f"mutants: no unit has joined CI in {args.units.relative_to(ROOT)}, so no mutant was run")
            return 0
        rows = [row for row in rows if row["unit"] in joined]
        missing = [name for name in joined if not any(row["unit"] == name for row in rows)]
        if missing:
            print(f"mutants: joined units without rows in the table: {' '.join(missing)}")
            return 1
    if not rows:
        print("mutants: the table has no rows, so no mutant was run")
        return 0

    waivers = read_waivers(args.waivers)
    proved = read_waivers(args.equivalent)
    if len(waivers) > 2:
        print(f"mutants: {len(waivers)} waivers in {args.waivers}, at most two are allowed")
        return 1

    # Run every named test on an unmutated copy first, so a test that cannot pass is never a kill
    tests = sorted({row["test"] for row in rows})
    controls = [{"id": f"control-{test}", "file": "", "test": test} for test in tests]
    print(f"mutants: running {len(controls)} tests on the unmutated design first")
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        failed = [row["test"] for row, outcome, _ in pool.map(run_row, controls) if outcome != "survived"]
    if failed:
        print(f"mutants: these tests do not pass on the unmutated design, so no row was judged: {' '.join(failed)}")
        return 1

    print(f"mutants: running {len(rows)} rows, {args.jobs} at a time")
    counts = {}
    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, outcome, detail in pool.map(run_row, rows):
            counts[outcome] = counts.get(outcome, 0) + 1
            outcomes[row["id"]] = outcome
            waiver = ""
            if outcome == "survived" and row["id"] in proved:
                waiver = " (listed as proved equivalent, checked below)"
            elif outcome == "survived" and row["id"] in waivers:
                waiver = f" (waived: {waivers[row['id']]})"
            print(f"m{row['id']:<4} {row['unit']:<8} {row['kind']:<7} {row['file']}:{row['line']} "
                  f"{row['operator']}: {outcome}, {detail}, test {row['test']}{waiver}")

    if args.prune:
        keep = [row for row in read_table(args.table) if outcomes.get(row["id"]) not in ("gone", "no build")]
        write_table(args.table, keep)
        print(f"mutants: pruned rows that do not build or whose line is gone from {args.table.relative_to(ROOT)}")

    # A survivor counts as proved only on a proof of the inputs of this run
    listed = [row for row in rows if outcomes[row["id"]] == "survived" and row["id"] in proved]
    still_proved = set()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, good, detail in pool.map(lambda row: check_proof(row, proved[row["id"]], args.table), listed):
            print(f"m{row['id']:<4} proved equivalent: {'yes' if good else 'no'}, {detail}")
            if good:
                still_proved.add(row["id"])

    survivors = [row_id for row_id, outcome in outcomes.items()
                 if outcome == "survived" and row_id not in waivers and row_id not in still_proved]
    print(f"mutants: {counts.get('killed', 0)} killed, {counts.get('survived', 0)} survived "
          f"({len(survivors)} neither proved equivalent nor waived), {counts.get('timeout', 0)} timed out, "
          f"{counts.get('no verdict', 0)} ended without a verdict, {counts.get('no build', 0)} do not build, "
          f"{counts.get('gone', 0)} lines gone")
    unjudged = counts.get("timeout", 0) + counts.get("no verdict", 0) + (0 if args.prune else counts.get("gone", 0))
    return 1 if survivors or unjudged else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    descriptions = {
        "draw": "Draw rows for the named units and append them to the table. A draw never changes or removes "
                "a row. Each unit's candidate lines are shuffled with shuf and a fixed random source, half of "
                "its share is taken from control lines and half from data lines, and one operator is picked "
                "for each line. A line counts as control when it holds a condition, a case, a ternary, a logic "
                "operator or a name that reads as handshake or state (valid, ready, enable, state, stall, "
                "flush and the like), and every other assignment counts as data.",
        "run": "Apply each row to its own copy of rtl/ under build/mutants, check that the copy builds, run "
               "the row's test there and report whether the test killed the mutant. A time-out, a crash, a "
               "run without a verdict or a build error is no kill, and a time-out, a run without a verdict "
               "or, without --prune, a lost line fails the run. A row whose line is gone or that does not "
               "build is reported, and --prune takes it out of the table. A survivor listed in "
               "equivalent.txt counts as proved when the digest of its proof's inputs still matches the "
               "list, and otherwise only after scripts/mutant_equiv.py proves it again.",
    }
    summaries = {"draw": "add rows for units to the table", "run": "run rows against their tests"}
    for name in ("draw", "run"):
        command = commands.add_parser(name, help=summaries[name], description=descriptions[name])
        command.add_argument("--table", type=Path, required=True)
        command.add_argument("--units", type=Path, required=True)
    commands.choices["draw"].add_argument("names", nargs="+", help="units to draw for")
    selection = commands.choices["run"].add_mutually_exclusive_group(required=True)
    selection.add_argument("--all", action="store_true", help="every row")
    selection.add_argument("--joined", action="store_true", help="rows of units that joined CI")
    commands.choices["run"].add_argument("--waivers", type=Path, default=ROOT / "dv" / "mutants" / "waivers.txt")
    commands.choices["run"].add_argument("--equivalent", type=Path,
                                         default=ROOT / "dv" / "mutants" / "equivalent.txt",
                                         help="rows proved equivalent, with the proof's record")
    commands.choices["run"].add_argument("--prune", action="store_true",
                                         help="drop rows that do not build or whose line is gone")
    commands.choices["run"].add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    args = parser.parse_args()
    args.table = args.table.resolve()
    args.units = args.units.resolve()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
