#!/usr/bin/env python3
"""Layout summary"""

import argparse
import os
import re
import sys

CORNERS = ("WC", "BC")
COUNTS = ("cells", "macros", "signal_nets", "routed_nets")


class ReportError(Exception):
    pass


def run_folder(folder, run, kind):
    return os.path.join(folder, run, kind, "asap7", run, "base")


def read_lines(path):
    if not os.path.isfile(path):
        raise ReportError(f"{path} is missing")
    with open(path) as handle:
        return handle.read().splitlines()


def read_figures(path):
    figures = {"slack": {}}
    for number, line in enumerate(read_lines(path), start=1):
        fields = line.split()
        try:
            if len(fields) == 2 and fields[0] in COUNTS:
                figures[fields[0]] = int(fields[1])
            elif len(fields) == 2 and fields[0] == "area":
                figures["area"] = float(fields[1])
            elif len(fields) == 5 and fields[0] == "slack" and fields[2] in ("max", "min"):
                figures["slack"][(fields[1], fields[2])] = (float(fields[3]), float(fields[4]))
            else:
                raise ValueError
        except ValueError:
            raise ReportError(f"{path}:{number}: line not understood: {line}")
    for name in COUNTS + ("area",):
        if name not in figures:
            raise ReportError(f"{path} has no {name}")
    for corner in CORNERS:
        for side in ("max", "min"):
            if (corner, side) not in figures["slack"]:
                raise ReportError(f"{path} has no {side} slack at corner {corner}")
    return figures


# The router lists each violation as a type line followed by its sources and box
def count_violations(path):
    violations = 0
    for number, line in enumerate(read_lines(path), start=1):
        text = line.strip()
        if text.startswith("violation type:"):
            violations += 1
        elif text and not re.match(r"(srcs:|bbox\s*=|comment:|layer\s)", text):
            raise ReportError(f"{path}:{number}: line not understood: {line}")
    return violations


def read_wall_time(folder, run):
    lines = read_lines(os.path.join(folder, run, "wall_seconds"))
    if len(lines) != 1 or not lines[0].strip().isdigit():
        raise ReportError(f"{os.path.join(folder, run, 'wall_seconds')} holds no time in seconds")
    return int(lines[0])


def summarize(folder, run):
    reports = run_folder(folder, run, "reports")
    figures = read_figures(os.path.join(reports, "6_figures.rpt"))
    figures["drc"] = count_violations(os.path.join(reports, "5_route_drc.rpt"))
    figures["wall"] = read_wall_time(folder, run)
    return figures


def problems_of(run, figures):
    problems = []
    if figures["routed_nets"] != figures["signal_nets"]:
        unrouted = figures["signal_nets"] - figures["routed_nets"]
        problems.append(f"{run}: {unrouted} nets are not routed")
    if figures["drc"]:
        problems.append(f"{run}: {figures['drc']} router DRC violations")
    for (corner, side), (worst, _) in sorted(figures["slack"].items()):
        if worst < 0:
            check = "setup" if side == "max" else "hold"
            problems.append(f"{run}: {check} slack at {corner} is {worst:.1f} ps")
    return problems


def print_table(header, rows):
    widths = [max(len(str(cell)) for cell in column) for column in zip(header, *rows)]
    for row in [header] + rows:
        cells = [str(cell).ljust(width) if index == 0 else str(cell).rjust(width)
                 for index, (cell, width) in enumerate(zip(row, widths))]
        print("  " + "  ".join(cells).rstrip())


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--folder", required=True, help="folder with one subfolder per run")
    parser.add_argument("runs", nargs="+", help="run names")
    args = parser.parse_args()

    # Read every run before judging any
    results = {}
    errors = []
    for run in args.runs:
        print(f"report: reading {run}")
        try:
            results[run] = summarize(args.folder, run)
        except ReportError as error:
            errors.append(str(error))

    # Print size, routing and time
    if results:
        print("\nsize and routing")
        print_table(["run", "cells", "macros", "area um2", "routed nets", "DRC", "wall s"],
                    [[run, f["cells"], f["macros"], f"{f['area']:.1f}",
                      f"{f['routed_nets']}/{f['signal_nets']}", f["drc"], f["wall"]]
                     for run, f in results.items()])

        # Print slack per corner
        print("\nslack in ps, worst and total negative")
        rows = []
        for run, f in results.items():
            for corner in CORNERS:
                setup_worst, setup_total = f["slack"][(corner, "max")]
                hold_worst, hold_total = f["slack"][(corner, "min")]
                rows.append([run, corner, f"{setup_worst:.1f}", f"{setup_total:.1f}",
                             f"{hold_worst:.1f}", f"{hold_total:.1f}"])
        print_table(["run", "corner", "setup worst", "setup total", "hold worst", "hold total"],
                    rows)

    # Judge the runs
    problems = [problem for run, f in results.items() for problem in problems_of(run, f)]
    for error in errors:
        print(f"report: {error}", file=sys.stderr)
    for problem in problems:
        print(f"report: {problem}")
    if errors:
        return 2
    if problems:
        return 1
    print(f"\nreport: {len(results)} runs routed with no DRC violation and no negative slack")
    return 0


if __name__ == "__main__":
    sys.exit(main())
