#!/usr/bin/env python3
"""Run the tests that need a planted fault, each on its own copy of rtl/."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "mutants"))
from run_mutants import file_list  # noqa: E402


def read_table(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            if line.startswith(("#", "id\t")) or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            rows.append(dict(zip(["id", "file", "old", "new", "test"], fields)))
    return rows


def run_copy(row, work, template, timeout, planted):
    folder = os.path.join(work, f"f{row['id']}-{'planted' if planted else 'clean'}")
    shutil.rmtree(folder, ignore_errors=True)
    rtl_copy = os.path.join(folder, "rtl")
    shutil.copytree("rtl", rtl_copy)
    if planted:
        path = os.path.join(rtl_copy, row["file"])
        with open(path) as handle:
            lines = handle.readlines()
        places = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
        if len(places) != 1:
            return "ERROR", f"the line to change appears {len(places)} times in {row['file']}"
        text = lines[places[0]]
        lines[places[0]] = text[:len(text) - len(text.lstrip())] + row["new"] + "\n"
        with open(path, "w") as handle:
            handle.writelines(lines)
    rtl_f = os.path.join(folder, "cpo_top.f.copy")
    with open(rtl_f, "w") as handle:
        handle.write("\n".join(file_list("rtl/cpo_top.f", rtl_copy)) + "\n")
    test = row["test"].partition(":")[2]
    command = template.format(rtl=rtl_copy, rtl_f=rtl_f, work=folder, test=test)
    try:
        run = subprocess.run(command, shell=True, stdout=subprocess.PIPE,
                             stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "ERROR", "wall-clock limit reached"
    output = run.stdout.decode(errors="replace")
    with open(os.path.join(folder, "run.log"), "w") as handle:
        handle.write(output)
    if not re.search(rf"\b{re.escape(test)}\b", output):
        return "ERROR", "the test never started"
    if run.returncode == 0 and re.search(rf"^PASS {re.escape(test)}\s*$", output, re.M):
        return "PASS", ""
    last = [line for line in output.splitlines() if line.startswith(("FAIL", "ERROR"))]
    return "FAIL", last[0] if last else f"exit code {run.returncode}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--top-run", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    rows = read_table(args.table)
    if not rows:
        print("fault copies: the table is empty")
        return 1
    os.makedirs(args.work, exist_ok=True)
    runs = [(row, planted) for row in rows for planted in (True, False)]
    print(f"fault copies: {len(rows)} tests, each on a planted and a clean copy", flush=True)
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_copy, row, args.work, args.top_run, args.timeout, planted):
                   (row, planted) for row, planted in runs}
        for future in concurrent.futures.as_completed(futures):
            row, planted = futures[future]
            verdict, note = future.result()
            wanted = "PASS" if planted else "FAIL"
            good = verdict == wanted
            failed += 0 if good else 1
            copy = "planted" if planted else "clean"
            print(f"fault copies: {'PASS' if good else 'FAIL':4} #{row['id']} {row['test']} on the "
                  f"{copy} copy: {verdict} (expected {wanted}) {note}", flush=True)
    print(f"fault copies: {len(runs) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
