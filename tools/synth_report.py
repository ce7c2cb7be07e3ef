#!/usr/bin/env python3
# ============================================================================
# synth_report.py : checks and summarizes a gatesyn timing log
# ============================================================================

"""Summary of a synthesis log of tools/ms_synth.tcl."""

import argparse
import re
import sys

SECTIONS = ["results", "worst paths", "path detail", "estimate", "unit paths", "memories", "cells", "end"]

RESULT_PATTERNS = {
    "cells": re.compile(r"^cells (\d+)$"),
    "registers": re.compile(r"^registers (\d+)$"),
    "area": re.compile(r"^area ([0-9.]+)$"),
    "worst slack": re.compile(r"^worst slack (-?[0-9.]+)$"),
    "total negative slack": re.compile(r"^total negative slack (-?[0-9.]+)$"),
}

RESULT_NOTES = [
    re.compile(r"^slacks are by "),
    re.compile(r"^cpu [0-9.]+ s$"),
    re.compile(r"^peak memory \d+ MB$"),
]

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$")
CELL_LINE = re.compile(r"^\s+(\d+)\s+([0-9.]+)\s+(\S+)$")
ESTIMATE_SPARE = re.compile(r"\[FLOW-040\] .* is met with (\d+) ps to spare")
ESTIMATE_MISS = re.compile(r"\[FLOW-040\] .* is missed by (\d+) ps")
ESTIMATE_PATH = re.compile(r"^Path from (\S+) to (\S+): .*, slack (-?[0-9.]+)$")
MACRO_CELL = re.compile(r"^fake(ram|regfile)")


class ReportError(Exception):
    pass


PROGRESS = re.compile(r"^Note: \[BASE-010\] ")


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
        elif PROGRESS.match(line):
            # gatesyn writes its progress notes (BASE-010) while it runs, so
            # one can land inside any section of a long run
            continue
        elif current is not None:
            sections[current].append(line)
    missing = [name for name in SECTIONS if name not in sections]
    if missing:
        raise ReportError("missing report section(s): " + ", ".join(missing))
    return sections


def parse_results(lines):
    results = {}
    for line in lines:
        text = line.strip()
        if not text:
            continue
        for name, pattern in RESULT_PATTERNS.items():
            match = pattern.match(text)
            if match:
                results[name] = match.group(1)
                break
        else:
            if not any(note.match(text) for note in RESULT_NOTES):
                raise ReportError(f"unparsed line in results: '{text}'")
    missing = [name for name in RESULT_PATTERNS if name not in results]
    if missing:
        raise ReportError("results lack: " + ", ".join(missing))
    return {
        "cells": int(results["cells"]),
        "registers": int(results["registers"]),
        "area": float(results["area"]),
        "wns": float(results["worst slack"]),
        "tns": float(results["total negative slack"]),
    }


def parse_paths(lines, wanted):
    paths = []
    for line in lines:
        text = line.strip()
        if not text:
            continue
        match = ENDPOINT.match(text)
        if not match:
            raise ReportError(f"unparsed line in worst paths: '{text}'")
        paths.append((match.group(3), match.group(1), float(match.group(2))))
    if not paths:
        raise ReportError("no timed path was reported")
    if len(paths) > wanted:
        raise ReportError(f"{len(paths)} paths reported, {wanted} asked for")
    return paths


def parse_estimate(lines):
    slack = None
    for line in lines:
        spare = ESTIMATE_SPARE.search(line)
        miss = ESTIMATE_MISS.search(line)
        if spare:
            slack = float(spare.group(1))
        elif miss:
            slack = -float(miss.group(1))
    if slack is None:
        raise ReportError("no layout estimate (FLOW-040) in the log")
    return slack


def parse_estimate_paths(lines):
    paths = []
    for line in lines:
        match = ESTIMATE_PATH.match(line.strip())
        if match:
            paths.append((match.group(1), match.group(2), float(match.group(3))))
    if not paths:
        raise ReportError("the estimate section has no path")
    return sorted(paths, key=lambda path: path[2])


def parse_unit_paths(lines, wanted):
    """Worst path that starts in one unit and ends in another, or None."""
    paths = []
    unit = None
    texts = [line.strip() for line in lines if line.strip()]
    if texts == ["no units given"]:
        if wanted:
            raise ReportError("unit paths were asked for, but synthesis was given no units")
        return None
    if not wanted:
        raise ReportError("unit paths were reported, but none were asked for")
    for text in texts:
        if text.startswith("from "):
            unit = text[len("from "):]
            continue
        if unit is None:
            raise ReportError(f"unparsed line in unit paths: '{text}'")
        match = ENDPOINT.match(text)
        if match:
            paths.append((unit, match.group(3), match.group(1), float(match.group(2))))
        elif text not in ("no path is found", f"no cells in {unit}"):
            raise ReportError(f"unparsed line in unit paths: '{text}'")
    if not paths:
        raise ReportError("no path between two units was timed")
    return min(paths, key=lambda path: path[3])


def parse_cells(lines):
    macros = {}
    total = None
    for line in lines:
        match = CELL_LINE.match(line)
        if not match:
            continue
        count, name = int(match.group(1)), match.group(3)
        if name == "cells":
            total = count
        elif MACRO_CELL.match(name):
            macros[name] = macros.get(name, 0) + count
    if total is None:
        raise ReportError("cell usage has no total")
    return total, macros


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--log", required=True)
    parser.add_argument("--status", required=True)
    parser.add_argument("--paths", type=int, required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--units", action="store_true",
                        help="require the worst path between two unit instances")
    parser.add_argument("--summary", required=True)
    args = parser.parse_args()

    try:
        with open(args.status, encoding="utf-8") as handle:
            status = handle.read().strip()
        with open(args.log, encoding="utf-8", errors="replace") as handle:
            lines = handle.read().splitlines()
        errors = [line for line in lines if line.startswith("ERROR")]
        if status != "0" or errors:
            tail = "\n".join(errors or lines[-10:])
            raise ReportError(f"synthesis exited with status {status}\n{tail}")

        sections = split_sections(lines)
        results = parse_results(sections["results"])
        paths = parse_paths(sections["worst paths"], args.paths)
        total, macros = parse_cells(sections["cells"])
        estimate = parse_estimate(lines)
        estimate_paths = parse_estimate_paths(sections["estimate"])
        unit_path = parse_unit_paths(sections["unit paths"], args.units)
        if total != results["cells"]:
            raise ReportError(f"cell usage counts {total} cells, results {results['cells']}")
        if not any(line.startswith("Endpoint ") for line in sections["path detail"]):
            raise ReportError("path detail is empty")
    except (OSError, ReportError) as error:
        print(f"synthesis report of {args.top}: FAILED: {error}", file=sys.stderr)
        return 1

    relaxed = any("[FLOW-042]" in line for line in lines)

    met = estimate >= 0.0
    summary = [
        f"top                  {args.top}",
        f"setup slack          {estimate:.0f} ps by the layout estimate",
        f"netlist slack        {results['wns']:.1f} ps, ideal clock, before buffering",
        f"total negative slack {results['tns']:.1f} ps, netlist",
        f"cells                {results['cells']}",
        f"registers            {results['registers']}",
        f"area                 {results['area']:.1f} um^2",
        "macros               " + (", ".join(f"{count} {name}" for name, count in sorted(macros.items())) or "none"),
        f"timing               {'met' if met else 'VIOLATED'}",
    ]
    if unit_path:
        unit, start, end, slack = unit_path
        summary.append(f"unit to unit slack   {slack:.1f} ps, netlist, {start} -> {end}")
    if relaxed:
        summary.append("note                 the clock was missed by over 15% (FLOW-042)")
    summary.append("")
    summary.append("worst paths by the layout estimate")
    summary.append(f"{'slack (ps)':>10}  startpoint -> endpoint")
    for start, end, slack in estimate_paths:
        summary.append(f"{slack:10.1f}  {start} -> {end}")
    summary.append("")
    summary.append(f"{len(paths)} worst endpoints of the netlist")
    summary.append(f"{'slack (ps)':>10}  startpoint -> endpoint")
    for start, end, slack in paths:
        summary.append(f"{slack:10.1f}  {start} -> {end}")

    text = "\n".join(summary) + "\n"
    with open(args.summary, "w", encoding="utf-8") as handle:
        handle.write(text)
    print(text, end="")

    if not met:
        print(f"synthesis report of {args.top}: the layout estimate misses the clock", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
