#!/usr/bin/env python3
# ============================================================================
# report.py : RTL line, branch and cover point summary
# ============================================================================

import argparse
import collections
import os
import sys

DECISION_ARMS = {"case", "elsif", "if", "else"}


class ReportError(Exception):
    pass


# ----------------------------------------------------------------------------
# Coverage data
# ----------------------------------------------------------------------------
def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            quote = text.rfind("'")
            if not text.startswith("C '") or quote < 3:
                raise ReportError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in text[3:quote].split("\x01")[1:]:
                key, sep, value = item.partition("\x02")
                if not sep:
                    raise ReportError(f"{path}:{number}: unparsed field {item!r}")
                fields[key] = value
            try:
                fields["count"] = int(text[quote + 1:].strip())
            except ValueError:
                raise ReportError(f"{path}:{number}: unparsed count") from None
            points.append(fields)
    if not points:
        raise ReportError(f"{path}: no coverage points")
    return points


def expand_lines(spec, first):
    lines = set()
    for part in (spec or str(first)).split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def rtl_path(root, path):
    relative = os.path.relpath(path, root)
    return relative if relative.startswith("rtl" + os.sep) else None


# Points of every instance and parameter set of a module are merged, so a
# point counts as hit when any instance in any run reached it.
def code_points(root, points):
    merged = {}
    for point in points:
        kind = point.get("t")
        if kind not in ("line", "branch"):
            continue
        path = rtl_path(root, point["f"])
        if path is None:
            continue
        key = (path, int(point["l"]), int(point["n"]), kind, point["o"])
        entry = merged.setdefault(key, {"count": 0, "lines": set()})
        entry["count"] += point["count"]
        entry["lines"] |= expand_lines(point.get("S"), int(point["l"]))
    return merged


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------
# One waiver a line: file | text of the line | reason. The text must match
# exactly one line of the file, so a waiver goes stale loudly when the RTL
# changes.
def read_exclusions(root, path):
    waived = {}
    with open(path, encoding="utf-8") as waivers:
        for number, text in enumerate(waivers, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split(" | ")]
            if len(fields) != 3 or not all(fields):
                raise ReportError(f"{path}:{number}: expected 'file | text | reason'")
            source, pattern, reason = fields
            try:
                with open(os.path.join(root, source), encoding="utf-8") as rtl:
                    found = [n for n, line in enumerate(rtl, 1) if pattern in line]
            except OSError as error:
                raise ReportError(f"{path}:{number}: {error}") from None
            if len(found) != 1:
                raise ReportError(f"{path}:{number}: '{pattern}' matches {len(found)} lines of {source}")
            waived[(source, found[0])] = (number, reason)
    return waived


# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
def tally(points):
    files = collections.defaultdict(lambda: {"line": {}, "branch": [0, 0]})
    for (path, _, _, kind, arm), entry in points.items():
        tallies = files[path]
        for line in entry["lines"]:
            tallies["line"][line] = tallies["line"].get(line, False) or entry["count"] > 0
        if kind == "branch" or arm in DECISION_ARMS:
            tallies["branch"][0] += entry["count"] > 0
            tallies["branch"][1] += 1
    table = {}
    for path, tallies in files.items():
        lines = tallies["line"]
        table[path] = (sum(lines.values()), len(lines), tallies["branch"][0], tallies["branch"][1])
    return table


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def print_table(title, table):
    print()
    print(title)
    print(f"  {'File':<28} {'Lines':>13} {'%':>6}   {'Branches':>13} {'%':>6}")
    sums = [0, 0, 0, 0]
    for path in sorted(table):
        line_hit, line_total, arm_hit, arm_total = table[path]
        sums = [a + b for a, b in zip(sums, table[path])]
        print(f"  {os.path.basename(path):<28} {line_hit:>6}/{line_total:<6} {percent(line_hit, line_total):>6.1f}"
              f"   {arm_hit:>6}/{arm_total:<6} {percent(arm_hit, arm_total):>6.1f}")
    print(f"  {'Total':<28} {sums[0]:>6}/{sums[1]:<6} {percent(sums[0], sums[1]):>6.1f}"
          f"   {sums[2]:>6}/{sums[3]:<6} {percent(sums[2], sums[3]):>6.1f}")
    return percent(sums[0], sums[1]), percent(sums[2], sums[3])


def print_cover_properties(points):
    hits = collections.OrderedDict()
    for point in points:
        if point.get("t") == "user":
            key = (os.path.basename(point["f"]), point["o"])
            hits[key] = hits.get(key, 0) + point["count"]
    print()
    print("Cover properties")
    if not hits:
        print("  none found in the coverage data")
        return False
    for (source, name), count in sorted(hits.items()):
        print(f"  {'hit ' if count else 'MISS'}  {source:<24} {name:<26} {count}")
    missed = sum(1 for count in hits.values() if not count)
    print(f"  {len(hits) - missed} of {len(hits)} hit")
    if missed:
        print(f"coverage report: {missed} cover properties never hit")
        return False
    return True


def print_covergroups(points):
    bins = collections.OrderedDict()
    for point in points:
        if point.get("t") == "covergroup":
            group, _, name = point["h"].rpartition(".")
            bins.setdefault(group, []).append((name, point["count"]))
    print()
    print("Covergroup bins")
    for group, entries in bins.items():
        missed = [name for name, count in entries if not count]
        print(f"  {group:<36} {len(entries) - len(missed):>4}/{len(entries):<4}"
              + (f" missed: {' '.join(missed)}" if missed else ""))


def check_goal(name, line_total, branch_total, args):
    status = 0
    if line_total < args.line_goal:
        print(f"{name}: line coverage {line_total:.1f}% is below {args.line_goal:g}%")
        status = 1
    if branch_total < args.branch_goal:
        print(f"{name}: branch coverage {branch_total:.1f}% is below {args.branch_goal:g}%")
        status = 1
    return status


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--uplink", required=True, help="merged data of the uplink top-level runs")
    parser.add_argument("--iterative", required=True, help="merged data of the iterative top-level runs")
    parser.add_argument("--merged", required=True, help="merged data of every run")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--line-goal", type=float, default=90.0)
    parser.add_argument("--branch-goal", type=float, default=90.0)
    parser.add_argument("--missed", required=True)
    args = parser.parse_args()
    root = os.path.abspath(args.root)

    try:
        uplink_keys = set(code_points(root, read_points(args.uplink)))
        iterative_keys = set(code_points(root, read_points(args.iterative)))
        merged_points = read_points(args.merged)
        merged = code_points(root, merged_points)
        waived = read_exclusions(root, args.exclusions)
    except ReportError as error:
        print(f"coverage report: {error}")
        return 1

    # Waivers
    status = 0
    used = set()
    for key in list(merged):
        if (key[0], key[1]) in waived:
            used.add((key[0], key[1]))
            del merged[key]
    for place, (number, _) in sorted(waived.items(), key=lambda item: item[1][0]):
        if place not in used:
            print(f"coverage report: exclusion on line {number} matches no coverage point")
            status = 1

    # Each build counts the points that its top-level testbench elaborates,
    # reached by any run. A point of both builds is in both figures.
    uplink = {k: v for k, v in merged.items() if k in uplink_keys}
    iterative = {k: v for k, v in merged.items() if k in iterative_keys}
    other = {k: v for k, v in merged.items() if k not in uplink_keys and k not in iterative_keys}
    for name, points in (("uplink", uplink), ("iterative", iterative)):
        if not points:
            print(f"coverage report: no RTL point of the {name} build")
            return 1

    uplink_lines, uplink_branches = print_table(
        "Uplink build (points elaborated in the uplink top-level testbench)", tally(uplink))
    iterative_lines, iterative_branches = print_table(
        "Iterative build (points elaborated in the iterative top-level testbench)", tally(iterative))
    if other:
        print_table("Code that neither top level elaborates (unit test configurations, macro-mapped RAM wrappers)",
                    tally(other))
    print(f"\n  {len(waived)} exclusions from {os.path.relpath(args.exclusions, root)}")

    with open(args.missed, "w", encoding="utf-8") as missed:
        for section, points in (("uplink", uplink), ("iterative", iterative), ("other", other)):
            for (path, line, column, kind, arm), entry in sorted(points.items()):
                if entry["count"] == 0:
                    missed.write(f"{section:<9} {path}:{line}:{column} {kind} {arm}\n")
    print(f"  points never reached are listed in {args.missed}")

    if not print_cover_properties(merged_points):
        status = 1
    print_covergroups(merged_points)

    print()
    status |= check_goal("uplink build", uplink_lines, uplink_branches, args)
    status |= check_goal("iterative build", iterative_lines, iterative_branches, args)
    return status


if __name__ == "__main__":
    sys.exit(main())
