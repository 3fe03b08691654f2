#!/usr/bin/env python3
"""Draw mutant lines for one unit and append them to the mutant table."""
import argparse
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

TABLE = Path("dv/mutants/table.tsv")
HEADER = "id\tunit\tfile\tline\tkind\told\tnew\ttest\n"

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL = re.compile(r"\bif\b|\bcase\b|valid|ready|state|_en\b|enable|done|full|empty|hold|pop|push|grant|\?")
SKIP = re.compile(r"^\s*(//|`|for\b|input\b|output\b|inout\b|wire\b|reg\b|localparam\b|parameter\b|module\b|endmodule\b|integer\b|genvar\b|assert\b|\$)")


def logic_position(code, op):
    """First place of op outside bit selects and replication counts, or -1."""
    depth = 0
    start = 0
    while True:
        at = code.find(op, start)
        if at < 0:
            return -1
        prefix = code[:at]
        depth = prefix.count("[") - prefix.count("]")
        replication = prefix.count("{(") - prefix.count(")}")
        if depth == 0 and replication <= 0:
            return at
        start = at + 1


def candidates(unit):
    files = sorted(Path("rtl").glob(f"{unit}.v")) + sorted(Path("rtl").glob(f"{unit}_*.v"))
    for path in files:
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            code = text.split("//")[0]
            if not code.strip() or SKIP.search(code):
                continue
            for old, new in OPERATORS:
                at = logic_position(code, old)
                if at >= 0 and not (old == " < " and "<=" in code):
                    yield path, number, text, code, old, new, at
                    break


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("--control", type=int, required=True)
    parser.add_argument("--data", type=int, required=True)
    args = parser.parse_args()

    rows = TABLE.read_text().splitlines()[1:] if TABLE.exists() else []
    taken = {(r.split("\t")[2], r.split("\t")[3]) for r in rows}
    next_id = max([int(r.split("\t")[0][1:]) for r in rows] + [0]) + 1

    pool = {"control": [], "data": []}
    for path, number, text, code, old, new, at in candidates(args.unit):
        if (str(path), str(number)) in taken:
            continue
        kind = "control" if CONTROL.search(code) else "data"
        pool[kind].append((path, number, text, old, new, at))

    # Draw the lines with shuf so that the choice is reproducible from the table
    drawn = []
    for kind, count in (("control", args.control), ("data", args.data)):
        lines = [f"{p}:{n}" for p, n, *_ in pool[kind]]
        if len(lines) < count:
            sys.exit(f"draw: only {len(lines)} {kind} lines in {args.unit}")
        source = Path(tempfile.mkstemp()[1])
        source.write_bytes(random.Random(f"{args.unit}-{kind}-{next_id}").randbytes(1 << 16))
        out = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source}"],
            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True).stdout.split()
        source.unlink()
        for key in out:
            entry = next(e for e in pool[kind] if f"{e[0]}:{e[1]}" == key)
            drawn.append((kind, entry))

    with TABLE.open("a") as table:
        if not rows:
            table.write(HEADER)
        for kind, (path, number, text, old, new, at) in drawn:
            mutated = text[:at] + new + text[at + len(old):]
            table.write(f"M{next_id:02d}\t{args.unit}\t{path}\t{number}\t{kind}\t{text}\t{mutated}\tunit/{args.unit}\n")
            print(f"drew M{next_id:02d} {path}:{number} ({kind}) {old.strip()} -> {new.strip() or 'removed'}")
            next_id += 1


if __name__ == "__main__":
    main()
