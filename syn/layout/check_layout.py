#!/usr/bin/env python3
"""Layout check of the routed slice."""

import argparse
import re
import sys

FIGURES = {
    "parasitics": 1,
    "die_um": 2,
    "core_um": 2,
    "std_cells": 1,
    "macros": 1,
    "std_area_um2": 1,
    "macro_area_um2": 1,
    "routed_nets": 1,
    "unrouted_nets": 1,
}
CORNERS = ("WC", "BC")
FIGURES.update({f"{check}_{corner}_ps": 1 for corner in CORNERS for check in ("setup", "hold")})
DRC_LINE = re.compile(r"^(violation type: .*|\s+(srcs|comment|bbox|layer|type)\b.*|\s*)$")


def fail(message):
    print(f"check_layout: FAIL: {message}")
    sys.exit(1)


def read_figures(path):
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        fail(f"cannot read {path}: {error}")
    figures = {}
    for line in lines:
        if not line.startswith("figure "):
            continue
        words = line.split()
        name = words[1] if len(words) > 1 else ""
        if name not in FIGURES or len(words) != 2 + FIGURES[name]:
            fail(f"cannot parse '{line}' in {path}")
        if name == "parasitics":
            figures[name] = words[2]
            continue
        try:
            figures[name] = [float(word) for word in words[2:]]
        except ValueError:
            fail(f"cannot parse '{line}' in {path}")
    return figures


def count_drc(path):
    try:
        lines = open(path).read().splitlines()
    except OSError as error:
        fail(f"cannot read the router's DRC report: {error}")
    count = 0
    for line in lines:
        if not DRC_LINE.match(line):
            fail(f"cannot parse '{line}' in {path}")
        if line.startswith("violation type:"):
            count += 1
    return count


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--figures", required=True, help="log of figures.tcl")
    parser.add_argument("--drc", required=True, help="DRC report of detailed routing")
    parser.add_argument("--runtime", required=True, help="file holding the flow's run time in seconds")
    parser.add_argument("--out", help="summary to write")
    args = parser.parse_args()

    # Read the figures and the DRC report
    print(f"check_layout: reading {args.figures}")
    figures = read_figures(args.figures)
    missing = [name for name in FIGURES if name not in figures]
    if missing:
        fail(f"no {', '.join(missing)} in {args.figures}")
    print(f"check_layout: reading {args.drc}")
    drc = count_drc(args.drc)
    try:
        runtime = int(open(args.runtime).read().strip())
    except (OSError, ValueError) as error:
        fail(f"no run time in {args.runtime}: {error}")

    # Print the figures
    die_w, die_h = figures["die_um"]
    core_w, core_h = figures["core_um"]
    core_area = core_w * core_h
    used = figures["std_area_um2"][0] + figures["macro_area_um2"][0]
    rows = [
        ("Die (um)", f"{die_w:.2f} x {die_h:.2f}"),
        ("Die area (um2)", f"{die_w * die_h:.0f}"),
        ("Core area (um2)", f"{core_area:.0f}"),
        ("Utilization (%)", f"{100.0 * used / core_area:.1f}"),
        ("Standard cells", f"{figures['std_cells'][0]:.0f}"),
        ("Macros", f"{figures['macros'][0]:.0f}"),
        ("Routed nets", f"{figures['routed_nets'][0]:.0f}"),
        ("Unrouted nets", f"{figures['unrouted_nets'][0]:.0f}"),
        ("DRC violations", f"{drc}"),
    ]
    for corner in CORNERS:
        rows.append((f"Worst setup slack {corner} (ps)", f"{figures[f'setup_{corner}_ps'][0]:.1f}"))
        rows.append((f"Worst hold slack {corner} (ps)", f"{figures[f'hold_{corner}_ps'][0]:.1f}"))
    rows.append(("Parasitics", figures["parasitics"]))
    rows.append(("Flow run time (min)", f"{runtime / 60.0:.1f}"))
    summary = "".join(f"{name:<32} {value}\n" for name, value in rows)
    print(summary, end="")
    if args.out:
        with open(args.out, "w") as out:
            out.write(summary)

    # Fail on any violation
    errors = []
    if figures["parasitics"] != "extracted":
        errors.append(f"parasitics {figures['parasitics']}, not extracted from the routed layout")
    if figures["unrouted_nets"][0] > 0:
        errors.append(f"{figures['unrouted_nets'][0]:.0f} unrouted nets")
    if drc > 0:
        errors.append(f"{drc} DRC violations")
    if figures["macros"][0] == 0:
        errors.append("no macro placed")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = figures[f"{check}_{corner}_ps"][0]
            if slack < 0:
                errors.append(f"{check} slack {slack:.1f} ps at {corner}")
    if errors:
        fail(", ".join(errors))
    print("check_layout: PASS")


if __name__ == "__main__":
    main()
