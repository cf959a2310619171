"""Source text helpers"""


def matching_close(text, start):
    """Index of the parenthesis that closes the one at start, or None."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None
