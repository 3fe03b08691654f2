#!/usr/bin/env python3
"""Replace a drawn line, found by its text nearest to where it was drawn."""
import sys


def find_line(lines, line, old):
    places = [i for i, text in enumerate(lines) if text == old]
    if not places:
        return None
    return min(places, key=lambda i: abs(i + 1 - line))


def apply(text, line, old, new):
    lines = text.split("\n")
    at = find_line(lines, line, old)
    if at is None:
        return None
    lines[at] = new
    return "\n".join(lines)


if __name__ == "__main__":
    path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
    result = apply(open(path).read(), line, old, new)
    if result is None:
        sys.exit(1)
    open(path, "w").write(result)
