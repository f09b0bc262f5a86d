#!/usr/bin/env python3
"""Synthesis summary"""

import argparse
import collections
import os
import sys

PATH_COUNT = 10


class ReportError(Exception):
    pass


def read_table(folder, name, header, numeric, allow_empty=False):
    path = os.path.join(folder, name)
    if not os.path.isfile(path):
        raise ReportError(f"{path} is missing")
    with open(path) as handle:
        lines = handle.read().splitlines()
    if not lines or lines[0].split("\t") != header:
        raise ReportError(f"{path}: header is not {' '.join(header)}")
    rows = []
    for number, line in enumerate(lines[1:], start=2):
        fields = line.split("\t")
        if len(fields) != len(header):
            raise ReportError(f"{path}:{number}: expected {len(header)} fields: {line}")
        row = dict(zip(header, fields))
        for column in numeric:
            try:
                row[column] = float(row[column])
            except ValueError:
                raise ReportError(f"{path}:{number}: {column} is not a number: {line}")
        rows.append(row)
    if not rows and not allow_empty:
        raise ReportError(f"{path} has no rows")
    return rows


def read_timing(folder):
    rows = read_table(folder, "timing.tsv", ["item", "name", "value"], ["value"])
    clocks = [(row["name"], row["value"]) for row in rows if row["item"] == "clock"]
    figures = {row["item"]: row["value"] for row in rows if row["item"] != "clock"}
    for item in ("worst_slack", "total_negative_slack", "estimate_worst_slack", "endpoints"):
        if item not in figures:
            raise ReportError(f"timing.tsv has no {item}")
    if len(clocks) != 1:
        raise ReportError(f"timing.tsv names {len(clocks)} clocks, expected one")
    return clocks[0], figures


def is_number(text):
    try:
        float(text)
    except ValueError:
        return False
    return True


def print_table(header, rows):
    widths = [max(len(str(cell)) for cell in column) for column in zip(header, *rows)]
    numeric = [all(is_number(str(row[index])) or row[index] == "-" for row in rows)
               for index in range(len(header))]
    for row in [header] + rows:
        cells = [str(cell).rjust(width) if right else str(cell).ljust(width)
                 for cell, width, right in zip(row, widths, numeric)]
        print("  " + "  ".join(cells).rstrip())


def summarize(folder):
    units = read_table(folder, "units.tsv",
                       ["instance", "unit", "cells", "registers", "macros", "area"],
                       ["cells", "registers", "macros", "area"])
    macros = read_table(folder, "macros.tsv", ["instance", "cell", "owner"], [], allow_empty=True)
    endpoints = read_table(folder, "endpoints.tsv",
                           ["slack", "endpoint", "endpoint_instance", "startpoint",
                            "startpoint_instance"], ["slack"])
    (clock, period), figures = read_timing(folder)
    unit_of = {row["instance"]: row["unit"] for row in units}
    if len(macros) != sum(row["macros"] for row in units):
        raise ReportError("macros.tsv does not match the macro counts of units.tsv")
    for row in macros:
        if row["owner"] not in unit_of:
            raise ReportError(f"macro {row['instance']} lies in no counted instance")
    if len(endpoints) != figures["endpoints"]:
        raise ReportError("endpoints.tsv does not hold every timed endpoint")
    if abs(min(row["slack"] for row in endpoints) - figures["worst_slack"]) > 0.1:
        raise ReportError("endpoints.tsv does not agree with the worst slack of timing.tsv")

    # Name the design and its clock
    top = unit_of.get("-", os.path.basename(os.path.normpath(folder)))
    print(f"synthesis of {top}, clock {clock} at {period:.0f} ps ({1e6 / period:.1f} MHz)")

    # Find the worst slack of each unit by its endpoints
    unit_slack = {}
    for row in endpoints:
        unit = unit_of.get(row["endpoint_instance"])
        if unit is None:
            raise ReportError(f"endpoint {row['endpoint']} lies in no counted instance")
        unit_slack[unit] = min(unit_slack.get(unit, row["slack"]), row["slack"])

    # Sum cells per unit over its instances
    totals = collections.OrderedDict()
    for row in sorted(units, key=lambda row: row["unit"]):
        entry = totals.setdefault(row["unit"], [0, 0, 0, 0, 0.0])
        entry[0] += 1
        for index, column in enumerate(("cells", "registers", "macros", "area"), start=1):
            entry[index] += row[column]
    table = []
    for unit, (instances, cells, registers, macro_count, area) in totals.items():
        slack = f"{unit_slack[unit]:.1f}" if unit in unit_slack else "-"
        table.append([unit, instances, int(cells), int(registers), int(macro_count),
                      f"{area:.1f}", slack])
    table.append(["total", sum(row[1] for row in table), sum(row[2] for row in table),
                  sum(row[3] for row in table), sum(row[4] for row in table),
                  f"{sum(float(row[5]) for row in table):.1f}", f"{figures['worst_slack']:.1f}"])
    print("\ncells per unit")
    if len(totals) > 1:
        print(f"  The row of {top} holds the logic outside the kept units.")
    print_table(["unit", "instances", "cells", "flops", "macros", "area um2", "worst slack ps"],
                table)

    # List macros per unit
    print("\nmacros")
    if macros:
        groups = collections.Counter((unit_of[row["owner"]], row["cell"]) for row in macros)
        print_table(["unit", "macro", "count"],
                    [[unit, cell, count] for (unit, cell), count in sorted(groups.items())])
    else:
        print("  none")

    # Print slack at the given period
    failing = sum(1 for row in endpoints if row["slack"] < 0)
    print("\ntiming at the given period")
    print_table(["figure", "value"], [
        ["worst slack of the netlist, ideal clock (ps)", f"{figures['worst_slack']:.1f}"],
        ["total negative slack (ps)", f"{figures['total_negative_slack']:.1f}"],
        ["failing endpoints", failing],
        ["timed endpoints", len(endpoints)],
        ["worst slack of the layout estimate (ps)", f"{figures['estimate_worst_slack']:.1f}"],
    ])

    # List the worst paths
    print(f"\n{PATH_COUNT} worst paths")
    ranked = sorted(endpoints, key=lambda row: row["slack"])[:PATH_COUNT]
    print_table(["slack ps", "startpoint", "endpoint"],
                [[f"{row['slack']:.1f}", row["startpoint"], row["endpoint"]] for row in ranked])
    return figures["worst_slack"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", help="folder with the synthesis tables")
    args = parser.parse_args()
    try:
        worst_slack = summarize(args.folder)
    except ReportError as error:
        print(f"report: {error}", file=sys.stderr)
        return 2
    if worst_slack < 0:
        print(f"\nreport: the clock is missed by {-worst_slack:.1f} ps")
        return 1
    print("\nreport: the clock is met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
