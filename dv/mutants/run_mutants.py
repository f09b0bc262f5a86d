#!/usr/bin/env python3
"""Apply each planted fault to a copy of rtl/ and run the test that must catch it."""

import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys

# Longest a miter proof may run, elaboration included
MITER_LIMIT = 600

# Test columns that name a proof rather than a simulation
PROOFS = ("eqy:", "sby:")

# File lists that each bench reads, pointed at the mutant's copy
BENCH_LISTS = {
    "top": [("rtl/cpo_top.f", "rtl_f")],
    "gate": [("dv/unit/gate/tb.f", "gate_f")],
    "bist": [("rtl/cpo_bist_top.f", "bist_rtl_f")],
}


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


def git_lines(*args):
    run = subprocess.run(["git", *args], stdout=subprocess.PIPE, stderr=subprocess.DEVNULL)
    return run.stdout.decode(errors="replace").splitlines() if run.returncode == 0 else None


def drawn_commit(row):
    # Take the first commit of the table that holds the row's old text
    commits = git_lines("log", "--format=%H", "--reverse", "-S", row["old"], "--",
                        "dv/mutants/mutants.tsv")
    return commits[0] if commits else None


def follow_line(row, lines):
    """Return the current line of a drawn row and a note when it has moved."""
    number = int(row["line"])
    source = os.path.join("rtl", row["file"])
    commit = drawn_commit(row)
    diff = git_lines("diff", "-U0", "--histogram", commit, "--", source) if commit else None
    if diff is None:
        # Without history, a moved line is followed only to the one copy in its file
        places = [index + 1 for index, text in enumerate(lines) if text.strip() == row["old"]]
        if number in places:
            return number, ""
        if len(places) == 1:
            return places[0], f"no history, line {number} taken as its one copy {places[0]}; "
        return None, (f"line {number} has moved and {len(places)} copies are left, but the clone "
                      "has no history to follow it")

    # Map the drawn line through the hunks between the drawing commit and the working copy
    shift = 0
    edited = False
    added = []
    for text in diff:
        hunk = re.match(r"@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", text)
        if hunk:
            old_start, new_start = int(hunk[1]), int(hunk[3])
            old_count = int(hunk[2]) if hunk[2] is not None else 1
            new_count = int(hunk[4]) if hunk[4] is not None else 1
            target = new_start
            if old_count == 0:
                shift += new_count if number > old_start else 0
            elif number >= old_start + old_count:
                shift += new_count - old_count
            elif number >= old_start:
                edited = True
            continue
        if text.startswith("+") and not text.startswith("+++"):
            added.append((target, text[1:]))
            target += 1
    if not edited:
        place = number + shift
        if place > len(lines) or lines[place - 1].strip() != row["old"]:
            return None, f"line {number} maps to {place}, which no longer holds the drawn text"
        note = "" if place == number else f"line {number} followed to {place}; "
        return place, note

    # An edited line counts as moved only when exactly one new copy of it was added
    copies = [place for place, text in added if text.strip() == row["old"]]
    if len(copies) != 1:
        return None, f"line {number} was edited and has {len(copies)} new copies"
    return copies[0], f"line {number} was rewritten, followed to its one new copy {copies[0]}; "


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
        number, moved = follow_line(row, lines)
        if number is None:
            return ident, "LINE-GONE", moved
        indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
        lines[number - 1] = indent + row["new"] + "\n"
        with open(path, "w") as handle:
            handle.writelines(lines)

    else:
        moved = ""

    bench, _, test = row["test"].partition(":")
    if bench == "eqy" and test:
        return prove_row(ident, test, rtl_copy, folder, timeout, moved)
    if bench == "sby" and test:
        return miter_row(ident, test, rtl_copy, folder, timeout, moved)
    if bench not in BENCH_LISTS or not test:
        return ident, "NO-TEST", f"test column '{row['test']}' names no bench and test"
    if not template:
        return ident, "NO-TEST", f"no run command was given for the {bench} bench"
    lists = {}
    for list_path, key in BENCH_LISTS[bench]:
        copy = os.path.join(folder, os.path.basename(list_path) + ".mut")
        with open(copy, "w") as handle:
            handle.write("\n".join(file_list(list_path, rtl_copy)) + "\n")
        lists[key] = copy
    command = template.format(rtl=rtl_copy, work=folder, bench=bench, test=test, **lists)
    try:
        run = subprocess.run(command, shell=True, stdout=subprocess.PIPE,
                             stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        shutil.rmtree(os.path.join(folder, "cache"), ignore_errors=True)
        return ident, "TIMEOUT", moved + "wall-clock limit reached (no kill)"
    output = run.stdout.decode(errors="replace")
    with open(os.path.join(folder, "run.log"), "w") as handle:
        handle.write(output)
    shutil.rmtree(os.path.join(folder, "cache"), ignore_errors=True)
    # Both testbenches print the test name when they start
    if not re.search(rf"\b{re.escape(test)}\b", output):
        return ident, "BUILD-ERROR", moved + "the test never started (no kill)"
    if (re.search(rf"^FAIL {re.escape(test)}\b", output, re.M) or run.returncode != 0 or
            not re.search(rf"^PASS {re.escape(test)}\s*$", output, re.M)):
        last = [line for line in output.splitlines() if line.startswith(("FAIL", "ERROR"))]
        return ident, "KILLED", moved + (last[0] if last else f"exit code {run.returncode}")
    return ident, "SURVIVED", moved + f"{test} still passes"


def prove_row(ident, name, rtl_copy, folder, timeout, moved):
    """Prove the mutated copy equal to the unchanged design with an eqy job."""
    here = os.path.abspath(os.path.join(os.path.dirname(__file__), "eqy"))
    template = os.path.join(here, name + ".eqy")
    if not os.path.exists(template):
        return ident, "NO-TEST", moved + f"no equivalence job {template}"
    with open(template) as handle:
        text = handle.read()
    text = text.replace("@GOLD@", os.path.abspath("rtl"))
    text = text.replace("@GATE@", os.path.abspath(rtl_copy)).replace("@HERE@", here)
    job = os.path.join(folder, name + ".eqy")
    with open(job, "w") as handle:
        handle.write(text)
    command = ["eqy", "-j", "1", "-f", job, "-d", os.path.join(folder, "eqy")]
    try:
        run = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                             timeout=timeout)
    except subprocess.TimeoutExpired:
        return ident, "NOT-PROVED", moved + "the proof ran out of time"
    except FileNotFoundError:
        return ident, "NOT-PROVED", moved + "eqy is not installed"
    output = run.stdout.decode(errors="replace")
    with open(os.path.join(folder, "run.log"), "w") as handle:
        handle.write(output)
    # Only a finished proof of every partition counts
    if run.returncode == 0 and re.search(r"DONE \(PASS, rc=0\)", output):
        parts = len(re.findall(r"Successfully proved equivalence of partition", output))
        return ident, "PROVED", moved + f"eqy proved all {parts} partitions equal"
    failed = [line for line in output.splitlines() if "Failed to prove" in line or "ERROR" in line]
    return ident, "NOT-PROVED", moved + (failed[0].split("] ", 1)[-1] if failed else
                                         f"eqy exit code {run.returncode}")


def miter_row(ident, name, rtl_copy, folder, timeout, moved):
    """Prove the mutated copy equal to the unchanged design with a SymbiYosys miter."""
    script = os.path.join(os.path.dirname(os.path.abspath(__file__)), "sby", name + ".py")
    if not os.path.exists(script):
        return ident, "NO-TEST", moved + f"no miter script {script}"
    limit = min(timeout, MITER_LIMIT)
    command = [sys.executable, script, "--gold", "rtl", "--copy", rtl_copy,
               "--work", os.path.join(folder, "miter"), "--timeout", str(limit)]
    try:
        run = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                             timeout=limit + 60)
    except subprocess.TimeoutExpired:
        return ident, "NOT-PROVED", moved + "the proof ran out of time"
    output = run.stdout.decode(errors="replace")
    with open(os.path.join(folder, "run.log"), "w") as handle:
        handle.write(output)
    last = [line for line in output.splitlines() if line.strip()]
    note = last[-1].split(": ", 1)[-1] if last else f"exit code {run.returncode}"
    if run.returncode == 0 and re.search(r"^[\w-]+: PASS\b", output, re.M):
        return ident, "PROVED", moved + note
    return ident, "NOT-PROVED", moved + note


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--enabled", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="")
    parser.add_argument("--all", action="store_true", help="run the rows of every unit")
    parser.add_argument("--units", default="", help="run the rows of these units, listed or not")
    parser.add_argument("--top-run", required=True, help="command for a top-level test")
    parser.add_argument("--gate-run", required=True, help="command for a gate unit test")
    parser.add_argument("--bist-run", default="", help="command for a logic BIST controller test")
    args = parser.parse_args()

    with open(args.enabled) as handle:
        enabled = {line.split("#")[0].strip() for line in handle if line.split("#")[0].strip()}
    if args.units:
        enabled = set(args.units.replace(",", " ").split())
    rows = [row for row in read_table(args.table) if args.all or row["unit"] in enabled]
    if args.only:
        rows = [row for row in rows if row["id"] in args.only.split(",")]
    if not rows:
        print("mutants: no row belongs to an enabled unit")
        return 1
    os.makedirs(args.work, exist_ok=True)
    templates = {"top": args.top_run, "gate": args.gate_run, "bist": args.bist_run}

    # Run every named test once on the unchanged design first
    baseline = {}
    tests = sorted({row["test"] for row in rows if not row["test"].startswith(PROOFS)})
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
    units = sorted({row["unit"] for row in rows})
    print(f"mutants: {len(rows)} rows of units {units}", flush=True)
    jobs = max(1, args.jobs)
    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(run_row, row, args.work, args.timeout, templates): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            ident, verdict, note = future.result()
            if not row["test"].startswith(PROOFS) and not baseline.get(row["test"], False):
                verdict, note = "BASELINE-FAILS", f"{row['test']} fails on the unchanged design"
            waived = row["waiver"] not in ("", "-")
            shown = f"{verdict} (waived: {row['waiver']})" if waived and verdict == "SURVIVED" else verdict
            print(f"mutants: #{ident} {row['unit']} {row['file']}:{row['line']} {row['operator']} "
                  f"-> {shown}: {note}", flush=True)
            outcomes[ident] = (verdict, waived)
    killed = sum(1 for verdict, _ in outcomes.values() if verdict == "KILLED")
    proved = sum(1 for verdict, _ in outcomes.values() if verdict == "PROVED")
    waived = sum(1 for verdict, waived in outcomes.values() if verdict == "SURVIVED" and waived)
    failed = len(outcomes) - killed - proved - waived
    print(f"mutants: {killed} killed, {proved} proved equivalent, {waived} waived survivors, "
          f"{failed} neither")
    print(f"mutants: {killed + proved + waived} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
