#!/usr/bin/env python3
# =============================================================================
# points.py : cover point counts of the top-level runs
# =============================================================================

import argparse
import sys
from collections import defaultdict
from pathlib import Path

from report import CoverageError, cover_label, testplan_points

POINTS_FILE = "cover_points.txt"


def read_counts(folders):
    """Counts by build folder and point label, and the runs counted."""
    counts = defaultdict(lambda: defaultdict(int))
    found = sorted(path for folder in folders for path in folder.glob(f"*/{POINTS_FILE}"))
    for path in found:
        folder = path.parent.parent.name
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            fields = text.split()
            if len(fields) != 2 or not fields[1].isdigit():
                raise CoverageError(f"{path}:{number}: unreadable line {text!r}")
            counts[folder][fields[0]] += int(fields[1])
    return counts, found


def report(opts):
    counts, found = read_counts(opts.folders)
    if not found:
        raise CoverageError(f"no {POINTS_FILE} in {', '.join(map(str, opts.folders))}")
    folders = sorted(counts)
    names = testplan_points(opts.testplan)

    width = max(12, *(len(f) for f in folders))
    print(f"Cover points of the test plan, cycles hit in {len(found)} top-level runs")
    print(f"{'cover point':<20}" + "".join(f"{f:>{width + 2}}" for f in folders) + f"{'total':>12}")
    print("-" * (20 + (width + 2) * len(folders) + 12))
    missing, zero = [], []
    for name in names:
        label = cover_label(name)
        if not any(label in counts[f] for f in folders):
            missing.append(name)
            continue
        total = sum(counts[f][label] for f in folders)
        print(f"{name:<20}" + "".join(f"{counts[f][label]:>{width + 2}}" for f in folders)
              + f"{total:>12}")
        if not total:
            zero.append(name)
    if missing:
        raise CoverageError(f"no count of {', '.join(missing)} in any run")
    known = {cover_label(name) for name in opts.known}
    listed = [name for name in zero if cover_label(name) in known]
    if listed:
        print(f"never hit, listed in the known issues: {', '.join(listed)}")
    zero = [name for name in zero if cover_label(name) not in known]
    if zero and opts.rule:
        raise CoverageError(f"never hit: {', '.join(zero)}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folders", type=Path, nargs="+", help="run folders of the builds counted")
    parser.add_argument("--testplan", type=Path, required=True,
                        help="test plan whose section 5 lists the cover points")
    parser.add_argument("--no-rule", dest="rule", action="store_false",
                        help="list the counts without failing on a point never hit")
    parser.add_argument("--known", action="append", default=[], metavar="POINT",
                        help="a point never hit that the known issues list, reported without failing")
    opts = parser.parse_args()
    try:
        report(opts)
    except (CoverageError, OSError) as error:
        print(f"cover points: FAIL: {error}", file=sys.stderr)
        return 1
    print("cover points: PASS" if opts.rule else "cover points: listed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
