#!/usr/bin/env python3
"""Print the layout's sign-off figures and fail on any unmet criterion."""

import re
import sys
from pathlib import Path

CORNERS = ("slow", "fast")
CHECKS = ("setup", "hold")
PLATFORM = "ihp-sg13g2"

NUMBER_KEYS = {
    "cells": int,
    "macros": int,
    "area_um2": float,
    "core_area_um2": float,
    "utilisation_pct": float,
    "stdcell_utilisation_pct": float,
    "unrouted_nets": int,
    "recovery_removal_checks": int,
}


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text().splitlines()


def read_signoff(path):
    figures = {}
    slacks = {}
    for number, line in enumerate(read_lines(path), 1):
        fields = line.split()
        if not fields:
            continue
        key = fields[0]
        try:
            if key in NUMBER_KEYS and len(fields) == 2:
                figures[key] = NUMBER_KEYS[key](fields[1])
            elif key in CHECKS and len(fields) == 3 and fields[2] == "none":
                slacks[(key, fields[1])] = None
            elif key in CHECKS and len(fields) == 5:
                slacks[(key, fields[1])] = (float(fields[2]), fields[3], fields[4])
            else:
                raise ValueError
        except ValueError:
            raise ReportError(f"{path}:{number}: cannot read '{line}'") from None

    missing = [key for key in NUMBER_KEYS if key not in figures]
    missing += [f"{check} {corner}" for check in CHECKS for corner in CORNERS
                if (check, corner) not in slacks]
    if missing:
        raise ReportError(f"{path}: no figure for {', '.join(missing)}")
    return figures, slacks


def count_drc(path):
    """Count the violations of a router DRC report; an empty report has none."""
    count = 0
    for number, line in enumerate(read_lines(path), 1):
        if re.match(r"violation type:", line):
            count += 1
        elif line.strip() and not line[0].isspace():
            raise ReportError(f"{path}:{number}: cannot read '{line}'")
    return count


# exit 1 on an unmet criterion, 2 on a missing report or a line that cannot be read
def main():
    if len(sys.argv) not in (2, 3):
        print("usage: pnr_report.py BUILD_DIR [BLOCK]", file=sys.stderr)
        return 2
    build = Path(sys.argv[1])
    block = sys.argv[2] if len(sys.argv) == 3 else "ep_bc"
    flow_path = Path(PLATFORM, block, "base")
    reports = build / "reports" / flow_path
    results = build / "results" / flow_path

    try:
        figures, slacks = read_signoff(reports / "6_signoff.rpt")
        route_drc = count_drc(reports / "5_route_drc.rpt")
        final_drc = count_drc(reports / "6_final_drc.rpt")
        netlist = results / "6_final.v"
        if not netlist.is_file():
            raise ReportError(f"missing routed netlist {netlist}")
    except ReportError as error:
        print(f"error: {error}", file=sys.stderr)
        return 2

    failures = []
    if figures["recovery_removal_checks"] != 1:
        failures.append("recovery and removal checks were off at sign-off")
    print(f"layout of {block}, {build}")
    macros = figures["macros"]
    print(f"  {'cells, fill excluded':34} {figures['cells']}" + (f" ({macros} macro)" if macros else ""))
    print(f"  {'cell area':34} {figures['area_um2']:.0f} um2 "
          f"in a core of {figures['core_area_um2']:.0f} um2")
    print(f"  {'utilisation':34} {figures['utilisation_pct']:.1f} %" + (
        f" (standard cells {figures['stdcell_utilisation_pct']:.1f} % outside the macro)" if macros else ""))

    for corner in CORNERS:
        for check in CHECKS:
            label = f"worst {check} slack, {corner} corner"
            entry = slacks[(check, corner)]
            if entry is None:
                print(f"  {label:34} no timed path")
                failures.append(f"no {check} path timed at the {corner} corner")
                continue
            slack, start, end = entry
            print(f"  {label:34} {slack:+.3f} ns  {start} -> {end}")
            if slack < 0:
                failures.append(f"{check} slack {slack:+.3f} ns at the {corner} corner")

    print(f"  {'router DRC violations':34} {route_drc} (final layout check {final_drc})")
    print(f"  {'unrouted nets':34} {figures['unrouted_nets']}")
    if route_drc or final_drc:
        failures.append(f"{route_drc} router and {final_drc} final DRC violations")
    if figures["unrouted_nets"]:
        failures.append(f"{figures['unrouted_nets']} unrouted nets")
    print(f"  {'routed netlist':34} {netlist}")

    if failures:
        for failure in failures:
            print(f"FAIL: {failure}")
        print(f"paths: {reports / '6_signoff_paths.rpt'}")
        return 1
    print("PASS: every net routed, no DRC violation, no negative slack at either corner")
    return 0


if __name__ == "__main__":
    sys.exit(main())
