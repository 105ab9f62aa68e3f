#!/usr/bin/env python3
import argparse
import json
import re
import sys
from pathlib import Path

from summary import ReportError, broken, broken_line, read_lines, summarize, write

CORNERS = ("WC", "BC")
BLOCK_LINE = re.compile(r"^(cells|macros|unrouted)\s+(\d+)$|^(area|utilization)\s+([\d.]+)$")
GROUP_LINE = re.compile(r"^(max_delay/setup|min_delay/hold) group \S+$")
HEADER_LINE = re.compile(r"^(Required Actual|Endpoint\s+Delay\s+Delay\s+Slack|-+)$")
ENDPOINT_LINE = re.compile(r"^\S+ (\(\S+\) +)?(-?[\d.]+) +(-?[\d.]+) +(-?[\d.]+) \((MET|VIOLATED)\)$")
NO_PATHS = "No paths found."


def parse_block(reports):
    values = {}
    for line in read_lines(reports / "block.rpt"):
        match = BLOCK_LINE.match(line.strip())
        if not match:
            raise ReportError(f"block.rpt: unparsed line '{line}'")
        if match.group(1):
            values[match.group(1)] = int(match.group(2))
        else:
            values[match.group(3)] = float(match.group(4))
    for key in ("cells", "macros", "area", "utilization", "unrouted"):
        if key not in values:
            raise ReportError(f"block.rpt has no '{key}' line")
    return values


def parse_slack(path):
    """Worst slack over every path group, or None where no path is timed."""
    worst = None
    sections = 0
    for line in read_lines(path):
        text = line.strip()
        if not text or HEADER_LINE.match(text):
            continue
        if GROUP_LINE.match(text) or text == NO_PATHS:
            sections += 1
            continue
        match = ENDPOINT_LINE.match(text)
        if not match:
            raise ReportError(f"{path.name}: unparsed line '{line}'")
        # A slack printed as -0.0 was negative before rounding.
        text_slack = match.group(4)
        slack = -1e-9 if text_slack.startswith("-") and float(text_slack) == 0 else float(text_slack)
        worst = slack if worst is None else min(worst, slack)
    if sections == 0:
        raise ReportError(f"{path.name} holds no path group")
    return worst


def parse_drc(logs):
    path = logs / "5_2_route.json"
    if not path.is_file():
        raise ReportError("5_2_route.json is missing")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"5_2_route.json: {error}") from error
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise ReportError(f"5_2_route.json has no {key}")
    return int(metrics[key])


def flow_error(run):
    log = run / "flow.log"
    if not log.is_file():
        return "no flow log"
    errors = [line.strip() for line in log.read_text().splitlines() if "ERROR" in line or "Error" in line]
    return errors[-1][:100] if errors else "flow did not finish"


def parse_run(run, row):
    reports = run / "reports" / "asap7" / run.name / "base"
    row.update(parse_block(reports))
    for corner in CORNERS:
        row[f"setup_{corner}"] = parse_slack(reports / f"block_{corner}_max.rpt")
        row[f"hold_{corner}"] = parse_slack(reports / f"block_{corner}_min.rpt")
    row["drc"] = parse_drc(run / "logs" / "asap7" / run.name / "base")
    slacks = [row[f"{kind}_{corner}"] for kind in ("setup", "hold") for corner in CORNERS]
    timed = all(slack is not None for slack in slacks)
    met = timed and min(slacks) >= 0
    row["status"] = "pass" if met and row["drc"] == 0 and row["unrouted"] == 0 else "FAIL"


def slack_text(value):
    if value is None:
        return "-"
    return "-0.0" if -0.05 < value < 0 else f"{value:.1f}"


def format_rows(rows):
    header = (
        f"{'block':<24} {'status':<8} {'cells':>7} {'macros':>6} {'area um2':>10} {'util':>5} "
        f"{'WC setup':>9} {'WC hold':>8} {'BC setup':>9} {'BC hold':>8} {'DRC':>5} {'unrouted':>8}"
    )
    lines = [header]
    for row in rows:
        if broken(row):
            lines.append(broken_line(f"{row['block']:<24}", row))
            continue
        lines.append(
            f"{row['block']:<24} {row['status']:<8} {row['cells']:>7} {row['macros']:>6} "
            f"{row['area']:>10.1f} {row['utilization']:>5.2f} "
            f"{slack_text(row['setup_WC']):>9} {slack_text(row['hold_WC']):>8} "
            f"{slack_text(row['setup_BC']):>9} {slack_text(row['hold_BC']):>8} "
            f"{row['drc']:>5} {row['unrouted']:>8}"
        )
    return lines


def main():
    parser = argparse.ArgumentParser(description="Summary of layout runs")
    parser.add_argument("runs", nargs="+", type=Path, help="run folders, <build>/<block>")
    parser.add_argument("--root", type=Path, required=True, help="folder that holds the runs")
    parser.add_argument("--output", type=Path, required=True)
    args = parser.parse_args()

    rows = [summarize({"block": str(run.relative_to(args.root))}, run, "flow.ok", flow_error, parse_run)
            for run in args.runs]
    bad = sum(row["status"] != "pass" for row in rows)
    return write(format_rows(rows), args.output, bad, len(rows), "blocks", "layout")


if __name__ == "__main__":
    sys.exit(main())
