#!/usr/bin/env python3
"""Layout results of each unit"""

import glob
import os
import re
import sys

CORNERS = ("WC", "BC")


def read_unit(folder):
    """Return the figures of one unit, or raise ValueError on a missing one."""
    check = os.path.join(folder, "check.log")
    if not os.path.exists(check):
        raise ValueError(f"{check} missing")
    figures = {}
    ended = False
    with open(check) as log:
        for line in log:
            words = line.split()
            if not words or words[0] != "pnr":
                continue
            if words[1:] == ["end"]:
                ended = True
            elif len(words) == 3:
                figures[words[1]] = words[2]
            elif len(words) == 4 and words[1] in ("setup", "hold"):
                figures[f"{words[1]}_{words[2]}"] = words[3]
            else:
                raise ValueError(f"{check}: unparsed line {line.strip()}")
    if not ended:
        raise ValueError(f"{check} did not finish")

    keys = ["cells", "cell_area", "macros", "unrouted"]
    keys += [f"{kind}_{corner}" for corner in CORNERS for kind in ("setup", "hold")]
    for key in keys:
        if key not in figures:
            raise ValueError(f"{check}: {key} missing")
        try:
            figures[key] = float(figures[key])
        except ValueError:
            raise ValueError(f"{check}: {key} {figures[key]} not a number") from None

    # Count the router's violations
    reports = glob.glob(os.path.join(folder, "reports", "asap7", "*", "base", "5_route_drc.rpt"))
    if len(reports) != 1:
        raise ValueError(f"{folder}: router DRC report missing")
    with open(reports[0]) as report:
        figures["drc"] = sum(1 for line in report if re.match(r"\s*violation type:", line))
    return figures


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py FOLDER UNIT...")
    folder = sys.argv[1]
    failed = []
    missed = []
    header = ("unit", "cells", "area um2", "macros", "WC setup", "WC hold", "BC setup",
              "BC hold", "DRC", "unrouted")
    print("pnr: " + "%-10s %7s %9s %6s %9s %8s %9s %8s %5s %8s" % header)
    for unit in sys.argv[2:]:
        try:
            figures = read_unit(os.path.join(folder, unit))
        except (OSError, ValueError) as error:
            print(f"pnr: {unit:<10} failed, {error}")
            failed.append(unit)
            continue
        print("pnr: %-10s %7d %9.1f %6d %9.1f %8.1f %9.1f %8.1f %5d %8d" % (
            unit, figures["cells"], figures["cell_area"], figures["macros"],
            figures["setup_WC"], figures["hold_WC"], figures["setup_BC"], figures["hold_BC"],
            figures["drc"], figures["unrouted"]))
        slacks = [figures[f"{kind}_{corner}"] for corner in CORNERS for kind in ("setup", "hold")]
        if min(slacks) < 0 or figures["drc"] or figures["unrouted"]:
            missed.append(unit)
    if missed:
        print("pnr: missed on " + " ".join(missed))
    if failed:
        print("pnr: no result for " + " ".join(failed))
    if missed or failed:
        sys.exit(1)
    print("pnr: every unit routed and met at WC and BC")


if __name__ == "__main__":
    main()
