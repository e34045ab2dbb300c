#!/usr/bin/env python3
"""Draw mutant lines for units with shuf and append their rows to mutants.tsv."""
import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

# Fault operators, tried in this order on a drawn line; the first that applies is used
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<=\s)<(?=\s)", "<="),
    (r"(?<=\s)>(?=\s)", ">="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<=\s)\+(?=\s)", "-"),
    (r"(?<=\s)-(?=\s)", "+"),
    (r"(?<=[\s(])~(?=\w)", ""),
    (r"(?<=[\s(])!(?=\w)", ""),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
]

CONTROL_WORDS = re.compile(r"valid|ready|state|count|full|empty|stop|grant|pending|busy|"
                           r"credit|last|done|enable|abort|fault|quota|deadline|commit")
HEADER = "id\tunit\tfile\tclass\told\tnew\ttest\n"


def candidate_lines(path):
    lines = []
    in_assertions = False
    in_comment = False
    with open(path) as handle:
        all_lines = handle.read().split("\n")
    for number, text in enumerate(all_lines, 1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_assertions = True
        if in_assertions:
            if stripped.startswith("`endif"):
                in_assertions = False
            continue
        if "/*" in stripped:
            in_comment = "*/" not in stripped
            continue
        if in_comment:
            in_comment = "*/" not in stripped
            continue
        if (not stripped or stripped.startswith("//") or stripped.startswith(("input", "output",
                "localparam", "parameter", "logic", "typedef", "import", "module", "`"))):
            continue
        # loop bounds past an array end only add passes that simulation ignores
        if stripped.startswith("for ") or stripped.startswith("for("):
            continue
        if "assert" in stripped or "$" in stripped or "rst_n" in stripped:
            continue
        code = stripped.split("//", 1)[0]
        if sum(1 for other in all_lines if other.strip() == stripped) > 1:
            continue
        if any(re.search(pattern, code) for pattern, _ in OPERATORS):
            lines.append((number, text.rstrip("\n")))
    return lines


def mutate(text):
    code, sep, comment = text.partition("//")
    # a non-blocking assignment is not a comparison
    search_from = code.index("<=") + 2 if re.match(r"\s*\w[\w\[\]\.:]*\s*<=", code) else 0
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code[search_from:])
        if match:
            start = search_from + match.start()
            end = search_from + match.end()
            return code[:start] + replacement + code[end:] + sep + comment
    return None


def shuffled(items, seed):
    """Order the items with shuf, fed a random source derived from the seed."""
    stream = b"".join(hashlib.sha256(f"{seed}:{i}".encode()).digest() for i in range(4096))
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        data = "\n".join(str(i) for i in range(len(items))) + "\n"
        order = subprocess.run(["shuf", f"--random-source={source.name}"], input=data,
                               capture_output=True, text=True, check=True).stdout.split()
    return [items[int(i)] for i in order]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True, help="unit folder under rtl/")
    parser.add_argument("--test", required=True, help="test that is to catch the mutants")
    parser.add_argument("--control", type=int, default=2)
    parser.add_argument("--data", type=int, default=1)
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--match", default="", help="draw only from files whose name contains this")
    args = parser.parse_args()

    folder = os.path.join("rtl", args.unit)
    pools = {"control": [], "data": []}
    for name in sorted(os.listdir(folder)):
        if name.endswith(".sv") and args.match in name:
            path = os.path.join(folder, name)
            for number, text in candidate_lines(path):
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                pools[kind].append((path, number, text))

    rows = []
    existing = []
    if os.path.exists(args.table):
        with open(args.table) as handle:
            existing = [line.rstrip("\n").split("\t") for line in handle if not line.startswith(("id\t", "#"))]
    next_id = max([int(r[0][1:]) for r in existing] + [0]) + 1
    for kind, wanted in (("control", args.control), ("data", args.data)):
        taken = 0
        for path, number, text in shuffled(pools[kind], args.seed + len(existing)):
            if taken == wanted:
                break
            new = mutate(text)
            if new is None or any(r[2] == path and r[4] == text.strip() for r in existing):
                continue
            rows.append([f"M{next_id:02d}", args.unit, path, kind, text.strip(), new.strip(), args.test])
            next_id += 1
            taken += 1
        if taken < wanted:
            sys.exit(f"only {taken} {kind} lines could be drawn in {folder}")

    new_file = not os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if new_file:
            handle.write("# Deliberate test bugs: each row is a one-line fault applied to a copy of the RTL\n")
            handle.write(HEADER)
        for row in rows:
            handle.write("\t".join(row) + "\n")
    for row in rows:
        print("\t".join(row))


if __name__ == "__main__":
    main()
