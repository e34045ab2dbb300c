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
    wiring = None
    for line in read_text(path).splitlines():
        corner = re.fullmatch(r"corner (\w+) setup (\S+) hold (\S+)", line)
        count = re.fullmatch(r"(unrouted_nets|wiring_faults) (\d+)", line)
        if corner:
            slacks[corner[1]] = (float(corner[2]), float(corner[3]))
        elif count and count[1] == "unrouted_nets":
            unrouted = int(count[2])
        elif count:
            wiring = int(count[2])
        else:
            raise ReportError(f"{path}: cannot parse '{line}'")
    for corner in CORNERS:
        if corner not in slacks:
            raise ReportError(f"{path}: no line for corner {corner}")
    if unrouted is None or wiring is None:
        raise ReportError(f"{path}: no unrouted_nets or wiring_faults line")
    return slacks, unrouted, wiring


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


def block_row(block):
    base = PNR_DIR / block / "flow"
    logs = base / "logs" / "asap7" / block / "base"
    reports = base / "reports" / "asap7" / block / "base"

    report_path = logs / "6_report.json"
    metrics = read_metrics(report_path)
    cells = metric(metrics, "finish__design__instance__count__stdcell", report_path)
    macros = metric(metrics, "finish__design__instance__count__macros", report_path)
    area = metric(metrics, "finish__design__instance__area", report_path)
    slacks, unrouted, wiring = read_checks(reports / "6_block_checks.rpt")
    drc = read_drc(logs / "5_2_route.log")
    equivalence = read_equivalence(PNR_DIR / block / "equivalence.txt")
    times = read_times(PNR_DIR / block / "times.txt")

    closed = (
        all(setup >= 0 and hold >= 0 for setup, hold in slacks.values())
        and drc == 0
        and unrouted == 0
        and wiring == 0
        and equivalence == 0
    )
    if equivalence is None:
        equivalence_text = "not run"
    elif equivalence == 0:
        equivalence_text = "equal"
    else:
        equivalence_text = f"exit {equivalence}"
    minutes = sum(times.values()) / 60
    row = [block, str(cells), str(macros), f"{area:.0f}"]
    for corner in CORNERS:
        row += [f"{slacks[corner][0]:.1f}", f"{slacks[corner][1]:.1f}"]
    row += [str(drc), str(unrouted + wiring), equivalence_text, f"{minutes:.0f}"]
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
        try:
            row, closed = block_row(block)
            rows.append(row)
            if not closed:
                errors.append(f"{block}: did not close")
        except ReportError as error:
            rows.append([block] + ["-"] * (len(header) - 2) + ["FAIL"])
            errors.append(f"{block}: {error}")

    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(text.rjust(width) for text, width in zip(row, widths)))
    for error in errors:
        print(error, file=sys.stderr)
    return 1 if errors or not rows else 0


if __name__ == "__main__":
    sys.exit(main())
