#!/usr/bin/env python3
"""Figures of one layout from the flow's reports, and whether it meets its targets.

Usage: pnr_report.py LAYOUT_DIR DESIGN

Reads reports/asap7/DESIGN/base/ under LAYOUT_DIR: 6_figures.rpt (written by
the final report hook of syn/), 6_finish.rpt and 5_route_drc.rpt. Exits 1 on a
missing report or section, a line it cannot read, or a missed target.
"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text(errors="replace")


def sections(text, path):
    """Sections of a report whose headers are '== NAME' lines."""
    found = {}
    name = None
    for line in text.splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            found[name] = []
        elif name is not None:
            found[name].append(line)
    if not found:
        raise ReportError(f"{path}: no sections")
    return found


def section(found, name, path):
    if name not in found:
        raise ReportError(f"{path}: no section '{name}'")
    return "\n".join(found[name])


def worst_slack(text, where):
    if "No paths found" in text:
        raise ReportError(f"{where}: no path was timed")
    slacks = re.findall(r"^\s*(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)", text, re.M)
    if len(slacks) != 1:
        raise ReportError(f"{where}: expected one slack line, found {len(slacks)}")
    return float(slacks[0][0])


def path_ends(text):
    start = re.search(r"^Startpoint: (\S+)", text, re.M)
    end = re.search(r"^Endpoint: (\S+)", text, re.M)
    return (start.group(1) if start else "?"), (end.group(1) if end else "?")


def cell_figures(found, path):
    area_text = section(found, "area", path)
    area = re.search(r"^Design area (\d+(?:\.\d+)?) um\^2 (\d+(?:\.\d+)?)% utilization", area_text, re.M)
    if not area:
        raise ReportError(f"{path}: section 'area' has no design area line")
    usage = section(found, "cell usage", path)
    counts = {}
    for line in usage.splitlines():
        row = re.match(r"^\s+(\S.*?)\s+(\d+)\s+(\d+(?:\.\d+)?)\s*$", line)
        if row:
            counts[row.group(1)] = int(row.group(2))
    if "Total" not in counts:
        raise ReportError(f"{path}: section 'cell usage' has no total")
    # fill and tap cells hold no logic
    cells = counts["Total"] - counts.get("Fill cell", 0) - counts.get("Tap cell", 0)
    return cells, float(area.group(1)), float(area.group(2))


def routing_figures(found, path):
    text = section(found, "routing", path)
    nets = re.search(r"^signal nets (\d+)$", text, re.M)
    unrouted = re.search(r"^unrouted nets (\d+)$", text, re.M)
    if not nets or not unrouted:
        raise ReportError(f"{path}: section 'routing' lacks its counts")
    return int(nets.group(1)), int(unrouted.group(1))


def drc_count(path):
    text = read(path)
    count = len(re.findall(r"^\s*violation type:", text, re.M))
    if text.strip() and count == 0:
        raise ReportError(f"{path}: not empty, yet no violation could be read")
    return count


def finish_sections(path):
    text = read(path)
    for name in ("finish report_worst_slack", "finish setup_violation_count",
                 "finish hold_violation_count"):
        if not re.search(rf"^{re.escape(name)}$", text, re.M):
            raise ReportError(f"{path}: no section '{name}'")


def main(argv):
    if len(argv) != 3:
        print(__doc__.strip().splitlines()[2], file=sys.stderr)
        return 2
    layout, design = Path(argv[1]), argv[2]
    reports = layout / "reports" / "asap7" / design / "base"
    figures_path = reports / "6_figures.rpt"
    misses = []
    try:
        finish_sections(reports / "6_finish.rpt")
        found = sections(read(figures_path), figures_path)
        cells, area, utilization = cell_figures(found, figures_path)
        nets, unrouted = routing_figures(found, figures_path)
        drc = drc_count(reports / "5_route_drc.rpt")
        print(f"{design}: {cells} cells, {area:.0f} um2 ({utilization:.0f}% of the core)")
        for corner in CORNERS:
            for check in CHECKS:
                text = section(found, f"{corner} {check}", figures_path)
                slack = worst_slack(text, f"{figures_path}: {corner} {check}")
                start, end = path_ends(text)
                print(f"{design}: {corner} worst {check} slack {slack:.1f} ps ({start} to {end})")
                if slack < 0:
                    misses.append(f"{corner} {check} slack {slack:.1f} ps")
        print(f"{design}: {drc} router DRC violations, {unrouted} of {nets} signal nets unrouted")
    except ReportError as error:
        print(f"pnr report: {error}", file=sys.stderr)
        return 1
    if drc:
        misses.append(f"{drc} DRC violations")
    if unrouted:
        misses.append(f"{unrouted} unrouted nets")
    if misses:
        print(f"{design}: MISSED: {', '.join(misses)}")
        return 1
    print(f"{design}: met (every net routed, no DRC violation, no negative setup, hold, "
          "recovery or removal slack at WC and BC)")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
