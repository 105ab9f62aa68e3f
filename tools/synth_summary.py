#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "syn"))
from summary import ReportError, broken, broken_line, read_lines, summarize, write  # noqa: E402

MACRO_CELL = re.compile(r"^\s*(\d+)\s+[\d.]+\s+(fakeram\S*)\s*$")
RESULT_LINE = re.compile(r"^(cells|registers|area|worst slack)\s+(\S+)\s*$")
ENDPOINT_LINE = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)")
STARTPOINT_LINE = re.compile(r"^Startpoint ([^\s,]+)")
ESTIMATE_LINE = re.compile(r"^Path from (\S+) to (\S+): .*slack (-?[\d.]+)\s*$")
SYNC_ENDPOINT_LINE = re.compile(r"^Endpoint u_irq_sync\.\S+, slack \S+, from (irq_i|nmi_i)\b")


def parse_results(run):
    values = {}
    for line in read_lines(run / "results.rpt"):
        match = RESULT_LINE.match(line)
        if match:
            values[match.group(1)] = match.group(2)
    for key in ("cells", "registers", "area", "worst slack"):
        if key not in values:
            raise ReportError(f"results.rpt has no '{key}' line")
    try:
        return {
            "cells": int(values["cells"]),
            "registers": int(values["registers"]),
            "area": float(values["area"]),
            "slack": float(values["worst slack"]),
        }
    except ValueError as error:
        raise ReportError(f"results.rpt: {error}") from error


def parse_timing(run):
    endpoint = None
    for line in read_lines(run / "timing.rpt"):
        match = ENDPOINT_LINE.match(line)
        if match and endpoint is None:
            endpoint = match.group(1)
            continue
        match = STARTPOINT_LINE.match(line)
        if match and endpoint is not None:
            return match.group(1), endpoint
    raise ReportError("timing.rpt has no worst path")


def parse_estimate(run):
    worst = None
    for line in read_lines(run / "estimate.rpt"):
        match = ESTIMATE_LINE.match(line)
        if match:
            slack = float(match.group(3))
            if worst is None or slack < worst[2]:
                worst = (match.group(1), match.group(2), slack)
    if worst is None:
        raise ReportError("estimate.rpt has no path")
    return worst


# The interrupt pins are asynchronous at the top, so no endpoint of their
# synchronizer may be timed from them.
def check_async_inputs(run):
    timed = [line for line in read_lines(run / "endpoints.rpt") if SYNC_ENDPOINT_LINE.match(line)]
    if timed:
        raise ReportError(f"{len(timed)} synchronizer endpoints timed from irq_i or nmi_i: {timed[0]}")


def parse_macros(run):
    lines = read_lines(run / "cells.rpt")
    if not any(line.strip().endswith(" cells") for line in lines):
        raise ReportError("cells.rpt has no cell total")
    count = 0
    for line in lines:
        match = MACRO_CELL.match(line)
        if match:
            count += int(match.group(1))
    return count


def failure_reason(run):
    log = run / "run.log"
    if not log.is_file():
        return "no log"
    errors = [line.strip() for line in log.read_text().splitlines() if line.startswith("ERROR")]
    return errors[0] if errors else "run did not finish"


def parse_run(run, row):
    row.update(parse_results(run))
    row["start"], row["end"] = parse_timing(run)
    row["estimate_start"], row["estimate_end"], row["estimate"] = parse_estimate(run)
    row["macros"] = parse_macros(run)
    check_async_inputs(run)
    row["status"] = "met" if min(row["slack"], row["estimate"]) >= 0 else "MISSED"


def format_rows(rows):
    header = (
        f"{'build':<6} {'unit':<14} {'status':<8} {'slack':>8} {'estimate':>9} "
        f"{'cells':>8} {'regs':>7} {'macros':>6}  worst path (ideal clock)"
    )
    lines = [header]
    for row in rows:
        if broken(row):
            lines.append(broken_line(f"{row['build']:<6} {row['unit']:<14}", row))
            continue
        lines.append(
            f"{row['build']:<6} {row['unit']:<14} {row['status']:<8} {row['slack']:>8.1f} "
            f"{row['estimate']:>9.1f} {row['cells']:>8} {row['registers']:>7} {row['macros']:>6}  "
            f"{row['start']} -> {row['end']}"
        )
    return lines


def main():
    parser = argparse.ArgumentParser(description="Summary of synthesis runs")
    parser.add_argument("runs", nargs="+", type=Path, help="run folders, <build>/<unit>")
    parser.add_argument("--output", type=Path, required=True)
    args = parser.parse_args()

    rows = [summarize({"build": run.parent.name, "unit": run.name}, run, "run.ok", failure_reason, parse_run)
            for run in args.runs]
    bad = sum(broken(row) for row in rows)
    return write(format_rows(rows), args.output, bad, len(rows), "runs", "synthesis")


if __name__ == "__main__":
    sys.exit(main())
