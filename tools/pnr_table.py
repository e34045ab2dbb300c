#!/usr/bin/env python3
"""Block table of make pnr, read from the layout and equivalence reports."""

import json
import re
import sys
from pathlib import Path

PNR_DIR = Path("build/pnr")
CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: {error}") from error


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return metrics[key]


def read_checks(path):
    slacks = {}
    unrouted = None
    for line in read_text(path).splitlines():
        corner = re.fullmatch(r"corner (\w+) setup (\S+) hold (\S+)", line)
        count = re.fullmatch(r"unrouted_nets (\d+)", line)
        if corner:
            slacks[corner[1]] = (float(corner[2]), float(corner[3]))
        elif count:
            unrouted = int(count[1])
        else:
            raise ReportError(f"{path}: cannot parse '{line}'")
    for corner in CORNERS:
        if corner not in slacks:
            raise ReportError(f"{path}: no line for corner {corner}")
    if unrouted is None:
        raise ReportError(f"{path}: no unrouted_nets line")
    return slacks, unrouted


def read_drc(path):
    counts = re.findall(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)", read_text(path))
    if not counts:
        raise ReportError(f"{path}: no count of router violations")
    return int(counts[-1])


def read_equivalence(path):
    text = read_text(path).strip()
    match = re.fullmatch(r"exit (\d+)", text)
    if match:
        return int(match[1])
    if text.startswith("not_run"):
        return None
    raise ReportError(f"{path}: cannot parse '{text}'")


def read_times(path):
    times = {}
    for line in read_text(path).splitlines():
        match = re.fullmatch(r"(\w+) (\d+)", line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        times[match[1]] = int(match[2])
    return times


def block_row(block, errors):
    base = PNR_DIR / block / "flow"
    logs = base / "logs" / "asap7" / block / "base"
    reports = base / "reports" / "asap7" / block / "base"

    # Each report on its own, so a block that stopped early still shows the rest
    def attempt(read, *paths):
        try:
            return read(*paths)
        except ReportError as error:
            errors.append(f"{block}: {error}")
            return None

    report_path = logs / "6_report.json"
    metrics = attempt(read_metrics, report_path)
    sizes = None
    if metrics is not None:
        sizes = attempt(
            lambda: [
                metric(metrics, f"finish__design__instance__{key}", report_path)
                for key in ("count__stdcell", "count__macros", "area")
            ]
        )
    checks = attempt(read_checks, reports / "6_block_checks.rpt")
    drc = attempt(read_drc, logs / "5_2_route.log")
    equivalence = attempt(read_equivalence, PNR_DIR / block / "equivalence.txt")
    times = attempt(read_times, PNR_DIR / block / "times.txt")

    row = [block]
    row += [str(sizes[0]), str(sizes[1]), f"{sizes[2]:.0f}"] if sizes else ["-"] * 3
    for corner in CORNERS:
        if checks:
            row += [f"{checks[0][corner][0]:.1f}", f"{checks[0][corner][1]:.1f}"]
        else:
            row += ["-", "-"]
    row.append(str(drc) if drc is not None else "-")
    row.append(str(checks[1]) if checks else "-")
    if equivalence is None:
        row.append("not run")
    elif equivalence == 0:
        row.append("equal")
    else:
        row.append(f"exit {equivalence}")
    row.append(f"{sum(times.values()) / 60:.0f}" if times else "-")

    closed = (
        checks is not None
        and all(setup >= 0 and hold >= 0 for setup, hold in checks[0].values())
        and checks[1] == 0
        and drc == 0
        and equivalence == 0
    )
    row.append("closed" if closed else "FAIL")
    return row, closed


def main():
    header = ["block", "cells", "macros", "area um2"]
    for corner in CORNERS:
        header += [f"{corner} setup ps", f"{corner} hold ps"]
    header += ["DRC", "unrouted", "equivalence", "minutes", "result"]

    rows = []
    errors = []
    for block in sys.argv[1:]:
        row, closed = block_row(block, errors)
        rows.append(row)
        if not closed:
            errors.append(f"{block}: did not close")

    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(text.rjust(width) for text, width in zip(row, widths)))
    for error in errors:
        print(error, file=sys.stderr)
    return 1 if errors or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
