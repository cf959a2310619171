#!/usr/bin/env python3
"""Port budgets of the layout units."""

import argparse
import re
import sys
from pathlib import Path

from source_text import matching_close

UNITS = ("bpu", "ftq", "fetch", "align", "decode", "uop_cache", "deliver", "safety")
CLOCK = "clk"
RESET = "rst_n"

# Modules of the top level other than the units, all of them clocked registers
REGISTER_MODULES = ("kh_sync",)

# Types that a top-level declaration may name
DECLARATION = re.compile(r"(logic|wire|\w+_t|\w+_e)\b\s*((?:\[[^\]]*\]\s*)*)(.*)$", flags=re.S)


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
    index = matching_close(text, start)
    if index is None:
        raise BudgetError("unbalanced parentheses")
    return index


def module_header(text, module):
    """Index of the parenthesis that opens the port list of a module."""
    match = re.search(rf"\bmodule\s+{module}\b", text)
    if not match:
        raise BudgetError(f"module {module} not found")
    position = match.end()
    header = re.match(r"\s*(?:import\s+[\w:*]+\s*(?:,\s*[\w:*]+\s*)*;\s*)*", text[position:])
    position += header.end()
    if text[position] == "#":
        position = closing(text, text.index("(", position)) + 1
    return text.index("(", position)


def module_ports(text, module):
    """Ports of an ANSI module header, in order, with their directions."""
    open_at = module_header(text, module)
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


def module_body(text, module):
    """Statements of a module between its port list and endmodule."""
    close_at = closing(text, module_header(text, module))
    semicolon = re.match(r"\s*;", text[close_at + 1:])
    if not semicolon:
        raise BudgetError(f"{module}: no semicolon after the port list")
    start = close_at + 1 + semicolon.end()
    end = re.search(r"\bendmodule\b", text[start:])
    if not end:
        raise BudgetError(f"{module}: no endmodule")
    return split_top_level(text[start:start + end.start()], ";")


def parse_instance(statement):
    """Module, instance name and named connections of an instance, or None."""
    match = re.match(r"([A-Za-z_]\w*)\s*(#\s*\()?", statement)
    if not match:
        return None
    position = match.end()
    if match.group(2):
        position = closing(statement, match.end() - 1) + 1
    name = re.match(r"\s*([A-Za-z_]\w*)\s*\(", statement[position:])
    if not name:
        return None
    open_at = position + name.end() - 1
    close_at = closing(statement, open_at)
    if statement[close_at + 1:].strip():
        return None
    connections = {}
    for item in split_top_level(statement[open_at + 1:close_at]):
        pin = re.match(r"\.(\w+)\s*\((.*)\)$", item, flags=re.S)
        if not pin:
            raise BudgetError(f"{name.group(1)}: connection '{item}' is not by name")
        if pin.group(1) in connections:
            raise BudgetError(f"{name.group(1)}: pin {pin.group(1)} is connected twice")
        connections[pin.group(1)] = pin.group(2).strip()
    return match.group(1), name.group(1), connections


def net_of(expression):
    """The top-level signal that a connection names, without its slice or field."""
    match = re.fullmatch(r"([A-Za-z_]\w*)(\s*\[[^\]]*\])*(\.\w+)*", expression.strip())
    if not match:
        raise BudgetError(f"connection '{expression}' is not a plain signal or slice")
    return match.group(1)


class GlueExpression:
    """Gate levels from every signal of a top-level assign to its result.

    Each binary operator and each inversion counts as one gate level. Replication, concatenation,
    slices and fields of a signal add none. Any other operator is refused.
    """

    TOKEN = re.compile(r"\s*(?:(\d+'[bdhoBDHO][0-9a-fA-FxzXZ_]+|\d+)|([A-Za-z_]\w*)|(.))", flags=re.S)

    def __init__(self, text):
        self.tokens = []
        position = 0
        text = text.strip()
        while position < len(text):
            match = self.TOKEN.match(text, position)
            number, name, symbol = match.groups()
            if number:
                self.tokens.append(("number", number))
            elif name:
                self.tokens.append(("name", name))
            else:
                self.tokens.append(("symbol", symbol))
            position = match.end()
        self.text = text
        self.index = 0
        self.levels = self.binary(("|", "^", "&"))
        if self.index != len(self.tokens):
            self.fail()

    def fail(self):
        raise BudgetError(f"cannot read the glue expression '{self.text}'")

    def peek(self):
        return self.tokens[self.index] if self.index < len(self.tokens) else (None, None)

    def take(self, symbol=None):
        token = self.peek()
        if token[0] is None or (symbol is not None and token != ("symbol", symbol)):
            self.fail()
        self.index += 1
        return token

    @staticmethod
    def merge(left, right, extra):
        merged = {}
        for side in (left, right):
            for net, depth in side.items():
                merged[net] = max(merged.get(net, 0), depth + extra)
        return merged

    def binary(self, operators):
        """Operators in order of rising precedence; every one is a gate level."""
        if not operators:
            return self.unary()
        levels = self.binary(operators[1:])
        while self.peek() == ("symbol", operators[0]):
            self.take()
            if self.peek() == ("symbol", operators[0]):
                self.fail()
            levels = self.merge(levels, self.binary(operators[1:]), 1)
        return levels

    def unary(self):
        if self.peek() == ("symbol", "~"):
            self.take()
            return self.merge(self.unary(), {}, 1)
        return self.primary()

    def primary(self):
        kind, value = self.peek()
        if (kind, value) == ("symbol", "("):
            self.take()
            levels = self.binary(("|", "^", "&"))
            self.take(")")
            return levels
        if (kind, value) == ("symbol", "{"):
            self.take()
            levels = {}
            if self.peek()[0] in ("number", "name") and self.tokens[self.index + 1:self.index + 2] == [("symbol", "{")]:
                # Replication: the count is a constant
                self.take()
                self.take("{")
                levels = self.binary(("|", "^", "&"))
                self.take("}")
            else:
                levels = self.binary(("|", "^", "&"))
                while self.peek() == ("symbol", ","):
                    self.take()
                    levels = self.merge(levels, self.binary(("|", "^", "&")), 0)
            self.take("}")
            return levels
        if kind == "number":
            self.take()
            return {}
        if kind == "name":
            self.take()
            while self.peek() in (("symbol", "."), ("symbol", "[")):
                if self.take()[1] == ".":
                    if self.take()[0] != "name":
                        self.fail()
                else:
                    while self.peek() != ("symbol", "]"):
                        self.take()
                    self.take("]")
            if not re.match(r"[a-z_]", value):
                raise BudgetError(f"glue expression '{self.text}' reads {value}, which is not a signal")
            return {value: 0}
        self.fail()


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
    """Default shares, the splits of single nets and the top-level trees of block inputs."""
    settings, splits, trees = {}, {}, {}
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
        elif words[0] == "tree" and len(words) == 3:
            if words[1] in trees:
                raise BudgetError(f"{path}:{number}: net {words[1]} has two trees")
            trees[words[1]] = float(words[2])
        else:
            raise BudgetError(f"{path}:{number}: cannot parse '{line}'")
    missing = [key for key in ("default", "hold", "glue") if key not in settings]
    if missing:
        raise BudgetError(f"{path}: no line for {', '.join(missing)}")
    for net, share in splits.items():
        if not 0.0 < share < 1.0:
            raise BudgetError(f"{path}: share {share} of {net} is outside the period")
    for net, share in trees.items():
        if not 0.0 < share < 1.0:
            raise BudgetError(f"{path}: tree share {share} of {net} is outside the period")
    return settings, splits, trees


class Block:
    """Drivers and readers of every signal of the top level."""

    def __init__(self, rtl_dir):
        top_text = strip_comments((rtl_dir / "kh_ifu.sv").read_text())
        self.top_ports = dict(module_ports(top_text, "kh_ifu"))
        self.unit_ports = {}
        for unit in UNITS:
            source = self.find_module(rtl_dir, f"kh_{unit}")
            self.unit_ports[unit] = module_ports(strip_comments(source.read_text()), f"kh_{unit}")

        # Sort the statements of the top level; anything else stops the run
        self.signals = set()
        instances, assigns = [], []
        for statement in module_body(top_text, "kh_ifu"):
            if re.match(r"assign\b", statement):
                assigns.append(statement)
                continue
            declaration = DECLARATION.match(statement)
            if declaration and not re.search(r"[(=]", statement):
                for item in split_top_level(declaration.group(3)):
                    name = re.fullmatch(r"([A-Za-z_]\w*)\s*(?:\[[^\]]*\]\s*)*", item)
                    if not name:
                        raise BudgetError(f"kh_ifu: cannot read the declaration '{statement}'")
                    if name.group(1) in self.top_ports or name.group(1) in self.signals:
                        raise BudgetError(f"kh_ifu: {name.group(1)} is declared twice")
                    self.signals.add(name.group(1))
                continue
            instance = parse_instance(statement)
            if instance:
                instances.append(instance)
                continue
            raise BudgetError(f"kh_ifu: cannot map the statement '{' '.join(statement.split())[:80]}'")

        # Connections of the units and of the top-level registers
        self.drivers = {}
        self.readers = {}
        self.connections = {}
        for module, instance, connections in instances:
            unit = module[len("kh_"):]
            if unit in UNITS:
                if unit in self.connections:
                    raise BudgetError(f"kh_ifu has two instances of {module}")
                kind, directions = "unit", dict(self.unit_ports[unit])
                self.connections[unit] = connections
            elif module in REGISTER_MODULES:
                source = self.find_module(rtl_dir, module)
                kind, directions = "register", dict(module_ports(strip_comments(source.read_text()), module))
                if connections.get(RESET) != RESET:
                    raise BudgetError(f"{instance}: pin {RESET} is not connected to {RESET}")
            else:
                raise BudgetError(f"{instance}: module {module} is neither a unit nor a known register")
            unknown = set(connections) - set(directions)
            if unknown:
                raise BudgetError(f"{instance}: {', '.join(sorted(unknown))} not ports of {module}")
            unconnected = set(directions) - set(connections)
            if unconnected:
                raise BudgetError(f"{instance}: {', '.join(sorted(unconnected))} of {module} not connected")
            if connections.get(CLOCK) != CLOCK:
                raise BudgetError(f"{instance}: pin {CLOCK} is not connected to {CLOCK}")
            for port, expression in connections.items():
                if port == CLOCK:
                    continue
                net = self.known(net_of(expression))
                source = (kind, unit if kind == "unit" else module, port)
                if directions[port] == "output":
                    self.drivers.setdefault(net, []).append(source)
                else:
                    self.readers.setdefault(net, []).append(source)

        # Glue logic of the top level, with the gate levels from each of its signals
        self.glue = {}
        for statement in assigns:
            match = re.fullmatch(r"assign\s+(.*?)\s*=(.*)", statement, flags=re.S)
            if not match:
                raise BudgetError(f"kh_ifu: cannot read '{' '.join(statement.split())}'")
            left = match.group(1)
            if not re.fullmatch(r"[A-Za-z_]\w*", left):
                raise BudgetError(f"kh_ifu: cannot map the assign to '{left}', which is not a whole signal")
            self.known(left)
            levels = GlueExpression(match.group(2)).levels
            if not levels:
                raise BudgetError(f"kh_ifu: {left} is a constant")
            for name in levels:
                self.known(name)
            self.glue[left] = levels
            self.drivers.setdefault(left, []).append(("glue", left, None))
            for name in levels:
                self.readers.setdefault(name, []).append(("glue", left, None))

        missing = [unit for unit in UNITS if unit not in self.connections]
        if missing:
            raise BudgetError(f"kh_ifu has no instance of {', '.join(missing)}")
        self.account()

    def known(self, net):
        if net == CLOCK:
            raise BudgetError(f"{CLOCK} reaches a pin other than a clock pin")
        if net not in self.signals and net not in self.top_ports:
            raise BudgetError(f"kh_ifu: {net} is neither a port nor a declared signal")
        return net

    def account(self):
        """Every block port and declared signal has its drivers and readers."""
        for port, direction in self.top_ports.items():
            if port == CLOCK:
                continue
            if direction == "input" and not self.readers.get(port):
                raise BudgetError(f"block input {port} is read by nothing")
            if direction == "output" and not self.drivers.get(port):
                raise BudgetError(f"block output {port} is driven by nothing")
        for signal in sorted(self.signals):
            if not self.drivers.get(signal):
                raise BudgetError(f"signal {signal} is driven by nothing")
            if not self.readers.get(signal):
                raise BudgetError(f"signal {signal} is read by nothing")

    @staticmethod
    def find_module(rtl_dir, module):
        for path in sorted(rtl_dir.rglob("*.sv")):
            if re.search(rf"^module\s+{module}\b", path.read_text(), flags=re.M):
                return path
        raise BudgetError(f"no source declares module {module}")


class Budgets:
    """Input arrival and output requirement of every signal, as shares of the period."""

    def __init__(self, block, block_budgets, settings, splits, trees):
        self.block = block
        self.port = block_budgets
        self.settings = settings
        self.splits = splits
        self.trees = trees
        self.used_splits = set()
        for net in trees:
            if block.top_ports.get(net) != "input":
                raise BudgetError(f"tree of {net}, which is not a block input")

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
            return self.port["input_max"] + self.trees.get(net, 0.0), self.port["input_min"], "block"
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
        # Each gate level between a source and the glue's output adds one glue share
        latest, earliest = [], []
        for source, levels in self.block.glue[name].items():
            source_latest, source_earliest, _ = self.arrival(source, seen + (net,))
            latest.append(source_latest + levels * self.settings["glue"])
            earliest.append(source_earliest)
        return max(latest), min(earliest), "glue"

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
                # The glue's readers expect its latest source plus one share for each gate level
                glue_latest, glue_earliest, _ = self.arrival(name)
                latest.append(glue_latest - self.block.glue[name][net] * self.settings["glue"])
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
        "# Delays are shares of the clock period against the ideal clock at the unit's clock port;",
        "# kh_pnr.sdc adds the port margin that covers top-level wires and skew.",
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
        settings, splits, trees = read_splits(args.splits)
        budgets = Budgets(block, read_block_budgets(args.block_sdc), settings, splits, trees)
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
            print(f"unit budgets: wrote {path} ({table.count(chr(10)) - 5} ports)", file=sys.stderr)
    if stale:
        print(f"unit budgets: FAIL: out of date: {', '.join(stale)}")
        return 1
    print("unit budgets: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
