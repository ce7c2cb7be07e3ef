#!/usr/bin/env python3
# ============================================================================
# layout_report.py : checks and summarizes a routed unit
# ============================================================================

"""Sign-off check of one unit laid out by laypnr under the OpenROAD flow."""

import argparse
import re
import sys

SLACK_SECTIONS = ["setup WC", "setup BC", "hold WC", "hold BC"]
SECTIONS = SLACK_SECTIONS + ["area", "cells", "nets", "end"]

SLACK_HEADER = re.compile(r"^(Group\s+Slack|-+)$")
SLACK_LINE = re.compile(r"^(\S+)\s+(-?[0-9.]+)$")
AREA_LINE = re.compile(r"^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization\.$")
COUNT_LINE = re.compile(r"^(cells|physical|nets|unrouted) (\d+)$")
UNROUTED_NAME = re.compile(r"^unrouted net \S+$")

# The detailed router's closing count in its log, and one marker in its
# DRC report
ROUTER_COUNT = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.?$")
DRC_MARKER = re.compile(r"^\s*violation type:")


class ReportError(Exception):
    pass


def read_lines(path):
    try:
        with open(path, encoding="utf-8", errors="replace") as handle:
            return handle.read().splitlines()
    except OSError as error:
        raise ReportError(f"cannot read {path}: {error.strerror}") from error


def split_sections(lines):
    sections = {}
    current = None
    for line in lines:
        match = re.match(r"^==== section (.+)$", line)
        if match:
            current = match.group(1)
            if current in sections:
                raise ReportError(f"section '{current}' appears twice")
            sections[current] = []
        elif current is None:
            if line.strip():
                raise ReportError(f"line before the first section: '{line}'")
        else:
            sections[current].append(line)
    missing = [name for name in SECTIONS if name not in sections]
    if missing:
        raise ReportError("missing report section(s): " + ", ".join(missing))
    return sections


def parse_slack(name, lines):
    slacks = []
    for line in lines:
        text = line.strip()
        if not text or SLACK_HEADER.match(text):
            continue
        match = SLACK_LINE.match(text)
        if not match:
            raise ReportError(f"unparsed line in {name}: '{text}'")
        slacks.append(float(match.group(2)))
    if not slacks:
        raise ReportError(f"no timed path in {name}")
    return min(slacks)


def parse_area(lines):
    found = None
    for line in lines:
        text = line.strip()
        if not text:
            continue
        match = AREA_LINE.match(text)
        if not match or found:
            raise ReportError(f"unparsed line in area: '{text}'")
        found = (float(match.group(1)), float(match.group(2)))
    if not found:
        raise ReportError("area section is empty")
    return found


def parse_counts(name, lines, wanted):
    counts = {}
    for line in lines:
        text = line.strip()
        if not text or UNROUTED_NAME.match(text):
            continue
        match = COUNT_LINE.match(text)
        if not match or match.group(1) not in wanted or match.group(1) in counts:
            raise ReportError(f"unparsed line in {name}: '{text}'")
        counts[match.group(1)] = int(match.group(2))
    missing = [count for count in wanted if count not in counts]
    if missing:
        raise ReportError(f"{name} lacks: " + ", ".join(missing))
    return counts


def router_violations(route_log, drc_report):
    counts = []
    for line in read_lines(route_log):
        match = ROUTER_COUNT.search(line.strip())
        if match:
            counts.append(int(match.group(1)))
    if not counts:
        raise ReportError(f"{route_log} has no closing violation count")
    markers = sum(1 for line in read_lines(drc_report) if DRC_MARKER.match(line))
    if markers != counts[-1]:
        raise ReportError(f"the router counts {counts[-1]} violations, its DRC report {markers}")
    return counts[-1]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--reports", required=True, help="the flow's reports folder of the unit")
    parser.add_argument("--logs", required=True, help="the flow's logs folder of the unit")
    parser.add_argument("--summary", required=True)
    args = parser.parse_args()

    try:
        sections = split_sections(read_lines(f"{args.reports}/signoff.rpt"))
        slack = {name: parse_slack(name, sections[name]) for name in SLACK_SECTIONS}
        area, utilization = parse_area(sections["area"])
        cells = parse_counts("cells", sections["cells"], ["cells", "physical"])
        nets = parse_counts("nets", sections["nets"], ["nets", "unrouted"])
        if any(line.strip() for line in sections["end"]):
            raise ReportError("text after the end section")
        violations = router_violations(f"{args.logs}/5_2_route.log", f"{args.reports}/5_route_drc.rpt")
    except ReportError as error:
        print(f"layout report of {args.unit}: FAILED: {error}", file=sys.stderr)
        return 1

    faults = [f"{name} slack {value:.1f} ps" for name, value in slack.items() if value < 0.0]
    if violations:
        faults.append(f"{violations} router DRC violations")
    if nets["unrouted"]:
        faults.append(f"{nets['unrouted']} unrouted nets")

    summary = [
        f"unit                 {args.unit}",
        f"setup slack WC       {slack['setup WC']:.1f} ps",
        f"setup slack BC       {slack['setup BC']:.1f} ps",
        f"hold slack WC        {slack['hold WC']:.1f} ps",
        f"hold slack BC        {slack['hold BC']:.1f} ps",
        f"router DRC           {violations}",
        f"unrouted nets        {nets['unrouted']} of {nets['nets']}",
        f"cells                {cells['cells']} (and {cells['physical']} tap, fill and decap)",
        f"cell area            {area:.1f} um^2",
        f"utilization          {utilization:.1f}%",
        f"result               {'met' if not faults else 'FAILED: ' + ', '.join(faults)}",
    ]
    text = "\n".join(summary) + "\n"
    with open(args.summary, "w", encoding="utf-8") as handle:
        handle.write(text)
    print(text, end="")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
