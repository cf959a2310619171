"""Known-failure pins and the failure lines of a run"""

import re
from pathlib import Path

PIN = re.compile(r'(pin|pin-re)="([^"]*)"(?:\s+|$)')

# The verdict of a run that reached the testbench's own TEST FAILED
ENDED_FAILING = "FAIL printed TEST FAILED"

# Pieces that a pin-re may be built of: a digit class with an optional count (\d+, [0-9]{1,3},
# [0-3]), a choice of literal numbers such as (4|2), an escaped character and a plain one. Anything
# else, such as . or .* or \w, could match a message other than the one that the test is known to
# print, so it is refused.
DIGIT_CLASS = r"(?:\\d|\[[0-9]-[0-9]\])(?:\+|\{[0-9]+(?:,[0-9]+)?\})?"
NUMBER = r"[0-9]+(?:\\\.[0-9]+)?"
NUMBER_CHOICE = rf"\((?:\?:)?{NUMBER}(?:\|{NUMBER})+\)"
ESCAPED = r"\\[^A-Za-z0-9]"
PLAIN = r"[^\\.^$*+?{}\[\]|()]"
PIN_RE_PIECE = re.compile(f"{DIGIT_CLASS}|{NUMBER_CHOICE}|{ESCAPED}|{PLAIN}")


def check_pin_re(text, where):
    position = 0
    while position < len(text):
        piece = PIN_RE_PIECE.match(text, position)
        if not piece:
            raise ValueError(f"{where}: pin-re refused at {text[position:position + 16]!r}: a pin-re may hold "
                             "only literal text, digit classes such as \\d+ or [0-9]{1,3} and choices of "
                             "literal numbers such as (4|2)")
        position = piece.end()


class Pin:
    def __init__(self, kind, text, where):
        if not text:
            raise ValueError(f"{where}: empty pin")
        self.kind = kind
        self.text = text
        if kind == "pin-re":
            check_pin_re(text, where)
            try:
                self.pattern = re.compile(text)
            except re.error as error:
                raise ValueError(f"{where}: pin-re does not compile: {error}")

    def matches(self, message):
        if self.kind == "pin":
            return message == self.text
        return self.pattern.fullmatch(message) is not None

    def __str__(self):
        return f'{self.kind}="{self.text}"'


def split_pins(text, where):
    """Leading pin="..." and pin-re="..." fields of TEXT, and the rest of it."""
    pins = []
    while True:
        found = PIN.match(text)
        if not found:
            return pins, text
        pins.append(Pin(found.group(1), found.group(2), where))
        text = text[found.end():]


def failure_form(pattern):
    """The testbench's own failure line as a compiled pattern whose one group is the message."""
    try:
        form = re.compile(pattern)
    except re.error as error:
        raise ValueError(f"failure line {pattern!r} does not compile: {error}")
    if form.groups != 1:
        raise ValueError(f"failure line {pattern!r} needs one group, the message")
    return form


def message_of(line, form):
    """The message of a testbench failure line, or None for any other error line."""
    found = form.match(line)
    return found.group(1).strip() if found else None


def read_failures(result):
    """Error lines that the run of RESULT printed, or None when they were not recorded."""
    path = Path(result).with_suffix(".failures")
    if not path.is_file():
        return None
    return [line.rstrip("\n") for line in path.read_text(errors="replace").splitlines() if line.strip()]


def judge(verdict, failures, pins, form):
    """None when a failing run ended as its pins say, else the reason it did not."""
    if not pins:
        return "listed without a pin"
    if verdict != ENDED_FAILING:
        return f"ended with '{verdict[5:]}', not at the testbench's own verdict"
    if failures is None:
        return "its error lines were not recorded"
    if not failures:
        return "printed TEST FAILED without an error line"
    for line in failures:
        message = message_of(line, form)
        if message is None:
            return f"error line other than the testbench's own failure line: {line.strip()}"
        if not any(pin.matches(message) for pin in pins):
            return f"failure that no pin matches: {message}"
    return None


def unseen_pins(failures, pins, form):
    """Pins that no failure line matched."""
    messages = [message_of(line, form) for line in failures or []]
    return [pin for pin in pins if not any(pin.matches(message) for message in messages if message is not None)]
