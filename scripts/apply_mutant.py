#!/usr/bin/env python3
"""Replace a drawn line, found by its text nearest to where it was drawn."""
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
text = open(path).read().split("\n")
places = [i for i, t in enumerate(text) if t == old]
if not places:
    sys.exit(1)
at = min(places, key=lambda i: abs(i + 1 - line))
text[at] = new
open(path, "w").write("\n".join(text))
