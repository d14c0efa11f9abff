#!/usr/bin/env python3
"""Print the sign-off figures of layout runs and fail on any miss.

Each argument is the work folder of one run of the flow, named after the run.
"""

import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"

SLACK_LINE = re.compile(r"^(\S+)\s+(-?\d+(?:\.\d+)?)$")
DRC_LINE = re.compile(r"^(violation type:|srcs:|comment:|bbox\s*=|congestion information)")


class ReportError(Exception):
    pass


def read_corners(path):
    """Cells, area, unrouted nets, and setup and hold slack by corner."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    figures = {}
    slacks = {}
    section = None
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or set(line) == {"-"}:
            continue
        words = line.split()
        if words[0] == "cells" and len(words) == 2:
            figures["cells"] = int(words[1])
        elif words[0] == "area" and len(words) == 2:
            figures["area"] = float(words[1])
        elif words[:2] == ["unrouted", "nets"] and len(words) == 3:
            figures["unrouted"] = int(words[2])
        elif words[0] in ("setup", "hold") and len(words) == 2:
            section = (words[1], words[0])
            slacks[section] = None
        elif words == ["Group", "Slack"] and section:
            continue
        elif section and SLACK_LINE.match(line):
            slack = float(SLACK_LINE.match(line).group(2))
            if slacks[section] is None or slack < slacks[section]:
                slacks[section] = slack
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    for name in ("cells", "area", "unrouted"):
        if name not in figures:
            raise ReportError(f"{path}: no {name} line")
    if not slacks:
        raise ReportError(f"{path}: no slack section")
    for (corner, check), slack in slacks.items():
        if slack is None:
            raise ReportError(f"{path}: no {check} slack at corner {corner}")
    return figures, slacks


def count_drc(path):
    """Violations in the detailed router's report."""
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    count = 0
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line:
            continue
        if not DRC_LINE.match(line):
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
        if line.startswith("violation type:"):
            count += 1
    return count


def main(folders):
    if not folders:
        print("no layout runs given")
        return 1
    failed = set()
    print(f"{'run':<10} {'corner':<6} {'cells':>8} {'area um2':>10} {'setup ps':>9} "
          f"{'hold ps':>9} {'unrouted':>8} {'drc':>5}")
    for folder in map(Path, folders):
        run = folder.name
        reports = folder / "reports" / PLATFORM / run / VARIANT
        try:
            figures, slacks = read_corners(reports / "6_corners.rpt")
            drc = count_drc(reports / "5_route_drc.rpt")
        except ReportError as error:
            print(f"FAIL {run}: {error}")
            failed.add(run)
            continue
        corners = sorted({corner for corner, _ in slacks})
        for corner in corners:
            setup = slacks.get((corner, "setup"))
            hold = slacks.get((corner, "hold"))
            if setup is None or hold is None:
                print(f"FAIL {run}: corner {corner} lacks a setup or hold section")
                failed.add(run)
                continue
            print(f"{run:<10} {corner:<6} {figures['cells']:>8} {figures['area']:>10.1f} "
                  f"{setup:>9.2f} {hold:>9.2f} {figures['unrouted']:>8} {drc:>5}")
            if setup < 0 or hold < 0:
                print(f"FAIL {run}: negative slack at corner {corner}")
                failed.add(run)
        if figures["unrouted"] or drc:
            print(f"FAIL {run}: {figures['unrouted']} unrouted nets, {drc} violations")
            failed.add(run)
    print(f"{len(folders) - len(failed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
