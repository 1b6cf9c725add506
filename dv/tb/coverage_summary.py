#!/usr/bin/env python3
"""Per-unit line and branch coverage from Verilator's merged coverage data."""

import argparse
import os
import re
import sys

UNITS = ["link", "ingress", "tracker", "tagpipe", "sf", "snoop", "slc", "databuf", "memif", "atomic", "stash", "ras_csr", "dvm",
         "top"]
TARGET = 90.0
POINT = re.compile(r"^C '(.*)' (\d+)\s*$")


def unit_of(path):
    name = os.path.splitext(os.path.basename(path))[0]
    if name.startswith("ehn_"):
        name = name[4:]
    for unit in UNITS:
        if name == unit or name.startswith(unit + "_"):
            return unit
    return "common"


def read_points(path, sources, excluded):
    """Return {file: (lines, branches)} with the hit count of every source line and branch arm, and
    {name: count} for the cover points.

    Each point is keyed by its source position, so the instances of one module (the 64 tracker
    entries) count once, as hit when any instance hit it. A point's span gives the lines it covers.
    Only the design's own files count, less the excluded lines.
    """
    files = {}
    covers = {}
    with open(path, errors="replace") as data:
        for raw in data:
            match = POINT.match(raw)
            if not match:
                continue
            fields = dict(kv.split("\x02", 1) for kv in match.group(1).split("\x01") if "\x02" in kv)
            count = int(match.group(2))
            source = os.path.normpath(fields.get("f", ""))
            if fields.get("t") == "user":
                name = fields.get("o", "?")
                covers[name] = covers.get(name, 0) + count
                continue
            if source not in sources:
                continue
            lines, branches = files.setdefault(source, ({}, {}))
            if int(fields.get("l", "0")) in excluded.get(source, ()):
                continue
            for part in fields.get("S", fields.get("l", "0")).split(","):
                first, _, last = part.partition("-")
                for lineno in range(int(first), int(last or first) + 1):
                    if lineno not in excluded.get(source, ()):
                        lines[lineno] = lines.get(lineno, 0) + count
            if fields.get("t") == "branch":
                key = (fields.get("l"), fields.get("n"), fields.get("o"))
                branches[key] = branches.get(key, 0) + count
    return files, covers


def read_exclusions(path):
    """Return {file: set of lines} from lines 'FILE FIRST[-LAST] REASON'. A line without its reason fails."""
    excluded = {}
    if not path:
        return excluded
    with open(path) as exclusions:
        for number, raw in enumerate(exclusions, 1):
            text = raw.strip()
            if not text or text.startswith("#"):
                continue
            parts = text.split(None, 2)
            if len(parts) < 3 or not re.fullmatch(r"\d+(-\d+)?", parts[1]):
                raise SystemExit("coverage: %s:%d needs FILE FIRST[-LAST] REASON" % (path, number))
            first, _, last = parts[1].partition("-")
            excluded.setdefault(os.path.normpath(parts[0]), set()).update(range(int(first), int(last or first) + 1))
    return excluded


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def row(name, t):
    return "%-10s %7d / %-5d %7.1f %9d / %-5d %7.1f" % (name, t[0], t[1], percent(t[0], t[1]), t[2], t[3],
                                                      percent(t[2], t[3]))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", required=True, help="merged coverage data from verilator_coverage --write")
    parser.add_argument("--files", required=True, help="RTL file list of the design")
    parser.add_argument("--runs", required=True, help="test runs, one 'name PASS|FAIL' a line")
    parser.add_argument("--out", required=True, help="summary to write")
    parser.add_argument("--exclude", help="excluded lines, each with its reason")
    parser.add_argument("--covers", required=True, help="checker whose labelled cover properties must each be hit")
    parser.add_argument("--known-unhit", default="", help="cover points listed as known issues, never hit yet")
    args = parser.parse_args()

    with open(args.files) as flist:
        sources = [os.path.normpath(l.strip()) for l in flist if l.strip().endswith(".sv")]
    expected = {unit_of(s) for s in sources}
    with open(args.covers) as checker:
        planned = re.findall(r"^\s*(c_\w+)\s*:\s*$", checker.read(), re.M)

    with open(args.runs) as runs_file:
        runs = [l.split() for l in runs_file if l.strip()]
    failed = [r[0] for r in runs if len(r) < 2 or r[1] != "PASS"]

    # Sum each unit over its files
    per_unit = {}
    points, covers = read_points(args.data, set(sources), read_exclusions(args.exclude))
    for source, (lines, branches) in points.items():
        totals = per_unit.setdefault(unit_of(source), [0, 0, 0, 0])
        totals[0] += sum(1 for c in lines.values() if c > 0)
        totals[1] += len(lines)
        totals[2] += sum(1 for c in branches.values() if c > 0)
        totals[3] += len(branches)

    problems = []
    if not planned:
        problems.append("no labelled cover property in %s" % args.covers)
    if not runs:
        problems.append("no test run is listed in %s" % args.runs)
    if not per_unit:
        problems.append("no line points of the design in %s" % args.data)
    elif sum(t[3] for t in per_unit.values()) == 0:
        problems.append("no branch points of the design in %s" % args.data)

    out = ["Line and branch coverage of the top-level tests", ""]
    out.append("Runs: %d, %d failed%s" % (len(runs), len(failed), (" (" + ", ".join(failed) + ")") if failed else ""))
    out.append("Target: %.0f %% of lines and of branches in every unit" % TARGET)
    out.append("Points of a module count once over all its instances. A unit without points has no")
    out.append("code that Verilator instruments in this build.")
    out.append("")
    out.append("%-10s %15s %8s %17s %8s" % ("Unit", "Lines", "%", "Branches", "%"))
    grand = [0, 0, 0, 0]
    below = []
    for unit in [u for u in UNITS + ["common"] if u in per_unit or u in expected]:
        if unit not in per_unit:
            out.append("%-10s %15s %8s %17s %8s" % (unit, "no points", "-", "no points", "-"))
            continue
        t = per_unit[unit]
        grand = [g + v for g, v in zip(grand, t)]
        out.append(row(unit, t))
        if percent(t[0], t[1]) < TARGET or (t[3] and percent(t[2], t[3]) < TARGET):
            below.append(unit)
    out.append(row("total", grand))
    out.append("")
    out.append("Below target: %s" % (", ".join(below) if below else "none"))

    # List every cover point with its count
    out.append("")
    out.append("%-32s %10s" % ("Cover point", "Hits"))
    for name in planned:
        out.append("%-32s %10s" % (name, covers[name] if name in covers else "missing"))
    known = args.known_unhit.split()
    unhit = [name for name in planned if covers.get(name, 0) == 0 and name not in known]
    unplanned = sorted(set(covers) - set(planned))
    out.append("")
    out.append("Cover points never hit: %s" % (", ".join(unhit) if unhit else "none"))
    for name in known:
        if name not in planned:
            problems.append("known unhit point %s is not in %s" % (name, args.covers))
        elif covers.get(name, 0) == 0:
            out.append("Known issue, never hit: %s" % name)
        else:
            out.append("Known issue, now hit: %s" % name)
    if unplanned:
        problems.append("cover points not in %s: %s" % (args.covers, ", ".join(unplanned)))
    for problem in problems:
        out.append("Missing: %s" % problem)

    text = "\n".join(out) + "\n"
    with open(args.out, "w") as summary:
        summary.write(text)
    sys.stdout.write(text)
    if problems:
        sys.stderr.write("coverage: the report is incomplete\n")
        return 1
    if below or unhit:
        sys.stderr.write("coverage: %s\n" % "; ".join(
            ([("below %.0f %%: " % TARGET) + ", ".join(below)] if below else []) +
            (["cover points never hit: " + ", ".join(unhit)] if unhit else [])))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
