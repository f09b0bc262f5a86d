#!/usr/bin/env python3
"""Design review faults"""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mutants"))
from run_mutants import file_list  # noqa: E402

SVA_LIST = "dv/sva/sva.f"


def read_faults(path):
    faults = {}
    with open(path) as handle:
        for line in handle:
            if line.startswith(("#", "row\t")) or not line.strip():
                continue
            row, fault, file, old, new, tests = (line.rstrip("\n").split("\t") + [""])[:6]
            entry = faults.setdefault(fault, {"row": row, "edits": [], "tests": []})
            entry["edits"].append((file, old, new))
            entry["tests"] += tests.split()
    return faults


def plant(fault, rtl_copy):
    # Replace each old line, which must stand exactly once in its file
    for file, old, new in fault["edits"]:
        path = os.path.join(rtl_copy, file)
        with open(path) as handle:
            lines = handle.readlines()
        places = [index for index, text in enumerate(lines) if text.strip() == old]
        if len(places) != 1:
            return f"'{old}' stands {len(places)} times in {file}"
        text = lines[places[0]]
        lines[places[0]] = text[:len(text) - len(text.lstrip())] + new + "\n"
        with open(path, "w") as handle:
            handle.writelines(lines)
    return ""


def run_test(name, fault, test, work, templates, timeout, bare):
    bench, _, test_name = test.partition(":")
    folder = os.path.join(work, f"r{name}-{bench}-{test_name}")
    shutil.rmtree(folder, ignore_errors=True)
    rtl_copy = os.path.join(folder, "rtl")
    shutil.copytree("rtl", rtl_copy)
    problem = plant(fault, rtl_copy)
    if problem:
        return "ERROR", problem
    if bench not in templates:
        return "ERROR", f"no bench named {bench}"

    # Point both file lists at the copy
    lists = {}
    for key, list_path in (("rtl_f", "rtl/cpo_top.f"), ("gate_f", "dv/unit/gate/tb.f")):
        lists[key] = os.path.join(folder, os.path.basename(list_path) + ".copy")
        entries = file_list(list_path, rtl_copy)
        if bare:
            entries = [entry for entry in entries if not entry.startswith("dv/sva/")]
        with open(lists[key], "w") as handle:
            handle.write("\n".join(entries) + "\n")
    command = templates[bench].format(rtl=rtl_copy, work=folder, test=test_name, **lists)

    # Leave the bound checkers out, so that only the testbench's own checks remain
    if bare and bench == "top":
        if f" -f {SVA_LIST}" not in command:
            return "ERROR", f"the top-level command names no {SVA_LIST} to leave out"
        command = command.replace(f" -f {SVA_LIST}", "")

    try:
        run = subprocess.run(command, shell=True, stdout=subprocess.PIPE,
                             stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "ERROR", "wall-clock limit reached, which is no failure of the test"
    finally:
        shutil.rmtree(os.path.join(folder, "cache"), ignore_errors=True)
    output = run.stdout.decode(errors="replace")
    with open(os.path.join(folder, "run.log"), "w") as handle:
        handle.write(output)
    if not re.search(rf"\b{re.escape(test_name)}\b", output):
        return "ERROR", "the test never started"
    if run.returncode == 0 and re.search(rf"^PASS {re.escape(test_name)}\s*$", output, re.M):
        return "PASS", ""
    first = [line for line in output.splitlines()
             if re.search(r"^(FAIL|ERROR)|\berror\b|assert", line, re.I)]
    return "FAIL", first[0].strip() if first else f"exit code {run.returncode}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--top-run", required=True)
    parser.add_argument("--gate-run", required=True)
    parser.add_argument("--only", default="", help="comma-separated fault ids")
    parser.add_argument("--without-checkers", action="store_true",
                        help="run without the bound assertion checkers")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()

    faults = read_faults(args.table)
    if args.only:
        faults = {name: fault for name, fault in faults.items() if name in args.only.split(",")}
    if not faults:
        print("review faults: no fault to run")
        return 1
    os.makedirs(args.work, exist_ok=True)
    templates = {"top": args.top_run, "gate": args.gate_run}
    runs = [(name, test) for name, fault in faults.items() for test in fault["tests"]]
    checkers = "without" if args.without_checkers else "with"
    print(f"review faults: {len(faults)} faults, {len(runs)} test runs, {checkers} the bound "
          "checkers", flush=True)

    # Run every named test on its fault's copy
    verdicts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_test, name, faults[name], test, args.work, templates,
                               args.timeout, args.without_checkers): (name, test)
                   for name, test in runs}
        for future in concurrent.futures.as_completed(futures):
            name, test = futures[future]
            verdict, note = future.result()
            verdicts[(name, test)] = verdict
            print(f"review faults: row {faults[name]['row']} fault {name} {test}: {verdict} {note}",
                  flush=True)

    # Sum up per fault: shown when at least one named test fails and none errored
    bad = 0
    for name, fault in faults.items():
        results = [verdicts[(name, test)] for test in fault["tests"]]
        failed = results.count("FAIL")
        if "ERROR" in results or failed == 0:
            bad += 1
        print(f"review faults: row {fault['row']} fault {name}: {failed} of {len(results)} "
              f"tests fail on the copy{'' if failed else ', so the row is not shown'}"
              f"{', with runs that could not finish' if 'ERROR' in results else ''}")
    print(f"review faults: {len(faults) - bad} of {len(faults)} faults shown")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
