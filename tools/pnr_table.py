#!/usr/bin/env python3
"""Block table of make pnr, read from the layout and equivalence reports."""

import argparse
import hashlib
import json
import math
import re
import sys
from pathlib import Path

PNR_DIR = Path("build/pnr")
CORNERS = ("WC", "BC")
STEPS = ("synthesis", "layout", "equivalence")
HEADER = [
    "Block",
    "Cells",
    "Setup / hold at WC (ps)",
    "Setup / hold at BC (ps)",
    "Router DRC",
    "Unrouted nets",
    "Equivalence",
    "Minutes",
    "Peak memory (GiB)",
]


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def read_metrics(path):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    sizes = []
    for key in ("count__stdcell", "count__macros", "area"):
        name = f"finish__design__instance__{key}"
        if name not in metrics:
            raise ReportError(f"{path}: no {name}")
        sizes.append(metrics[name])
    return sizes


def read_checks(path, clock_mhz):
    slacks = {}
    counts = {}
    period = None
    for line in read_text(path).splitlines():
        clock = re.fullmatch(r"clock_period (\S+)", line)
        corner = re.fullmatch(r"corner (\w+) setup (\S+) hold (\S+)", line)
        count = re.fullmatch(r"(unrouted_nets|wiring_faults) (\d+)", line)
        if clock:
            period = float(clock[1])
        elif corner:
            slacks[corner[1]] = (float(corner[2]), float(corner[3]))
        elif count:
            counts[count[1]] = int(count[2])
        else:
            raise ReportError(f"{path}: cannot parse '{line}'")
    if period is None:
        raise ReportError(f"{path}: no clock_period line")
    if period * clock_mhz > 1e6:
        raise ReportError(f"{path}: the clock period of {period} ps is slower than {clock_mhz} MHz")
    for corner in CORNERS:
        if corner not in slacks:
            raise ReportError(f"{path}: no line for corner {corner}")
    for name in ("unrouted_nets", "wiring_faults"):
        if name not in counts:
            raise ReportError(f"{path}: no {name} line")
    return slacks, counts["unrouted_nets"], counts["wiring_faults"]


def read_drc(path):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error
    total = 0
    for key in ("drc_errors", "drc_errors_not_counted"):
        name = f"detailedroute__route__{key}"
        if not isinstance(metrics.get(name), int):
            raise ReportError(f"{path}: no {name}")
        total += metrics[name]
    return total


def read_constraint_gaps(path):
    """Warnings of check_setup: ports without a min or max delay, untimed endpoints"""
    gaps = []
    for line in read_text(path).splitlines():
        warning = re.fullmatch(r"Warning: There (?:is|are) (\d+) (.+)\.", line)
        if warning:
            gaps.append(f"{warning[1]} {warning[2]}")
        elif line.strip() and not line.startswith("  "):
            raise ReportError(f"{path}: cannot parse '{line}'")
    return gaps


def read_exceptions(path):
    """Path exceptions left in the constraints of the final timing"""
    commands = ("set_false_path", "set_multicycle_path", "set_max_delay", "set_min_delay",
                "set_disable_timing", "set_case_analysis", "set_clock_groups")
    text = read_text(path)
    if not re.search(r"^create_clock ", text, re.M):
        raise ReportError(f"{path}: no create_clock")
    # write_sdc breaks long commands after the name (set_false_path\), so match the name alone
    return [line for line in text.splitlines()
            if (match := re.match(r"\s*(set_\w+)", line)) and match.group(1) in commands]


def source_stamp():
    """Digest of rtl/, syn/ and pnr_block.sh, which pnr_block.sh records for each step"""
    paths = [path for folder in ("rtl", "syn") for path in Path(folder).rglob("*")
             if path.is_file() and not path.is_symlink()]
    paths.append(Path("tools/pnr_block.sh"))
    digests = "".join(f"{hashlib.sha256(path.read_bytes()).hexdigest()}  {path}\n"
                      for path in sorted(paths, key=str))
    return hashlib.sha256(digests.encode()).hexdigest()


def read_sources(path, stamp):
    stamps = {}
    for line in read_text(path).splitlines():
        match = re.fullmatch(r"(\w+) ([0-9a-f]{64})", line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        stamps[match[1]] = match[2]
    for step in STEPS:
        if step not in stamps:
            raise ReportError(f"{path}: no stamp for {step}")
        if stamps[step] != stamp:
            raise ReportError(f"{path}: {step} ran on other sources than rtl/, syn/ and tools/pnr_block.sh of this checkout")
    return stamps


def read_equivalence(block_dir):
    path = block_dir / "equivalence.txt"
    text = read_text(path).strip()
    if text.startswith("not_run"):
        return "not run", False
    match = re.fullmatch(r"exit (\d+)", text)
    if not match:
        raise ReportError(f"{path}: cannot parse '{text}'")
    status = int(match[1])
    if status == 0:
        # An x of the RTL that may match any value of the netlist is no proof
        job_path = block_dir / "eq" / "job.yaml"
        if not re.search(r"^golden_x: free$", read_text(job_path), re.M):
            raise ReportError(f"{job_path}: golden_x is not free")
        log_path = block_dir / "eq" / "eqcheck.log"
        verdicts = re.findall(r"Verdict: (.*)", read_text(log_path))
        if not verdicts or not verdicts[-1].startswith("EQUIVALENT (exit 0)"):
            raise ReportError(f"{log_path}: no EQUIVALENT verdict")
        if "dont_care" in verdicts[-1]:
            raise ReportError(f"{log_path}: the verdict lets an x of the RTL pass")
        return "equal", True
    if status == 1:
        return "differ (exit 1)", False
    if status == 2:
        return "no verdict (exit 2)", False
    return f"exit {status}", False


def read_times(path):
    times = {}
    for line in read_text(path).splitlines():
        match = re.fullmatch(r"(\w+) (\d+) (\d+)", line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        times[match[1]] = (int(match[2]), int(match[3]))
    for step in STEPS:
        if step not in times:
            raise ReportError(f"{path}: no time for {step}")
    return times


def met(slack):
    """A slack that the report rounded to -0.0 was negative"""
    return slack > 0 or (slack == 0 and math.copysign(1.0, slack) > 0)


def block_row(block, clock_mhz, stamp, errors):
    block_dir = PNR_DIR / block
    if not block_dir.is_dir():
        errors.append(f"{block}: no run in {block_dir}")
        return [f"`{block}`", "not run"] + ["-"] * (len(HEADER) - 2), False, []
    base = block_dir / "flow"
    logs = base / "logs" / "asap7" / block / "base"
    reports = base / "reports" / "asap7" / block / "base"
    results = base / "results" / "asap7" / block / "base"

    # Each report on its own, so a block that stopped early still shows the rest
    def attempt(read, *paths):
        try:
            return read(*paths)
        except ReportError as error:
            errors.append(f"{block}: {error}")
            return None

    sizes = attempt(read_metrics, logs / "6_report.json")
    checks = attempt(read_checks, reports / "6_block_checks.rpt", clock_mhz)
    drc = attempt(read_drc, logs / "5_2_route.json")
    gaps = attempt(read_constraint_gaps, reports / "6_check_setup.rpt")
    exceptions = attempt(read_exceptions, results / "6_final.sdc")
    equivalence = attempt(read_equivalence, block_dir)
    times = attempt(read_times, block_dir / "times.txt")
    sources = attempt(read_sources, block_dir / "source.txt", stamp)
    for gap in gaps or []:
        errors.append(f"{block}: {gap} (6_check_setup.rpt)")
    for line in exceptions or []:
        errors.append(f"{block}: a path exception in the final timing: {line}")

    row = [f"`{block}`"]
    if sizes:
        cells, macros, area = sizes
        macro_text = f" and {macros:,} macros" if macros else ""
        row.append(f"{cells:,}{macro_text}, {area:,.0f} µm²")
    else:
        row.append("-")
    for corner in CORNERS:
        row.append(f"{checks[0][corner][0]:.1f} / {checks[0][corner][1]:.1f}" if checks else "-")
    row.append(str(drc) if drc is not None else "-")
    if checks:
        row.append(f"{checks[1]} and {checks[2]} wiring faults" if checks[2] else str(checks[1]))
    else:
        row.append("-")
    row.append(equivalence[0] if equivalence else "-")
    if times:
        row.append(f"{sum(seconds for seconds, _ in times.values()) / 60:.0f}")
        row.append(f"{max(peak for _, peak in times.values()) / 1048576:.1f}")
    else:
        row += ["-", "-"]

    # Misses of the layout itself, beside the reports that could not be read
    misses = []
    if checks:
        for corner, (setup, hold) in checks[0].items():
            misses += [f"{kind} at {corner}" for kind, slack in (("setup", setup), ("hold", hold)) if not met(slack)]
        misses += [name for name, count in (("unrouted nets", checks[1]), ("wiring faults", checks[2])) if count]
    if drc:
        misses.append("router DRC violations")
    if equivalence and not equivalence[1]:
        misses.append("no equivalence proof")
    closed = (
        not misses
        and None not in (checks, drc, equivalence, gaps, exceptions, sources)
        and gaps == []
        and exceptions == []
    )
    return row, closed, misses


def markdown(rows):
    lines = ["| " + " | ".join(HEADER) + " |", "| " + " | ".join("---" for _ in HEADER) + " |"]
    lines += ["| " + " | ".join(row) + " |" for row in rows]
    return lines


def fill_readme(path, table):
    """Replace the table under the Layout heading of the README."""
    lines = path.read_text().splitlines()
    try:
        heading = lines.index("### Layout")
    except ValueError as error:
        raise ReportError(f"{path}: no '### Layout' section") from error
    start = heading + 1
    while start < len(lines) and not lines[start].startswith("| Block |"):
        if lines[start].startswith("#"):
            raise ReportError(f"{path}: no block table under '### Layout'")
        start += 1
    if start == len(lines):
        raise ReportError(f"{path}: no block table under '### Layout'")
    end = start
    while end < len(lines) and lines[end].startswith("|"):
        end += 1
    lines[start:end] = table
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("blocks", nargs="*")
    parser.add_argument("--readme", type=Path, help="fill the Layout table of this README")
    parser.add_argument("--clock-mhz", type=float, help="the clock each block must meet")
    parser.add_argument("--source-stamp", action="store_true",
                        help="print the digest of the sources that pnr_block.sh records, and stop")
    args = parser.parse_args()
    if args.source_stamp:
        print(source_stamp())
        return 0
    if not args.blocks or args.clock_mhz is None:
        parser.error("blocks and --clock-mhz are required")

    rows = []
    errors = []
    stamp = source_stamp()
    for block in args.blocks:
        row, closed, misses = block_row(block, args.clock_mhz, stamp, errors)
        rows.append(row)
        if not closed:
            errors.append(f"{block}: did not close" + "".join(f", {miss}" for miss in misses))

    table = markdown(rows)
    print("\n".join(table))
    if args.readme:
        try:
            fill_readme(args.readme, table)
        except ReportError as error:
            errors.append(str(error))
    for error in errors:
        print(error, file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
