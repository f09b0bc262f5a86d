#!/usr/bin/env python3
"""Apply each planted fault to a copy of rtl/ and run the test that must catch it."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

def read_table(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            if line.startswith(("#", "id\t")) or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            keys = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "waiver"]
            rows.append(dict(zip(keys, fields)))
    return rows


def file_list(list_path, rtl_copy):
    # Point every rtl/ entry of a file list at the mutant's copy
    out = []
    with open(list_path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("//") or line.startswith("#"):
                continue
            line = re.sub(r"(^|\+incdir\+|-I|-y\s+)rtl/", lambda m: m.group(1) + rtl_copy + "/", line)
            line = re.sub(r"(^|\+incdir\+|-I|-y\s+)rtl$", lambda m: m.group(1) + rtl_copy, line)
            out.append(line)
    return out


def run_row(row, work, timeout, templates, mutate=True):
    ident = row["id"]
    template = templates.get(row["test"].partition(":")[0], "")
    folder = os.path.join(work, f"m{ident}" if mutate else "base-" + row["test"].replace(":", "-"))
    shutil.rmtree(folder, ignore_errors=True)
    rtl_copy = os.path.join(folder, "rtl")
    shutil.copytree("rtl", rtl_copy)
    if mutate:
        path = os.path.join(rtl_copy, row["file"])
        with open(path) as handle:
            lines = handle.readlines()
        number = int(row["line"])
        if number > len(lines) or lines[number - 1].strip() != row["old"]:
            # Follow the line when edits above it have moved it
            places = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
            places.sort(key=lambda place: abs(place - number))
            if not places or (len(places) > 1 and
                              abs(places[0] - number) == abs(places[1] - number)):
                return ident, "LINE-GONE", "the drawn line is no longer in the source"
            number = places[0]
        indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
        lines[number - 1] = indent + row["new"] + "\n"
        with open(path, "w") as handle:
            handle.writelines(lines)

    bench, _, test = row["test"].partition(":")
    if bench not in ("top", "gate") or not test:
        return ident, "NO-TEST", f"test column '{row['test']}' names no bench and test"
    for list_path in ("rtl/cpo_top.f", "dv/unit/gate/tb.f"):
        copy = os.path.join(folder, os.path.basename(list_path) + ".mut")
        with open(copy, "w") as handle:
            handle.write("\n".join(file_list(list_path, rtl_copy)) + "\n")
    command = template.format(rtl=rtl_copy, rtl_f=os.path.join(folder, "cpo_top.f.mut"),
                              gate_f=os.path.join(folder, "tb.f.mut"), work=folder,
                              bench=bench, test=test)
    try:
        run = subprocess.run(command, shell=True, stdout=subprocess.PIPE,
                             stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return ident, "TIMEOUT", "wall-clock limit reached (no kill)"
    output = run.stdout.decode(errors="replace")
    with open(os.path.join(folder, "run.log"), "w") as handle:
        handle.write(output)
    # Both testbenches print the test name when they start
    if not re.search(rf"\b{re.escape(test)}\b", output):
        return ident, "BUILD-ERROR", "the test never started (no kill)"
    if (re.search(rf"^FAIL {re.escape(test)}\b", output, re.M) or run.returncode != 0 or
            not re.search(rf"^PASS {re.escape(test)}\s*$", output, re.M)):
        last = [line for line in output.splitlines() if line.startswith(("FAIL", "ERROR"))]
        return ident, "KILLED", last[0] if last else f"exit code {run.returncode}"
    return ident, "SURVIVED", f"{test} still passes"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--enabled", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="")
    parser.add_argument("--top-run", required=True, help="command for a top-level test")
    parser.add_argument("--gate-run", required=True, help="command for a gate unit test")
    args = parser.parse_args()

    with open(args.enabled) as handle:
        enabled = {line.split("#")[0].strip() for line in handle if line.split("#")[0].strip()}
    rows = [row for row in read_table(args.table) if row["unit"] in enabled]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only.split(",")]
    if not rows:
        print("mutants: no row belongs to an enabled unit")
        return 1
    os.makedirs(args.work, exist_ok=True)
    templates = {"top": args.top_run, "gate": args.gate_run}

    # Run every named test once on the unchanged design first
    baseline = {}
    tests = sorted({row["test"] for row in rows})
    print(f"mutants: baseline runs of {len(tests)} tests on the unchanged design", flush=True)
    reference = {"id": "0", "file": "", "line": "0", "old": "", "new": ""}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_row, dict(reference, test=test), args.work, args.timeout,
                               templates, False): test for test in tests}
        for future in concurrent.futures.as_completed(futures):
            test = futures[future]
            _, verdict, note = future.result()
            baseline[test] = verdict == "SURVIVED"
            print(f"mutants: baseline {test}: {'passes' if baseline[test] else 'FAILS: ' + note}",
                  flush=True)
    print(f"mutants: {len(rows)} rows of units {sorted(enabled)}", flush=True)
    jobs = max(1, args.jobs)
    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_row, row, args.work, args.timeout, templates): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            ident, verdict, note = future.result()
            if not baseline.get(row["test"], False):
                verdict, note = "BASELINE-FAILS", f"{row['test']} fails on the unchanged design"
            waived = row["waiver"] not in ("", "-")
            shown = f"{verdict} (waived: {row['waiver']})" if waived and verdict == "SURVIVED" else verdict
            print(f"mutants: #{ident} {row['unit']} {row['file']}:{row['line']} {row['operator']} "
                  f"-> {shown}: {note}", flush=True)
            outcomes[ident] = (verdict, waived)
    killed = sum(1 for verdict, _ in outcomes.values() if verdict == "KILLED")
    waived = sum(1 for verdict, waived in outcomes.values() if verdict == "SURVIVED" and waived)
    failed = len(outcomes) - killed - waived
    print(f"mutants: {killed} killed, {waived} waived survivors, {failed} not killed")
    print(f"mutants: {killed + waived} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
