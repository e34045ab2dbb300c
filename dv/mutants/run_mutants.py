#!/usr/bin/env python3
"""Apply each mutant of mutants.tsv to a copy of rtl/ and run the test that is to catch it."""
import argparse
import os
import shlex
import shutil
import subprocess
import sys


def load(table):
    rows = []
    with open(table) as handle:
        for line in handle:
            if line.startswith(("#", "id\t")) or not line.strip():
                continue
            ident, unit, path, kind, old, new, test = line.rstrip("\n").split("\t")
            rows.append(dict(id=ident, unit=unit, path=path, kind=kind, old=old, new=new, test=test))
    return rows


def read_pairs(path):
    """First column to the rest of the line, for the waived and proved lists."""
    pairs = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    ident, rest = line.rstrip("\n").split("\t", 1)
                    pairs[ident] = rest
    return pairs


def apply_mutant(lines, row):
    """Replace the mutant's line in place, keeping its indent; returns how often it stands."""
    hits = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    if hits:
        line = lines[hits[0]]
        lines[hits[0]] = line[: len(line) - len(line.lstrip())] + row["new"]
    return len(hits)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--runner", required=True)
    parser.add_argument("--waived", default="dv/mutants/waived.tsv")
    parser.add_argument("--proved", default="dv/mutants/proved.tsv")
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()

    root = os.getcwd()
    waived = read_pairs(args.waived)
    proved = read_pairs(args.proved)

    rows = load(args.table)
    if args.only:
        rows = [r for r in rows if r["id"] in args.only]
    killed = survived = errors = 0

    # A mutant counts only against a test that passes on the design as it is
    baseline = {}
    for test in sorted({r["test"] for r in rows}):
        command = shlex.split(args.runner) + ["--build", os.path.join(root, "build", "mutants", "baseline"),
                                              "--only", test]
        result = subprocess.run(command, cwd=root, capture_output=True, text=True)
        baseline[test] = any(l.startswith("PASS ") for l in result.stdout.splitlines())
        if not baseline[test]:
            print(f"ERROR    baseline: {test} does not pass without a mutant")

    for row in rows:
        if not baseline[row["test"]]:
            errors += 1
            print(f"ERROR    {row['id']} not run: its test fails without a mutant")
            continue
        work = os.path.join(root, "build", "mutants", row["id"])
        shutil.rmtree(work, ignore_errors=True)
        os.makedirs(work)
        shutil.copytree(os.path.join(root, "rtl"), os.path.join(work, "rtl"))
        for name in ("dv", "tools", "doc"):
            os.symlink(os.path.join(root, name), os.path.join(work, name))
        target = os.path.join(work, row["path"])
        with open(target) as handle:
            lines = handle.read().split("\n")
        hits = apply_mutant(lines, row)
        if not hits:
            print(f"ERROR    {row['id']} {row['path']}: line gone")
            errors += 1
            continue
        if hits > 1:
            print(f"NOTE     {row['id']}: the line stands {hits} times, the first is mutated")
        with open(target, "w") as handle:
            handle.write("\n".join(lines))
        command = shlex.split(args.runner) + ["--build", os.path.join(work, "build"),
                                              "--only", row["test"]]
        result = subprocess.run(command, cwd=work, capture_output=True, text=True)
        verdicts = [l.split()[0] for l in result.stdout.splitlines()
                    if l.split() and l.split()[0] in ("PASS", "FAIL", "ERROR", "KNOWN")]
        if verdicts == ["FAIL"]:
            killed += 1
            print(f"KILLED   {row['id']} by {row['test']}")
        elif verdicts == ["PASS"]:
            if row["id"] in proved:
                print(f"PROVED   {row['id']} survived and is proved equivalent ({proved[row['id']]}, make mutant-proofs)")
            elif row["id"] in waived:
                print(f"WAIVED   {row['id']} survived: {waived[row['id']]}")
            else:
                survived += 1
                print(f"SURVIVED {row['id']} {row['path']}: {row['old']} -> {row['new']}")
        else:
            errors += 1
            tail = (result.stdout + result.stderr).strip().splitlines()[-3:]
            print(f"ERROR    {row['id']} no kill: {' | '.join(tail)}")
    print(f"mutants: {killed} passed, {survived + errors} failed")
    sys.exit(1 if survived or errors or not rows else 0)


if __name__ == "__main__":
    main()
