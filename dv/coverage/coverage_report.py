#!/usr/bin/env python3
"""Merge Verilator coverage data and report the RTL's line and branch figures."""

import argparse
import glob
import os
import re
import subprocess
import sys

# Arms of a decision, whatever kind of point Verilator files them under
BRANCH_COMMENTS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}


class CoverageError(Exception):
    pass


PREFIX = "coverage"


def say(text):
    print(f"{PREFIX}: {text}", flush=True)


def parse_lines(text):
    """Expand Verilator's line list, such as '4-5,9'."""
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        else:
            lines.add(int(part))
    return lines


def read_data(path):
    """Read a coverage file into (keys, count) pairs, refusing any line it can't parse."""
    points = []
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", line)
            if not match:
                raise CoverageError(f"{path}:{number}: unparsed line: {line[:80]!r}")
            keys = {}
            for field in match.group(1).split("\x01"):
                if not field:
                    continue
                if "\x02" not in field:
                    raise CoverageError(f"{path}:{number}: unparsed field {field!r}")
                key, value = field.split("\x02", 1)
                keys[key] = value
            for key in ("f", "l", "t"):
                if key not in keys:
                    raise CoverageError(f"{path}:{number}: point without '{key}'")
            points.append((keys, int(match.group(2))))
    return points


# One point of a data file, with the keys that every point needs checked separately
DATA_LINE = re.compile(r"C '(?:\x01[^\x01\x02]+\x02[^\x01]*)+' \d+\n?")
NEEDED_KEYS = ("\x01f\x02", "\x01l\x02", "\x01t\x02")


def check_data(path):
    """Refuse a run's data file with a line that can't be read.

    The merge tool drops such lines without a word, so every input is checked before the merge.
    """
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            if line == "\n" or line.startswith("#"):
                continue
            if not DATA_LINE.fullmatch(line) or not all(key in line for key in NEEDED_KEYS):
                raise CoverageError(f"{path}:{number}: unparsed line: {line.rstrip()[:80]!r}")


def read_exclusions(path):
    """Read 'file place reason' lines.

    The place is a line or range (N or N-M), which may end in @PATTERN that line N must match,
    or re:PATTERN for every line that matches.
    """
    exclusions = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split(None, 2)
            if len(words) < 3 or not words[2].strip():
                raise CoverageError(f"{path}:{number}: an exclusion needs file, place and reason")
            file_name, where, reason = words
            span = re.fullmatch(r"(\d+)(?:-(\d+))?(?:@(.+))?", where)
            if where.startswith("re:"):
                place = ("pattern", re.compile(where[3:]))
            elif span:
                first, last, anchor = span.groups()
                place = ("range", (int(first), int(last or first),
                                   re.compile(anchor) if anchor else None))
            else:
                raise CoverageError(f"{path}:{number}: can't read the place {where!r}")
            exclusions.append({"file": file_name, "place": place, "reason": reason,
                               "where": where, "line": number, "used": 0})
    return exclusions


def excluded_lines(exclusions, file_name, source):
    """Source lines of one file taken out by the exclusions."""
    lines = set()
    for exclusion in exclusions:
        if exclusion["file"] != file_name:
            continue
        kind, value = exclusion["place"]
        if kind == "range":
            first, last, anchor = value
            if last > len(source) or (anchor and not anchor.search(source[first - 1])):
                raise CoverageError(f"exclusion {file_name} {exclusion['where']} no longer fits "
                                    "the source; move it to the lines it means")
            found = set(range(first, last + 1))
        else:
            found = {number for number, text in enumerate(source, 1) if value.search(text)}
        if found:
            exclusion["used"] += len(found)
        lines |= found
    return lines


def select_runs(data_dir, log_dirs):
    """Keep the data of runs whose log shows a pass."""
    chosen, dropped = [], []
    for data in sorted(glob.glob(os.path.join(data_dir, "*.dat"))):
        match = re.fullmatch(r"([^.]+)\.(([^.]+)\.\d+)\.dat", os.path.basename(data))
        if not match or match.group(1) not in log_dirs:
            raise CoverageError(f"{data} is not named LABEL.TEST.SEED.dat with a known label")
        label, test_seed, test = match.groups()
        log = os.path.join(log_dirs[label], f"{test_seed}.log")
        passed = False
        if os.path.exists(log):
            with open(log, errors="replace") as handle:
                passed = re.search(rf"^PASS {re.escape(test)}\s*$", handle.read(), re.M)
        (chosen if passed else dropped).append(data)

    # Refuse a passing run that left no data
    for label, log_dir in log_dirs.items():
        for log in sorted(glob.glob(os.path.join(log_dir, "*.log"))):
            test_seed = os.path.basename(log)[:-4]
            data = os.path.join(data_dir, f"{label}.{test_seed}.dat")
            with open(log, errors="replace") as handle:
                passed = re.search(r"^PASS \S+\s*$", handle.read(), re.M)
            if passed and data not in chosen:
                raise CoverageError(f"{log} passed but left no coverage data")
    return chosen, dropped


def read_file_list(path):
    """Source files of a file list, without its options and comments."""
    with open(path) as handle:
        return [line.strip() for line in handle
                if line.strip() and not line.strip().startswith(("+", "-", "#", "//"))]


def point_name(file_name, line):
    """Name a cover point by its label, or by its text where it has none."""
    with open(file_name, errors="replace") as handle:
        source = handle.read().split("\n")
    above = source[line - 2].strip() if line > 1 else ""
    if re.fullmatch(r"\w+\s*:", above):
        return above.rstrip(": ")
    text = source[line - 1].strip()
    return re.sub(r"^cover property \(@\(posedge clk\)\s*(rst_n &&)?\s*", "", text)[:70]


def checker_points(list_path):
    """Every labelled cover property of the checkers in a file list, as (file, label)."""
    points = set()
    files = read_file_list(list_path)
    if not files:
        raise CoverageError(f"no checker sources in {list_path}")
    for file_name in files:
        with open(file_name, errors="replace") as handle:
            source = handle.read().split("\n")
        for number, text in enumerate(source, 1):
            if not re.match(r"\s*cover\s+property\b", text):
                continue
            label = point_name(file_name, number)
            if not re.fullmatch(r"\w+", label):
                raise CoverageError(f"{file_name}:{number}: a cover property without a label")
            points.add((file_name, label))
    return points


def plan_lines(path):
    """Lines on which the plan file opens a cover property."""
    with open(path, errors="replace") as handle:
        return {number for number, text in enumerate(handle, 1)
                if re.match(r"\s*cover\s+property\b", text)}


def read_known_misses(path):
    """Read 'label reason' lines, refusing a line without a reason."""
    known = {}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.split("#", 1)[0].strip()
            if not text:
                continue
            label, _, reason = text.partition(" ")
            if not reason.strip():
                raise CoverageError(f"{path}:{number}: known miss {label} gives no reason")
            known[label] = reason.strip()
    return known


def group_misses(misses, gap=3):
    """Join missed lines that lie close together into groups."""
    groups = []
    for file_name in sorted(misses):
        current = None
        for number, kind in sorted(misses[file_name]):
            if current and number - current["last"] <= gap:
                current["last"] = number
                current[kind] += 1
            else:
                current = {"file": file_name, "first": number, "last": number,
                           "line": 0, "branch": 0}
                current[kind] += 1
                groups.append(current)
    return groups


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data-dir", required=True, help="one .dat file a run, LABEL.TEST.SEED.dat")
    parser.add_argument("--log-dir", action="append", default=[], help="LABEL=DIR of run logs")
    parser.add_argument("--merged", required=True)
    parser.add_argument("--block", default="", help="name of the block, printed on every line")
    parser.add_argument("--rtl-list", required=True, help="the top's file list")
    parser.add_argument("--other-rtl-list", action="append", default=[],
                        help="file list of another block, whose exclusions its own run judges")
    parser.add_argument("--extra-rtl", action="append", default=[])
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True, help="the file that holds the plan's cover points")
    parser.add_argument("--known-misses", default="",
                        help="cover points allowed to miss, one a line with its reason")
    parser.add_argument("--checkers", default="",
                        help="file list of the bound checkers, whose every cover point must be hit")
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--report", required=True)
    parser.add_argument("--groups", type=int, default=10)
    parser.add_argument("--merge-tool", default="verilator_coverage")
    args = parser.parse_args()

    global PREFIX
    if args.block:
        PREFIX = f"coverage {args.block}"
    try:
        return report(args)
    except (CoverageError, OSError, subprocess.CalledProcessError) as error:
        say(f"FAIL: {error}")
        return 1


def report(args):
    # Pick the passing runs
    log_dirs = dict(item.split("=", 1) for item in args.log_dir)
    chosen, dropped = select_runs(args.data_dir, log_dirs)
    say(f"{len(chosen)} runs passed and give data, {len(dropped)} dropped as failed")
    for data in dropped:
        say(f"  dropped {os.path.basename(data)}")
    if not chosen:
        raise CoverageError(f"no coverage data from a passing run in {args.data_dir}")
    for label in log_dirs:
        if not any(os.path.basename(data).startswith(label + ".") for data in chosen):
            raise CoverageError(f"no passing run of the {label} testbench gave data")

    # Merge the runs
    for data in chosen:
        check_data(data)
    say(f"merging {len(chosen)} files into {args.merged}")
    subprocess.run([args.merge_tool, "--write", args.merged] + chosen, check=True,
                   stdout=subprocess.DEVNULL)
    points = read_data(args.merged)
    if not points:
        raise CoverageError(f"{args.merged} holds no points")

    # List the RTL files
    rtl_files = read_file_list(args.rtl_list)
    rtl_files += [name for name in args.extra_rtl if name not in rtl_files]
    other_files = set()
    for path in args.other_rtl_list:
        other_files.update(read_file_list(path))

    # Fold the instances of each point together
    folded = {}
    for keys, count in points:
        key = (keys["f"], int(keys["l"]), keys.get("n", ""), keys["t"], keys.get("o", ""),
               keys.get("S", ""))
        folded[key] = folded.get(key, 0) + count

    # Leave the exclusions of another block to that block's run
    exclusions = [exclusion for exclusion in read_exclusions(args.exclusions)
                  if exclusion["file"] in rtl_files or exclusion["file"] not in other_files]
    rows = []
    misses = {}
    totals = {"lines": [0, 0], "branches": [0, 0], "excluded": 0}
    for file_name in rtl_files:
        if not os.path.exists(file_name):
            raise CoverageError(f"{file_name} is in the file list but not on disk")
        with open(file_name, errors="replace") as handle:
            source = handle.read().split("\n")
        skip = excluded_lines(exclusions, file_name, source)

        # Count lines from the block points, and arms from the decision points
        line_state = {}
        arms = [0, 0]
        for (name, line, _, kind, comment, spans), count in folded.items():
            if name != file_name or kind not in ("line", "branch"):
                continue
            if kind == "line":
                for number in parse_lines(spans) or {line}:
                    if number in skip:
                        continue
                    line_state[number] = line_state.get(number, True) and count > 0
            if comment in BRANCH_COMMENTS and line not in skip:
                arms[1] += 1
                if count > 0:
                    arms[0] += 1
                else:
                    misses.setdefault(file_name, []).append((line, "branch"))
        lines = [sum(line_state.values()), len(line_state)]
        for number, hit in line_state.items():
            if not hit:
                misses.setdefault(file_name, []).append((number, "line"))
        rows.append((file_name, lines, arms, len(skip)))
        totals["lines"][0] += lines[0]
        totals["lines"][1] += lines[1]
        totals["branches"][0] += arms[0]
        totals["branches"][1] += arms[1]
        totals["excluded"] += len(skip)

    for exclusion in exclusions:
        if exclusion["file"] not in rtl_files:
            raise CoverageError(f"exclusion on line {exclusion['line']} names {exclusion['file']}, "
                                "which is not an RTL file")
        if not exclusion["used"]:
            raise CoverageError(f"exclusion on line {exclusion['line']} ({exclusion['file']} "
                                f"{exclusion['where']}) matches nothing")

    if totals["lines"][1] == 0 or totals["branches"][1] == 0:
        raise CoverageError("the data holds no RTL lines or branches")

    # Write the table
    out = []

    def share(pair):
        return 100.0 * pair[0] / pair[1] if pair[1] else 100.0

    out.append(f"{'file':28} {'lines':>15} {'branches':>15} {'excluded':>9}")
    for file_name, lines, arms, skipped in rows:
        if not lines[1] and not arms[1]:
            out.append(f"{file_name:28} {'no points':>15} {'':>15} {skipped:9d}")
            continue
        out.append(f"{file_name:28} {lines[0]:5d}/{lines[1]:<5d}{share(lines):4.0f}% "
                   f"{arms[0]:5d}/{arms[1]:<5d}{share(arms):4.0f}% {skipped:9d}")
    out.append(f"{'total':28} {totals['lines'][0]:5d}/{totals['lines'][1]:<5d}"
               f"{share(totals['lines']):4.0f}% {totals['branches'][0]:5d}/"
               f"{totals['branches'][1]:<5d}{share(totals['branches']):4.0f}% "
               f"{totals['excluded']:9d}")
    line_share = share(totals["lines"])
    branch_share = share(totals["branches"])
    out.append(f"lines {line_share:.1f}%, branches {branch_share:.1f}%, target {args.target:.0f}%")

    # List the largest groups of misses
    groups = group_misses(misses)
    groups.sort(key=lambda group: (-(group["line"] + group["branch"]), group["file"], group["first"]))
    out.append("")
    out.append(f"largest groups of missed lines and branches (of {len(groups)})")
    for group in groups[:args.groups]:
        with open(group["file"], errors="replace") as handle:
            text = handle.read().split("\n")[group["first"] - 1].strip()
        out.append(f"  {group['file']}:{group['first']}-{group['last']} lines {group['line']} "
                   f"branches {group['branch']}: {text[:60]}")

    # Report the cover points
    plan_hits = 0
    plan_points = []
    other_points = []
    for (name, line, _, kind, comment, _), count in sorted(folded.items()):
        if kind != "user":
            continue
        entry = (name, line, count, point_name(name, line))
        (plan_points if name == args.plan else other_points).append(entry)
    out.append("")
    out.append("cover points of the test plan")
    for name, line, count, label in plan_points:
        plan_hits += count > 0
        out.append(f"  {'hit ' if count else 'MISS'} {count:8d} {name}:{line} {label}")
    out.append("cover points of the checkers")
    for name, line, count, label in other_points:
        out.append(f"  {'hit ' if count else 'MISS'} {count:8d} {name}:{line} {label}")
    out.append(f"test plan cover points hit: {plan_hits} of {len(plan_points)}")

    with open(args.report, "w") as handle:
        handle.write("\n".join(out) + "\n")
    for line in out:
        say(line)

    # Judge
    failures = []
    if not plan_points:
        failures.append(f"no cover points of {args.plan} in the data")
    for line in sorted(plan_lines(args.plan) - {line for _, line, _, _ in plan_points}):
        failures.append(f"test plan cover point {args.plan}:{line} is not in the data")
    known_misses = read_known_misses(args.known_misses) if args.known_misses else {}
    for name, line, count, label in plan_points:
        if count == 0 and label not in known_misses:
            failures.append(f"test plan cover point {label} was never hit")
        elif count and label in known_misses:
            say(f"note: {label} is listed as a known miss but was hit; take it off the list")

    # Every checker cover point must be in the data, and hit unless listed
    checker_figure = "no checkers given"
    if args.checkers:
        expected = checker_points(args.checkers)
        counts = {}
        for name, line, count, label in other_points:
            key = (name, label)
            counts[key] = counts.get(key, 0) + count
        for key in sorted(expected):
            name, label = key
            if key not in counts:
                failures.append(f"checker cover point {label} ({name}) is not in the data")
            elif counts[key] == 0 and label not in known_misses:
                failures.append(f"checker cover point {label} ({name}) was never hit")
            elif counts[key] and label in known_misses:
                say(f"note: {label} is listed as a known miss but was hit; take it off the list")
        missed = sum(1 for key in expected if counts.get(key, 0) == 0)
        checker_figure = f"checker points {len(expected) - missed} of {len(expected)}"
        say(f"checker cover points hit: {len(expected) - missed} of {len(expected)}")
    if line_share < args.target:
        failures.append(f"lines at {line_share:.1f}%, below {args.target:.0f}%")
    if branch_share < args.target:
        failures.append(f"branches at {branch_share:.1f}%, below {args.target:.0f}%")
    figures = (f"figures: lines {totals['lines'][0]} of {totals['lines'][1]} ({line_share:.1f}%), "
               f"branches {totals['branches'][0]} of {totals['branches'][1]} "
               f"({branch_share:.1f}%), plan points {plan_hits} of {len(plan_points)}, "
               f"{checker_figure}")
    with open(args.report, "a") as handle:
        handle.write(f"{PREFIX}: {figures}\n")
    say(figures)
    for failure in failures:
        say(f"FAIL: {failure}")
    if failures:
        return 1
    say("PASS: lines and branches reach the target")
    return 0


if __name__ == "__main__":
    sys.exit(main())
