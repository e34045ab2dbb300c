#!/usr/bin/env python3
"""Merge the Verilator coverage files of a test run and report RTL line and branch coverage per unit."""
import argparse
import glob
import os
import re
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from run_tests import known_failure, read_known, read_list  # noqa: E402

TARGET = 90.0


def read_exclusions(path):
    exclusions = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            fields = [f.strip() for f in line.split("|")]
            if len(fields) != 3 or not all(fields):
                raise SystemExit(f"{path}:{number}: unparsed line: {line}")
            where, anchor, reason = fields
            words = where.split()
            if len(words) != 2:
                raise SystemExit(f"{path}:{number}: unparsed line: {line}")
            name, lines = words
            first, _, last = lines.partition("-")
            if not first.isdigit() or (last and not last.isdigit()):
                raise SystemExit(f"{path}:{number}: unparsed line range: {lines}")
            first, last = int(first), int(last or first)

            # Anchor text keeps an entry from sliding onto other code when the file changes
            if not os.path.exists(name):
                raise SystemExit(f"{path}:{number}: missing file {name}")
            with open(name) as source:
                text = source.read().splitlines()
            if last < first or last > len(text) or anchor not in text[first - 1]:
                raise SystemExit(f"{path}:{number}: '{anchor}' is not on line {first} of {name}")
            exclusions.append((name, first, last, reason))
    return exclusions


def excluded(exclusions, name, line):
    return any(name == n and first <= line <= last for n, first, last, _ in exclusions)


def read_points(path):
    """Line, branch and user points of a merged coverage file.

    Points of one module from different testbenches differ only in their
    hierarchy, so we key lines by file and line number and branches by file,
    line, column and arm, and add up their counts.
    """
    lines, branches, user = {}, {}, []
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if text.startswith("#") or not text.strip():
                continue
            key, _, count = text.rpartition("' ")
            if not key.startswith("C '\x01") or not count.isdigit():
                raise SystemExit(f"{path}:{number}: unparsed line: {text[:120]!r}")
            fields = dict(item.split("\x02", 1) for item in key[3:].split("\x01") if "\x02" in item)
            name = os.path.relpath(os.path.abspath(fields.get("f", "?")))
            line, kind, count = int(fields.get("l", 0)), fields.get("t"), int(count)
            if kind == "branch":
                spot = (name, line, fields.get("n", ""), fields.get("o", ""))
                branches[spot] = branches.get(spot, 0) + count

            # The statements of an if arm belong to its branch point, not to a line point
            if kind in ("line", "branch"):
                spans = fields.get("S", str(line) if kind == "line" else "")
                for span in filter(None, spans.split(",")):
                    first, _, last = span.partition("-")
                    for covered in range(int(first), int(last or first) + 1):
                        lines[(name, covered)] = lines.get((name, covered), 0) + count
            elif kind not in ("toggle", "expr", "fsm_state", "fsm_arc"):
                user.append((name, line, fields.get("o", ""), count))
    return lines, branches, user


def read_cover_labels(folder):
    """Labels of the cover properties in the bind modules, with their files."""
    labels = {}
    pattern = re.compile(r"^\s*(\w+)\s*:\s*\n\s*cover\s+property\b", re.M)
    for name in sorted(glob.glob(os.path.join(folder, "*.sv"))):
        with open(name) as handle:
            for label in pattern.findall(handle.read()):
                if label in labels:
                    raise SystemExit(f"coverage: cover point {label} in both {labels[label]} and {name}")
                labels[label] = name
    return labels


def merge_user(user):
    """Counts of each user point summed over the hierarchies that bind it."""
    merged = {}
    for name, line, label, count in user:
        key = (name, line, label)
        merged[key] = merged.get(key, 0) + count
    return [(name, line, label, count) for (name, line, label), count in sorted(merged.items())]


def unit_of(name):
    parts = name.split(os.sep)
    return parts[1] if len(parts) > 2 and parts[0] == "rtl" else None


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def uncovered_runs(lines):
    """Missed lines of each file grouped into runs with gaps of at most three lines."""
    runs = []
    for name in sorted({n for n, _ in lines}):
        missed = sorted(line for (n, line), count in lines.items() if n == name and count == 0)
        run = []
        for line in missed:
            if run and line - run[-1] > 3:
                runs.append((name, run[0], run[-1], len(run)))
                run = []
            run.append(line)
        if run:
            runs.append((name, run[0], run[-1], len(run)))
    return runs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", default="build/coverage")
    parser.add_argument("--list", default="dv/tests/tests.txt")
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    parser.add_argument("--logs", default="build/logs/verilator")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--covers", default="dv/coverage")
    args = parser.parse_args()

    tests = read_list(args.list)
    known = read_known(args.known)
    exclusions = read_exclusions(args.exclusions)
    labels = read_cover_labels(args.covers)
    errors = []

    # One data file a test, or a listed test whose run failed only as listed
    files = []
    for test in tests:
        name = test["name"]
        data = os.path.join(args.data, name + ".dat")
        if os.path.exists(data):
            files.append(data)
            continue
        if name not in known:
            errors.append(f"missing coverage file {data}")
            continue
        problem = known_failure(os.path.join(args.logs, name + ".log"), known[name]["pattern"])
        if problem:
            errors.append(f"missing coverage file {data}, and the log is not the listed failure alone: {problem}")
        else:
            print(f"KNOWN no coverage file for {name} (known issue: {known[name]['reason']})")
    if not files:
        raise SystemExit("coverage: no coverage files in " + args.data)

    # Merge and convert
    merged = os.path.join(args.data, "merged.dat")
    info = os.path.join(args.data, "merged.info")
    for cmd in (["verilator_coverage", "--write", merged] + files,
                ["verilator_coverage", "--write-info", info, merged],
                ["verilator_coverage", "--annotate", os.path.join(args.data, "annotated"),
                 "--annotate-min", "1", merged]):
        status = subprocess.run(cmd, stdout=subprocess.DEVNULL, timeout=900).returncode
        if status != 0:
            raise SystemExit(f"coverage: {cmd[0]} {cmd[1]} exited with {status}")

    all_lines, all_branches, user = read_points(merged)
    user = merge_user(user)
    lines = {k: v for k, v in all_lines.items() if unit_of(k[0])}
    branches = {k: v for k, v in all_branches.items() if unit_of(k[0])}
    if not lines:
        raise SystemExit("coverage: no RTL lines in " + merged)

    # Exclusions must still name counted code
    for name, first, last, _ in exclusions:
        if not any(n == name and first <= line <= last for n, line in lines):
            errors.append(f"exclusion {name} {first}-{last} holds no coverage point")
    skipped_lines = {k for k in lines if excluded(exclusions, k[0], k[1])}
    skipped_branches = {k for k in branches if excluded(exclusions, k[0], k[1])}

    # Per unit and total
    units = sorted({unit_of(n) for n, _ in lines})
    rows = []
    totals = [0, 0, 0, 0, 0, 0]
    for unit in units:
        row = [0, 0, 0, 0, 0, 0]
        for key, count in lines.items():
            if unit_of(key[0]) != unit:
                continue
            if key in skipped_lines:
                row[4] += 1
                continue
            row[1] += 1
            row[0] += count > 0
        for key, count in branches.items():
            if unit_of(key[0]) != unit:
                continue
            if key in skipped_branches:
                row[5] += 1
                continue
            row[3] += 1
            row[2] += count > 0
        rows.append((unit, row))
        totals = [a + b for a, b in zip(totals, row)]

    report = [f"{'unit':8} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6} {'excluded':>15}"]
    for unit, row in rows + [("total", totals)]:
        report.append(f"{unit:8} {row[0]:>7}/{row[1]:<7} {percent(row[0], row[1]):6.1f} "
                      f"{row[2]:>7}/{row[3]:<7} {percent(row[2], row[3]):6.1f} "
                      f"{row[4]:>6} lines {row[5]:>3} branches")
    report.append(f"from {len(files)} coverage files, {len(exclusions)} exclusions")
    report.append(f"cover properties and covergroup bins: {sum(c > 0 for *_, c in user)} of {len(user)} hit")
    for name, line, label, count in user:
        report.append(f"  {name}:{line} {label} {count}")

    # Test plan cover points: every label of dv/coverage must be counted and hit
    counts = {}
    for _, _, label, count in user:
        counts[label] = counts.get(label, 0) + count
    missed = []
    for label in sorted(labels):
        if label not in counts:
            missed.append((label, "not in any build of this run"))
        elif counts[label] == 0:
            missed.append((label, "hit by no test"))
    report.append(f"test plan cover points: {len(labels) - len(missed)} of {len(labels)} hit")
    for label, why in missed:
        entry = known.get("cover_" + label)
        message = f"cover point {label} {why}"
        if entry and entry["pattern"].search(message):
            report.append(f"  KNOWN {label} {why} (known issue: {entry['reason']})")
        else:
            report.append(f"  MISSED {label} {why}")
            errors.append(message)

    # RTL files without points (packages, pure wiring, files that no build reads)
    seen = {n for n, _ in all_lines}
    for unit in sorted(os.listdir("rtl")):
        folder = os.path.join("rtl", unit)
        if os.path.isdir(folder):
            for name in sorted(os.listdir(folder)):
                path = os.path.join(folder, name)
                if name.endswith(".sv") and path not in seen:
                    report.append(f"no coverage points in {path}")

    with open(os.path.join(args.data, "summary.txt"), "w") as handle:
        handle.write("\n".join(report) + "\n")
    print("\n".join(report))

    # Missed lines, largest runs first
    runs = uncovered_runs({k: v for k, v in lines.items() if k not in skipped_lines})
    runs.sort(key=lambda r: (-r[3], r[0], r[1]))
    with open(os.path.join(args.data, "uncovered.txt"), "w") as handle:
        for name, first, last, count in runs:
            handle.write(f"{count:5} {name}:{first}-{last}\n")

    # Target
    for kind, hit, total in (("line", totals[0], totals[1]), ("branch", totals[2], totals[3])):
        figure = percent(hit, total)
        if figure >= TARGET:
            continue
        entry = known.get("coverage_" + kind)
        message = f"{kind} coverage {figure:.1f}% below {TARGET:.0f}%"
        if entry and entry["pattern"].search(message):
            print(f"KNOWN {message} (known issue: {entry['reason']})")
        else:
            errors.append(message)

    for error in errors:
        print("FAIL " + error)
    print("coverage: " + ("failed" if errors else "passed"))
    sys.exit(1 if errors else 0)


if __name__ == "__main__":
    main()
