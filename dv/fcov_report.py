#!/usr/bin/env python3
# Functional coverage report

import argparse
import json
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

from tb.fcov import BINS, FILE_NAME  # noqa: E402


def merge(folders):
    """Sum the bins of every fcov.json below each folder; return the totals and the files read."""
    totals = {name: 0 for name in BINS}
    files = []
    for folder in folders:
        found = sorted(Path(folder).rglob(FILE_NAME))
        if not found:
            raise ValueError("no %s below %s" % (FILE_NAME, folder))
        files += found
    for path in files:
        counts = json.loads(path.read_text())
        for name, count in counts.items():
            if name not in totals:
                raise ValueError("%s: unknown bin %r" % (path, name))
            if not isinstance(count, int) or count < 0:
                raise ValueError("%s: bin %r has count %r" % (path, name, count))
            totals[name] += count
    return totals, files


def main():
    parser = argparse.ArgumentParser(description="Merge the functional coverage bins of a test run.")
    parser.add_argument("run", nargs="+", help="run folders, each searched for %s files" % FILE_NAME)
    args = parser.parse_args()

    missing = [folder for folder in args.run if not Path(folder).is_dir()]
    if missing:
        print("no run folder %s" % ", ".join(missing))
        return 1
    try:
        totals, files = merge(args.run)
    except (OSError, ValueError, AttributeError) as error:
        print("cannot read the coverage files: %s" % error)
        return 1

    # Print every bin, then the ones never hit
    print("functional coverage of %d files in %d run folders" % (len(files), len(args.run)))
    width = max(len(name) for name in BINS)
    for name in BINS:
        print("%-*s %8d" % (width, name, totals[name]))
    missed = [name for name in BINS if not totals[name]]
    print("%d of %d bins hit" % (len(BINS) - len(missed), len(BINS)))
    for name in missed:
        print("never hit: %s" % name)
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
