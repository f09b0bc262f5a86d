#!/usr/bin/env python3
"""Run a list of simulation tests and summarize them."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time


def read_list(path, seed_map=None):
    """Read test names, one a line. A 'seeds=1,2,3' word after a name sets its own seeds."""
    names = []
    if not path:
        return names
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            names.append(words[0])
            for word in words[1:]:
                if word.startswith("seeds=") and seed_map is not None:
                    seed_map[words[0]] = [int(seed) for seed in word[6:].split(",")]
    return names


def run_one(template, test, seed, timeout, log_dir):
    command = template.format(test=test, seed=seed)
    log_path = os.path.join(log_dir, f"{test}.{seed}.log")
    start = time.time()
    try:
        result = subprocess.run(command, shell=True, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, timeout=timeout)
        output = result.stdout.decode(errors="replace")
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        output = (expired.stdout or b"").decode(errors="replace")
        output += f"\nwall-clock limit of {timeout} s reached\n"
        code = None
    with open(log_path, "w") as handle:
        handle.write(f"$ {command}\n{output}")
    passed = re.search(rf"^PASS {re.escape(test)}\s*$", output, re.M)
    failed = re.search(rf"^FAIL {re.escape(test)}\b.*$", output, re.M)
    if code is None:
        verdict, reason = "FAIL", "wall-clock limit"
    elif failed:
        verdict, reason = "FAIL", failed.group(0)
    elif passed and code == 0:
        verdict, reason = "PASS", ""
    elif passed:
        verdict, reason = "FAIL", f"PASS printed but exit code {code}"
    else:
        verdict, reason = "FAIL", f"no PASS line (exit code {code})"
    return test, seed, verdict, reason, time.time() - start, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--run", required=True, help="command with {test} and {seed}")
    parser.add_argument("--tests", required=True)
    parser.add_argument("--known", default="", help="tests expected to fail")
    parser.add_argument("--only", default="", help="comma-separated subset")
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--logs", required=True)
    parser.add_argument("--label", default="test")
    args = parser.parse_args()

    test_seeds = {}
    tests = read_list(args.tests, test_seeds)
    if args.only:
        wanted = args.only.split(",")
        missing = [name for name in wanted if name not in tests]
        if missing:
            print(f"{args.label}: unknown tests {missing}")
            return 1
        tests = wanted
    if not tests:
        print(f"{args.label}: the test list {args.tests} is empty")
        return 1
    known = set(read_list(args.known))
    seeds = [int(seed) for seed in args.seeds.split(",")]
    os.makedirs(args.logs, exist_ok=True)

    jobs = [(test, seed) for test in tests for seed in test_seeds.get(test, seeds)]
    print(f"{args.label}: running {len(jobs)} runs on {args.jobs} workers", flush=True)
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, args.run, test, seed, args.timeout, args.logs)
                   for test, seed in jobs]
        for future in concurrent.futures.as_completed(futures):
            test, seed, verdict, reason, seconds, log = future.result()
            tag = verdict
            if test in known:
                tag = "KNOWN-FAIL" if verdict == "FAIL" else "KNOWN-NOW-PASSES"
            print(f"{args.label}: {tag:16} {test} seed {seed} ({seconds:.1f} s) {reason}",
                  flush=True)
            results.append((test, verdict))

    passed = sum(1 for test, verdict in results if verdict == "PASS" and test not in known)
    failed = sum(1 for test, verdict in results if verdict == "FAIL" and test not in known)
    known_failed = sum(1 for test, verdict in results if verdict == "FAIL" and test in known)
    known_passed = sum(1 for test, verdict in results if verdict == "PASS" and test in known)
    if known:
        print(f"{args.label}: {known_failed} runs of known-issue tests failed as listed, "
              f"{known_passed} now pass")
    print(f"{args.label}: {passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
