#!/usr/bin/env python3
"""Port budgets of the layout units."""

import argparse
import re
import sys
from pathlib import Path

UNITS = ("bpu", "ftq", "fetch", "align", "decode", "uop_cache", "deliver", "safety")
CLOCK = "clk"


class BudgetError(Exception):
    pass


def strip_comments(text):
    text = re.sub(r"/\*.*?\*/", " ", text, flags=re.S)
    return re.sub(r"//[^\n]*", " ", text)


def split_top_level(text, separator=","):
    """Split at separators outside brackets and parentheses."""
    parts, depth, start = [], 0, 0
    for index, char in enumerate(text):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char == separator and depth == 0:
            parts.append(text[start:index])
            start = index + 1
    parts.append(text[start:])
    return [part.strip() for part in parts if part.strip()]


def closing(text, start):
    """Index of the parenthesis that closes the one at start."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    raise BudgetError("unbalanced parentheses")


def module_ports(text, module):
    """Ports of an ANSI module header, in order, with their directions."""
    match = re.search(rf"\bmodule\s+{module}\b", text)
    if not match:
        raise BudgetError(f"module {module} not found")
    position = match.end()
    header = re.match(r"\s*(?:import\s+[\w:*]+\s*(?:,\s*[\w:*]+\s*)*;\s*)*", text[position:])
    position += header.end()
    if text[position] == "#":
        position = closing(text, text.index("(", position)) + 1
    open_at = text.index("(", position)
    ports, direction = [], None
    for item in split_top_level(text[open_at + 1:closing(text, open_at)]):
        words = re.match(r"(input|output|inout)\b", item)
        if words:
            direction = words.group(1)
        if direction not in ("input", "output"):
            raise BudgetError(f"{module}: port '{item}' has no input or output direction")
        name = re.search(r"([A-Za-z_]\w*)\s*(?:\[[^\]]*\]\s*)*$", item)
        if not name:
            raise BudgetError(f"{module}: cannot read port '{item}'")
        ports.append((name.group(1), direction))
    return ports


def instances(text):
    """Module, instance name and named connections of every instance."""
    found = []
    pattern = re.compile(r"\b(kh_\w+)\s*(#\s*\()?")
    position = 0
    while True:
        match = pattern.search(text, position)
        if not match:
            return found
        position = match.end()
        if match.group(2):
            position = closing(text, match.end() - 1) + 1
        name = re.match(r"\s*(u_\w+)\s*\(", text[position:])
        if not name:
            continue
        open_at = position + name.end() - 1
        close_at = closing(text, open_at)
        connections = {}
        for item in split_top_level(text[open_at + 1:close_at]):
            pin = re.match(r"\.(\w+)\s*\((.*)\)$", item, flags=re.S)
            if not pin:
                raise BudgetError(f"{name.group(1)}: connection '{item}' is not by name")
            connections[pin.group(1)] = pin.group(2).strip()
        found.append((match.group(1), name.group(1), connections))
        position = close_at


def net_of(expression):
    """The top-level signal that a connection names, without its slice or field."""
    match = re.fullmatch(r"([A-Za-z_]\w*)(\s*\[[^\]]*\])*(\.\w+)*", expression.strip())
    if not match:
        raise BudgetError(f"connection '{expression}' is not a plain signal or slice")
    return match.group(1)


def read_block_budgets(path):
    """Port budgets of the block, from its SDC."""
    names = {
        "input_max": "input_delay_max_fraction",
        "input_min": "input_delay_min_fraction",
        "output_max": "output_delay_max_fraction",
        "output_min": "output_delay_min_fraction",
    }
    text = path.read_text()
    budgets = {}
    for key, variable in names.items():
        match = re.search(rf"^set\s+{variable}\s+(-?[0-9.]+)\s*$", text, flags=re.M)
        if not match:
            raise BudgetError(f"{path}: no value for {variable}")
        budgets[key] = float(match.group(1))
    return budgets


def read_splits(path):
    """Default shares and the splits of single nets."""
    settings, splits = {}, {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if words[0] in ("default", "hold", "glue") and len(words) == 2:
            settings[words[0]] = float(words[1])
        elif words[0] == "split" and len(words) == 3:
            if words[1] in splits:
                raise BudgetError(f"{path}:{number}: net {words[1]} is split twice")
            splits[words[1]] = float(words[2])
        else:
            raise BudgetError(f"{path}:{number}: cannot parse '{line}'")
    missing = [key for key in ("default", "hold", "glue") if key not in settings]
    if missing:
        raise BudgetError(f"{path}: no line for {', '.join(missing)}")
    for net, share in splits.items():
        if not 0.0 < share < 1.0:
            raise BudgetError(f"{path}: share {share} of {net} is outside the period")
    return settings, splits


class Block:
    """Drivers and readers of every signal of the top level."""

    def __init__(self, rtl_dir):
        top_text = strip_comments((rtl_dir / "kh_ifu.sv").read_text())
        self.top_ports = dict(module_ports(top_text, "kh_ifu"))
        self.unit_ports = {}
        for unit in UNITS:
            source = self.find_module(rtl_dir, f"kh_{unit}")
            self.unit_ports[unit] = module_ports(strip_comments(source.read_text()), f"kh_{unit}")

        # Connections of the units and of the other instances of the top level
        self.drivers = {}
        self.readers = {}
        self.connections = {}
        for module, instance, connections in instances(top_text):
            unit = module[len("kh_"):]
            if unit in UNITS:
                directions = dict(self.unit_ports[unit])
                unknown = set(connections) - set(directions)
                if unknown:
                    raise BudgetError(f"{instance}: {', '.join(sorted(unknown))} not ports of {module}")
                self.connections[unit] = connections
                for port, expression in connections.items():
                    if port == CLOCK:
                        continue
                    net = net_of(expression)
                    source = ("unit", unit, port)
                    if directions[port] == "output":
                        self.drivers.setdefault(net, []).append(source)
                    else:
                        self.readers.setdefault(net, []).append(source)
            else:
                source = self.find_module(rtl_dir, module)
                directions = dict(module_ports(strip_comments(source.read_text()), module))
                for port, expression in connections.items():
                    if port in (CLOCK, "rst_n"):
                        continue
                    net = net_of(expression)
                    if directions[port] == "output":
                        self.drivers.setdefault(net, []).append(("register", module, port))
                    else:
                        self.readers.setdefault(net, []).append(("register", module, port))

        # Glue logic of the top level
        self.glue = {}
        for left, right in re.findall(r"\bassign\s+(\w+)\s*=\s*(.*?);", top_text, flags=re.S):
            right = re.sub(r"\.\w+", "", right)
            names = {name for name in re.findall(r"\b[a-z_]\w*\b", right)}
            self.glue[left] = sorted(names)
            self.drivers.setdefault(left, []).append(("glue", left, None))
            for name in names:
                self.readers.setdefault(name, []).append(("glue", left, None))

        missing = [unit for unit in UNITS if unit not in self.connections]
        if missing:
            raise BudgetError(f"kh_ifu has no instance of {', '.join(missing)}")

    @staticmethod
    def find_module(rtl_dir, module):
        for path in sorted(rtl_dir.rglob("*.sv")):
            if re.search(rf"^module\s+{module}\b", path.read_text(), flags=re.M):
                return path
        raise BudgetError(f"no source declares module {module}")


class Budgets:
    """Input arrival and output requirement of every signal, as shares of the period."""

    def __init__(self, block, block_budgets, settings, splits):
        self.block = block
        self.port = block_budgets
        self.settings = settings
        self.splits = splits
        self.used_splits = set()

    def driver_share(self, net):
        """Share of the period that the driver of a unit-to-unit signal uses."""
        if net in self.splits:
            self.used_splits.add(net)
            return self.splits[net]
        return self.settings["default"]

    def arrival(self, net, seen=()):
        """Latest and earliest arrival of a signal at its readers, and where it comes from."""
        if net in seen:
            raise BudgetError(f"glue loop through {net}")
        if net in self.block.top_ports:
            if self.block.top_ports[net] != "input":
                raise BudgetError(f"block output {net} is read inside the block")
            return self.port["input_max"], self.port["input_min"], "block"
        drivers = self.block.drivers.get(net, [])
        kinds = {driver[0] for driver in drivers}
        # Several units may drive slices of one signal, and then share its split
        if not drivers or (len(drivers) > 1 and kinds != {"unit"}):
            raise BudgetError(f"signal {net} has {len(drivers)} drivers")
        kind, name, _ = drivers[0]
        if kind == "unit":
            return self.driver_share(net), self.settings["hold"], "unit"
        if kind == "register":
            # A register of the top level changes no earlier than the clock edge
            if net not in self.splits:
                raise BudgetError(f"signal {net} from top-level register {name} needs a split")
            return self.driver_share(net), 0.0, "register"
        arrivals = [self.arrival(source, seen + (net,)) for source in self.block.glue[name]]
        latest = max(value[0] for value in arrivals) + self.settings["glue"]
        earliest = min(value[1] for value in arrivals)
        return latest, earliest, "glue"

    def requirement(self, net, seen=()):
        """Latest and earliest time by which a signal must have settled at its driver."""
        if net in seen:
            raise BudgetError(f"glue loop through {net}")
        latest, earliest, kinds = [], [], set()
        if net in self.block.top_ports:
            if self.block.top_ports[net] != "output":
                raise BudgetError(f"block input {net} is driven inside the block")
            latest.append(1.0 - self.port["output_max"])
            earliest.append(-self.port["output_min"])
            kinds.add("block")
        for kind, name, _ in self.block.readers.get(net, []):
            if kind == "unit":
                latest.append(self.driver_share(net))
                earliest.append(self.settings["hold"])
                kinds.add("unit")
            elif kind == "glue":
                # The glue's readers expect its latest source plus the glue's own share
                glue_latest, glue_earliest, _ = self.arrival(name)
                latest.append(glue_latest - self.settings["glue"])
                earliest.append(glue_earliest)
                kinds.add("glue")
            else:
                raise BudgetError(f"signal {net} feeds top-level register {name}")
        if not latest:
            raise BudgetError(f"signal {net} is read by nothing")
        return min(latest), max(earliest), "+".join(sorted(kinds))

    def unit_rows(self, unit):
        rows = []
        connections = self.block.connections[unit]
        for port, direction in self.block.unit_ports[unit]:
            if port == CLOCK:
                continue
            if port not in connections:
                raise BudgetError(f"port {port} of kh_{unit} is not connected in kh_ifu")
            net = net_of(connections[port])
            if direction == "input":
                latest, earliest, kind = self.arrival(net)
                maximum, minimum = latest, earliest
            else:
                latest, earliest, kind = self.requirement(net)
                maximum, minimum = 1.0 - latest, -earliest
            if not 0.0 <= maximum < 1.0:
                raise BudgetError(f"kh_{unit}.{port}: maximum share {maximum:.3f} is outside the period")
            rows.append((port, direction, round(maximum, 4), round(minimum, 4), kind, net))
        return rows


def render(unit, rows):
    lines = [
        f"# Port budgets of kh_{unit}, generated by scripts/unit_budgets.py from rtl/kh_ifu.sv,",
        "# syn/kh_ifu.sdc and syn/pnr/budget_splits.txt. Do not edit; run make pnr-budgets.",
        "# Delays are shares of the clock period against the ideal clock at the unit's clock port.",
        "# port direction max min from/to signal",
    ]
    width = max(len(row[0]) for row in rows)
    for port, direction, maximum, minimum, kind, net in rows:
        lines.append(f"{port:<{width}}  {direction:<6}  {maximum:7.4f}  {minimum:7.4f}  {kind:<10}  {net}")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--rtl", type=Path, default=Path("rtl"))
    parser.add_argument("--block-sdc", type=Path, default=Path("syn/kh_ifu.sdc"))
    parser.add_argument("--splits", type=Path, default=Path("syn/pnr/budget_splits.txt"))
    parser.add_argument("--out", type=Path, default=Path("syn/pnr/budgets"))
    parser.add_argument("--check", action="store_true", help="fail if a written table is out of date")
    args = parser.parse_args()

    try:
        print("unit budgets: reading rtl/kh_ifu.sv and the unit headers", file=sys.stderr)
        block = Block(args.rtl)
        settings, splits = read_splits(args.splits)
        budgets = Budgets(block, read_block_budgets(args.block_sdc), settings, splits)
        tables = {unit: render(unit, budgets.unit_rows(unit)) for unit in UNITS}
        unused = sorted(set(splits) - budgets.used_splits)
        if unused:
            raise BudgetError(f"{args.splits}: no unit port carries {', '.join(unused)}")
    except (BudgetError, OSError) as error:
        print(f"unit budgets: FAIL: {error}")
        return 1

    stale = []
    if not args.check:
        args.out.mkdir(parents=True, exist_ok=True)
    for unit, table in tables.items():
        path = args.out / f"kh_{unit}.txt"
        if args.check:
            if not path.is_file() or path.read_text() != table:
                stale.append(str(path))
        else:
            path.write_text(table)
            print(f"unit budgets: wrote {path} ({table.count(chr(10)) - 4} ports)", file=sys.stderr)
    if stale:
        print(f"unit budgets: FAIL: out of date: {', '.join(stale)}")
        return 1
    print("unit budgets: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
