#!/usr/bin/env python3
"""Line, branch and cover-property coverage of rtl/ from coverage.dat files.

Exits 1 when the coverage cannot be measured, when a figure is below the
target, when a cover point of the test plan is missing from the data or never
hit, or when an exclusion rule matches no line that carries a coverage point.
"""

import argparse
import fnmatch
import functools
import re
import sys
import xml.etree.ElementTree as ET
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TARGET = 90.0
PLAN_SECTION = "Cover points"


class DataError(Exception):
    pass


# test plan

def read_plan(path):
    """(case, cover points, tests) of each row of the plan's cover point table."""
    text = path.read_text().splitlines()
    for number in range(len(text) - 1):
        if text[number].strip() == PLAN_SECTION and re.fullmatch(r"-{3,}", text[number + 1].strip()):
            break
    else:
        raise DataError(f"{path}: no section '{PLAN_SECTION}'")
    rows, cells = [], None
    for line in text[number + 2:]:
        if re.fullmatch(r"[-=~^]{3,}", line.strip()):
            break
        if line.startswith("   * - "):
            cells = [line[7:].strip()]
            rows.append(cells)
        elif line.startswith("     - ") and cells is not None:
            cells.append(line[7:].strip())
        elif line.startswith("       ") and cells:
            cells[-1] += " " + line.strip()
    plan = []
    for cells in rows[1:]:
        if len(cells) != 3:
            raise DataError(f"{path}: row {cells[0]!r} of '{PLAN_SECTION}' wants three cells")
        points = re.findall(r"``(\w+)``", cells[1])
        if not points:
            raise DataError(f"{path}: row {cells[0]!r} of '{PLAN_SECTION}' names no cover point")
        plan.append((cells[0].replace("``", ""), points, re.findall(r"``(test_\w+)``", cells[2])))
    if not plan:
        raise DataError(f"{path}: section '{PLAN_SECTION}' holds no table rows")
    return plan


# data

POINT = re.compile(r"^C '(.*)' (\d+)$")


def parse_key(text):
    fields = {}
    for item in text.split("\x01"):
        if not item:
            continue
        name, sep, value = item.partition("\x02")
        if not sep:
            raise DataError(f"field without a value: {item!r}")
        fields[name] = value
    for name in ("f", "l", "t", "o"):
        if name not in fields:
            raise DataError(f"point without {name!r}: {text!r}")
    return fields


def line_set(spec, first):
    lines = set()
    for part in (spec or str(first)).split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def source_key(path, roots):
    path = Path(path)
    for root in roots:
        if path.is_relative_to(root):
            return path.relative_to(root).as_posix()
    parts = path.parts
    if "rtl" in parts:
        last = len(parts) - 1 - parts[::-1].index("rtl")
        return Path(*parts[last:]).as_posix()
    return path.as_posix()


def read_points(files, roots):
    """{(file, line, column, type, comment, hierarchy leaf): count} over every file."""
    points = defaultdict(int)
    for path in files:
        text = path.read_text(errors="replace").splitlines()
        if not text or not text[0].startswith("# SystemC::Coverage"):
            raise DataError(f"{path}: not a coverage data file")
        for number, line in enumerate(text[1:], 2):
            if not line.strip():
                continue
            found = POINT.match(line)
            if not found:
                raise DataError(f"{path}:{number}: line not understood: {line[:120]!r}")
            try:
                fields = parse_key(found.group(1))
            except (DataError, ValueError) as exc:
                raise DataError(f"{path}:{number}: {exc}") from None
            key = (source_key(fields["f"], roots), int(fields["l"]), int(fields.get("n", 0)),
                   fields["t"], fields["o"], fields.get("S", ""))
            points[key] += int(found.group(2))
    return points


# exclusions

def read_exclusions(path):
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3:
            raise DataError(f"{path}:{number}: want a file, lines or /pattern/, and a reason")
        pattern, selector, reason = parts
        if re.fullmatch(r"/.+/\.\./.+/", selector):
            first, last = selector[1:-1].split("/../", 1)
            try:
                matcher = (re.compile(first), re.compile(last))
            except re.error as exc:
                raise DataError(f"{path}:{number}: bad pattern: {exc}") from None
        elif selector.startswith("/") and selector.endswith("/") and len(selector) > 2:
            try:
                matcher = re.compile(selector[1:-1])
            except re.error as exc:
                raise DataError(f"{path}:{number}: bad pattern: {exc}") from None
        elif re.fullmatch(r"\d+(-\d+)?", selector):
            low, _, high = selector.partition("-")
            matcher = range(int(low), int(high or low) + 1)
        else:
            raise DataError(f"{path}:{number}: bad selector {selector!r}")
        rules.append(dict(where=f"{path.name}:{number}", files=pattern, matcher=matcher,
                          reason=reason, used=0, points=0))
    return rules


def block_lines(source, first, last):
    """Lines from each match of first through the next match of last."""
    lines, inside = [], False
    for number, text in enumerate(source, 1):
        if not inside and first.search(text):
            inside = True
        if inside:
            lines.append(number)
            if last.search(text) and len(lines) > 0:
                inside = False
    return lines


def excluded_lines(rules, name, source, pointed):
    lines = set()
    for rule in rules:
        if not fnmatch.fnmatch(name, rule["files"]):
            continue
        if isinstance(rule["matcher"], range):
            hit = [n for n in rule["matcher"] if n <= len(source)]
        elif isinstance(rule["matcher"], tuple):
            hit = block_lines(source, *rule["matcher"])
        else:
            hit = [n for n, text in enumerate(source, 1) if rule["matcher"].search(text)]
        rule["used"] += len(hit)
        rule["points"] += len(pointed.intersection(hit))
        lines.update(hit)
    return lines


# figures

def is_branch(kind, comment):
    return kind == "branch" or (kind == "line" and comment != "block")


def summarize(points, rules, source_root):
    files = defaultdict(lambda: dict(lines={}, branches={}, excluded=set()))
    users = defaultdict(int)
    for (name, line, column, kind, comment, spec), count in points.items():
        if kind == "user":
            users[(name, line, comment)] += count
            continue
        if not name.startswith("rtl/"):
            continue
        entry = files[name]
        for number in line_set(spec, line):
            entry["lines"][number] = max(entry["lines"].get(number, 0), count)
        if is_branch(kind, comment):
            branch = (line, column, comment)
            entry["branches"][branch] = entry["branches"].get(branch, 0) + count
    for name, entry in files.items():
        source = source_lines(source_root, name)
        if not source:
            raise DataError(f"the source {source_root / name} of the coverage data is missing")
        entry["source"] = source
        pointed = set(entry["lines"]) | {branch[0] for branch in entry["branches"]}
        skip = excluded_lines(rules, name, source, pointed)
        entry["excluded"] = skip
        entry["lines"] = {n: c for n, c in entry["lines"].items() if n not in skip}
        entry["branches"] = {b: c for b, c in entry["branches"].items() if b[0] not in skip}
    return files, users


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figures(entry):
    lines = entry["lines"].values()
    branches = entry["branches"].values()
    return (sum(1 for c in lines if c), len(lines), sum(1 for c in branches if c), len(branches))


def unit_of(name):
    stem = Path(name).stem.removeprefix("jtg_")
    folder = Path(name).parent.name
    return folder if folder != "rtl" else stem.split("_")[0]


def print_table(title, rows):
    print(f"{title:<34} {'lines':>15} {'branches':>15}")
    for name, (lh, lt, bh, bt) in rows:
        print(f"{name:<34} {lh:>5}/{lt:<5} {percent(lh, lt):5.1f}% {bh:>5}/{bt:<5} {percent(bh, bt):5.1f}%")


@functools.lru_cache(maxsize=None)
def source_lines(source_root, name):
    path = source_root / name
    return path.read_text(errors="replace").splitlines() if path.is_file() else []


def cover_hits(users, name):
    """Hits of the cover property NAME summed over its instances, None if not built."""
    found = [count for (file, line, comment), count in users.items() if comment == name]
    return sum(found) if found else None


def test_outcomes(junit):
    outcomes = defaultdict(list)
    if junit is None or not junit.is_file():
        return outcomes
    for case in ET.parse(junit).getroot().iter("testcase"):
        found = re.search(r"\[(?:unit/)?(test_\w+)-", case.get("name", ""))
        if found:
            bad = case.find("failure") is not None or case.find("error") is not None
            outcomes[found.group(1)].append(not bad)
    return outcomes


def write_uncovered(path, files):
    with open(path, "w") as out:
        for name in sorted(files):
            entry = files[name]
            source = entry["source"]
            for number in sorted(n for n, c in entry["lines"].items() if not c):
                text = source[number - 1].strip() if number <= len(source) else ""
                out.write(f"{name}:{number}: line: {text}\n")
            for (line, column, comment), count in sorted(entry["branches"].items()):
                if not count:
                    text = source[line - 1].strip() if line <= len(source) else ""
                    out.write(f"{name}:{line}:{column}: {comment}: {text}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("data", nargs="+", type=Path, help="coverage.dat files or folders")
    parser.add_argument("--source-root", type=Path, default=ROOT,
                        help="folder holding the rtl/ that was built")
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv/coverage_exclusions.txt")
    parser.add_argument("--plan", type=Path, default=ROOT / "doc/testplan.rst",
                        help="test plan whose cover point table is checked")
    parser.add_argument("--junit", type=Path, help="results of the coverage run")
    parser.add_argument("--uncovered", type=Path, help="write every uncovered line and branch here")
    args = parser.parse_args()
    source_root = args.source_root.resolve()

    try:
        data = []
        for item in args.data:
            data += sorted(item.rglob("coverage.dat")) if item.is_dir() else [item]
        if not data:
            raise DataError("no coverage.dat found")
        plan = read_plan(args.plan)
        rules = read_exclusions(args.exclusions) if args.exclusions.is_file() else []
        points = read_points(data, [source_root, ROOT])
        files, users = summarize(points, rules, source_root)
        if not files:
            raise DataError("no coverage point in rtl/")
    except (DataError, OSError, ValueError) as exc:
        print(f"coverage: cannot measure: {exc}", file=sys.stderr)
        return 1
    misses = []

    # per file and per unit
    rows = [(name, figures(files[name])) for name in sorted(files)]
    print(f"coverage: {len(data)} data files, {len(points)} points")
    print_table("file", [(name.removeprefix("rtl/"), row) for name, row in rows])
    units = defaultdict(lambda: [0, 0, 0, 0])
    for name, row in rows:
        units[unit_of(name)] = [a + b for a, b in zip(units[unit_of(name)], row)]
    print()
    print_table("unit", sorted(units.items()))
    total = [sum(column) for column in zip(*(row for _, row in rows))]
    print_table("", [("total", total)])

    # exclusions
    print()
    excluded = sum(len(files[n]["excluded"]) for n in files)
    print(f"exclusions: {len(rules)} rules, {excluded} lines")
    for rule in rules:
        if not rule["used"]:
            misses.append(f"exclusion {rule['where']} matches no line of {rule['files']} "
                          "in the coverage data")
        elif not rule["points"]:
            misses.append(f"exclusion {rule['where']} matches {rule['used']} lines of "
                          f"{rule['files']}, none with a coverage point")

    # test plan
    print()
    outcomes = test_outcomes(args.junit)
    width = max(len(item) for item, _, _ in plan)
    print(f"{'test plan item':<{width}} {'cover hits':>12}  tests")
    for item, refs, tests in plan:
        hits = [cover_hits(users, ref) for ref in refs]
        shown = "/".join("-" if h is None else str(h) for h in hits)
        passed = []
        for test in tests:
            runs = outcomes.get(test)
            if runs:
                passed.append(f"{test} {'passed' if all(runs) else 'FAILED'}")
        print(f"{item:<{width}} {shown:>12}  {', '.join(passed) or '-'}")
        for ref, hit in zip(refs, hits):
            if hit is None:
                misses.append(f"cover point {ref} ({item}) is not in the coverage data")
            elif not hit:
                misses.append(f"cover point {ref} ({item}) was never hit")
    built = len(users)
    planned = sum(len(refs) for _, refs, _ in plan)
    print(f"cover properties: {sum(1 for c in users.values() if c)} of {built} hit"
          + ("" if built else " (none built)") + f", {planned} in the test plan")

    if args.uncovered:
        write_uncovered(args.uncovered, files)

    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    for label, value in (("lines", line_pct), ("branches", branch_pct)):
        if value < TARGET:
            misses.append(f"{label} {value:.1f}% below the {TARGET:.0f}% target")
    print(f"coverage: lines {line_pct:.1f}%, branches {branch_pct:.1f}% (target {TARGET:.0f}%)")
    for miss in misses:
        print(f"coverage: miss: {miss}")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
