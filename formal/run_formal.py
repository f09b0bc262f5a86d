#!/usr/bin/env python3
# Formal proof runner

import argparse
import concurrent.futures
import os
import pathlib
import subprocess
import sys
import threading
import time

FORMAL_DIR = pathlib.Path(__file__).resolve().parent
PRINT_LOCK = threading.Lock()


def report(line):
    with PRINT_LOCK:
        sys.stdout.write(line + "\n")
        sys.stdout.flush()


def read_tasks(path):
    tasks = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            sby_file, task = line.split()[:2]
            tasks.append((sby_file, task))
    return tasks


def read_status(work):
    status_file = work / "status"
    if status_file.exists():
        words = status_file.read_text().split()
        if words:
            return words[0]
    return "ERROR"


def run_task(sby_file, task, work_root):
    work = work_root / f"{pathlib.Path(sby_file).stem}_{task}"
    log = work_root / f"{pathlib.Path(sby_file).stem}_{task}.log"
    env = dict(os.environ, TMPDIR="/tmp", TERM=os.environ.get("TERM") or "xterm")
    report(f"formal: {sby_file} {task}: started")
    start = time.monotonic()
    with open(log, "w") as out:
        result = subprocess.run(
            ["sby", "-f", "-d", str(work), sby_file, task],
            cwd=FORMAL_DIR, stdout=out, stderr=subprocess.STDOUT, env=env, check=False)
    seconds = time.monotonic() - start
    status = read_status(work)

    # Only a clean PASS counts; FAIL, UNKNOWN, TIMEOUT and ERROR all fail
    passed = result.returncode == 0 and status == "PASS"
    return sby_file, task, status, seconds, passed, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--tasks", default=str(FORMAL_DIR / "tasks.txt"))
    parser.add_argument("--only", default="", help="comma-separated task names")
    args = parser.parse_args()

    work_root = pathlib.Path(args.work).resolve()
    work_root.mkdir(parents=True, exist_ok=True)
    tasks = read_tasks(pathlib.Path(args.tasks))
    if args.only:
        wanted = set(args.only.split(","))
        tasks = [entry for entry in tasks if entry[1] in wanted]
    if not tasks:
        print("formal: no task selected, so nothing was proved")
        print("0 passed, 1 failed")
        return 1

    report(f"formal: {len(tasks)} tasks, {args.jobs} at a time, work in {work_root}")
    passed_count = 0
    failed_count = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_task, sby_file, task, work_root) for sby_file, task in tasks]
        for future in concurrent.futures.as_completed(futures):
            sby_file, task, status, seconds, passed, log = future.result()
            if passed:
                passed_count += 1
            else:
                failed_count += 1
            verdict = "passed" if passed else "FAILED"
            report(f"formal: {sby_file} {task}: {status} in {seconds:.0f} s, {verdict} ({log})")

    print(f"{passed_count} passed, {failed_count} failed")
    return 0 if failed_count == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
