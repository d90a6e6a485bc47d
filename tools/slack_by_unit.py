"""Worst setup slack by unit from a synthesis endpoint report.

Usage: slack_by_unit.py ENDPOINTS_RPT [DEPTH]. A unit is the endpoint's
instance path cut to DEPTH levels (1 by default). Each line of the report
reads "Endpoint NAME, slack S, from START"; any other nonblank line that
starts with "Endpoint" is an error.
"""

import re
import sys
from collections import defaultdict

LINE = re.compile(r"Endpoint (\S+), slack (-?[0-9.]+), from (\S+)")


def unit_of(name, depth):
    parts = re.split(r"\.(?![^\[]*\])", name.split("/")[0])
    if len(parts) == 1:
        return "(top)"
    return ".".join(parts[:min(depth, len(parts) - 1)])


def main():
    if len(sys.argv) not in (2, 3):
        sys.exit(__doc__)
    depth = int(sys.argv[2]) if len(sys.argv) == 3 else 1
    worst = {}
    failing = defaultdict(int)
    total = 0
    with open(sys.argv[1]) as report:
        for line in report:
            if not line.startswith("Endpoint"):
                continue
            match = LINE.match(line.strip())
            if match is None:
                sys.exit(f"slack_by_unit: unparsed line: {line.strip()}")
            name, slack, start = match.group(1), float(match.group(2)), match.group(3)
            unit = unit_of(name, depth)
            total += 1
            if slack < 0:
                failing[unit] += 1
            if unit not in worst or slack < worst[unit][0]:
                worst[unit] = (slack, name, start)
    if not total:
        sys.exit("slack_by_unit: no endpoint in the report")
    print(f"{'unit':32} {'worst ps':>10} {'failing':>8}  worst path")
    for unit, (slack, name, start) in sorted(worst.items(), key=lambda item: item[1][0]):
        print(f"{unit:32} {slack:10.1f} {failing[unit]:8d}  {start} -> {name}")
    print(f"{total} endpoints read, failing counts among them")


if __name__ == "__main__":
    main()
