#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table."""

import argparse
import fnmatch
import os
import re
import subprocess
import tempfile

SKIP_FILES = {"cpo_top.v", "cpo_pair.v", "cpo_bist_top.v"}
# Phase machines: every line counts as control
CONTROL_FILES = {"cpo_seq.v", "cpo_align.v", "cpo_bist_seq.v", "cpo_bist_occ.v"}
CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|state|phase|valid|ready|_req|_ack|ptr|count|full|empty|done|start|busy|"
    r"_en\b|pending|grant|lock|commit|discard|retry|timeout")

# Fixed operator list, tried in this order from a drawn starting point. A sized one (1'b1) becomes
# 2'd2, because 2'b1 would keep its value.
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("true-to-false", r"1'b1", "1'b0"),
    ("false-to-true", r"1'b0", "1'b1"),
    ("drop-bitwise-not", r"~(?=[\w(])", ""),
    ("drop-logical-not", r"!(?=[\w(])", ""),
    ("lt-to-le", r"(?<=[\w)\]]) < (?=[\w(])", " <= "),
    ("gt-to-ge", r"(?<=[\w)\]]) > (?=[\w(])", " >= "),
    ("plus-one-to-two", r"\+ 1(?:'[bdh]1)?(?![\w'])",
     lambda match: "+ 2'd2" if "'" in match[0] else "+ 2"),
    ("bitand-to-bitor", r"(?<![&])&(?![&])", "|"),
    ("xor-to-and", r"\^", "&"),
]


def candidate_lines(rtl_dir, pattern):
    lines = []
    for name in sorted(os.listdir(rtl_dir)):
        if not name.endswith(".v") or name in SKIP_FILES or not fnmatch.fnmatch(name, pattern):
            continue
        path = os.path.join(rtl_dir, name)
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                code = text.split("//", 1)[0]
                stripped = code.strip()
                if not stripped or stripped.startswith(("input", "output", "wire ", "reg ",
                                                        "localparam", "parameter", "`",
                                                        "module", "end", "assert", "cover")):
                    continue
                if "=" not in code and "if" not in code:
                    continue
                lines.append((name, number, text.rstrip("\n")))

    # Keep only lines whose text is unique in the file, so a later edit can't leave a row
    # with several identical copies to choose from
    seen = {}
    for name, _, text in lines:
        seen[(name, text.strip())] = seen.get((name, text.strip()), 0) + 1
    return [line for line in lines if seen[(line[0], line[2].strip())] == 1]


def shuffled(items, seed):
    # Draw with shuf from a fixed random source so the table can be drawn again
    with tempfile.NamedTemporaryFile("wb", delete=False) as source:
        source.write((seed * 100000).encode()[:1 << 20])
        source_path = source.name
    text = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(["shuf", f"--random-source={source_path}"], input=text.encode(),
                            stdout=subprocess.PIPE, check=True)
    os.unlink(source_path)
    return [items[int(index)] for index in result.stdout.decode().split()]


def mutate(text, start):
    for offset in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(start + offset) % len(OPERATORS)]
        code, sep, comment = text.partition("//")
        if re.search(pattern, code):
            return name, re.sub(pattern, replacement, code, count=1) + sep + comment
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="chirripo-mutants-1")
    parser.add_argument("--files", default="*.v", help="draw only from RTL files named like this")
    args = parser.parse_args()

    existing = set()
    existing_text = set()
    classes = {"control": 0, "data": 0}
    next_id = 1
    if os.path.exists(args.table):
        with open(args.table) as handle:
            for row in handle:
                # Keep the id of a row that left the table, so it is never reused
                retired = re.match(r"#\s*left\s+(\d+)\b", row)
                if retired:
                    next_id = max(next_id, int(retired[1]) + 1)
                if row.startswith(("#", "id\t")) or not row.strip():
                    continue
                fields = row.rstrip("\n").split("\t")
                existing.add((fields[2], int(fields[3])))
                existing_text.add((fields[2], fields[6]))
                classes[fields[4]] += 1
                next_id = max(next_id, int(fields[0]) + 1)

    # Skip drawn lines, also where an edit has moved them
    candidates = [line for line in candidate_lines(args.rtl, args.files)
                  if line[:2] not in existing and (line[0], line[2].strip()) not in existing_text]
    def is_control(line):
        return line[0] in CONTROL_FILES or bool(CONTROL_WORDS.search(line[2]))
    control = [line for line in candidates if is_control(line)]
    data = [line for line in candidates if not is_control(line)]
    print(f"draw: {len(control)} control and {len(data)} data lines to draw from")

    # Draw so that the whole table stays half control
    total = classes["control"] + classes["data"] + args.count
    want_control = min(args.count, max(0, total // 2 - classes["control"]))
    rows = []
    for group, pool, want in (("control", control, want_control),
                              ("data", data, args.count - want_control)):
        taken = 0
        for position, (name, number, text) in enumerate(shuffled(pool, args.seed + group)):
            if taken == want:
                break
            result = mutate(text, position)
            if result is None:
                continue
            operator, new_text = result
            unit = name[:-2]
            rows.append((unit, name, number, group, operator, text.strip(), new_text.strip()))
            taken += 1
        print(f"draw: {taken} {group} lines drawn")

    write_header = not os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if write_header:
            handle.write("# Deliberate test bugs: each row is a one-line fault planted in a copy of rtl/,\n")
            handle.write("# never in the product. The named test must fail on the copy, or the named eqy job\n")
            handle.write("# (dv/mutants/eqy) or miter (dv/mutants/sby) must prove the copy equal to the\n")
            handle.write("# unchanged design. A row that left the table is kept as a comment line.\n")
            handle.write("id\tunit\tfile\tline\tclass\toperator\told\tnew\ttest\twaiver\n")
        for unit, name, number, group, operator, old, new in rows:
            handle.write(f"{next_id}\t{unit}\t{name}\t{number}\t{group}\t{operator}\t{old}\t{new}\t-\t-\n")
            next_id += 1
    print(f"draw: {len(rows)} rows added to {args.table}")


if __name__ == "__main__":
    main()
