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


def read_hierarchy(stat):
    """Return the instances of a hierarchical synthesis as (path, module, own cells)."""
    own = {}
    tree = []
    with open(stat) as report:
        lines = list(report)

    # Take each module's own cells from its section
    module = None
    for line in lines:
        match = re.match(r"=== (\S+) ===$", line.strip())
        if match:
            module = match.group(1)
            continue
        match = re.match(r"\s+(\d+)\s+\S+ cells$", line)
        if match and module is not None and module not in own:
            own[module] = int(match.group(1))

    # Take the instance tree from the hierarchy section
    try:
        start = lines.index("=== design hierarchy ===\n") + 1
    except ValueError:
        raise ValueError(f"{stat}: design hierarchy missing") from None
    for line in lines[start:]:
        match = re.match(r"\s+\d+\s+\S+ +(\S+)$", line)
        if match:
            tree.append(match.group(1))
        elif tree and not line.strip():
            break
        elif tree or line.strip() and not line.lstrip().startswith(("+", "|")):
            raise ValueError(f"{stat}: unparsed line {line.strip()}")
    if not tree:
        raise ValueError(f"{stat}: design hierarchy empty")

    instances = []
    for name in tree:
        if name not in own:
            raise ValueError(f"{stat}: no cell count for {name}")
        module, _, path = name.partition("$")
        path = path.split(".", 1)[1] if "." in path else ""
        instances.append((path, module, own[name]))
    return instances


def print_hierarchy(stat, limit):
    """Print the cells of each instance with its submodules, macro tiles folded in."""
    instances = read_hierarchy(stat)
    print("pnr: " + "%-44s %-26s %7s %8s %6s" % ("instance", "module", "own", "with sub", "macros"))
    for path, module, cells in instances:
        if module.endswith("_macro"):
            continue
        inner = [other for other in instances
                 if not path or other[0] == path or other[0].startswith(path + ".")]
        total = sum(other[2] for other in inner)
        macros = sum(1 for other in inner if other[1].endswith("_macro"))
        name = "  " * (path.count(".") + 1) + path if path else "(top)"
        print("pnr: %-44s %-26s %7d %8d %6d%s" % (name, module, cells, total, macros,
                                                   "  over the limit" if total > limit else ""))
    print(f"pnr: {sum(cells for _, _, cells in instances)} cells in all, limit {limit} per layout")


def main():
    if len(sys.argv) == 4 and sys.argv[1] == "--hierarchy":
        try:
            print_hierarchy(sys.argv[2], int(sys.argv[3]))
        except (OSError, ValueError) as error:
            sys.exit(f"pnr: hierarchy failed, {error}")
        return
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py FOLDER UNIT... or pnr_report.py --hierarchy STAT LIMIT")
    folder = sys.argv[1]
    failed = []
    missed = []
    header = ("unit", "cells", "area um2", "macros", "WC setup", "WC hold", "BC setup",
              "BC hold", "DRC", "unrouted")
    print("pnr: " + "%-22s %7s %9s %6s %9s %8s %9s %8s %5s %8s" % header)
    for argument in sys.argv[2:]:
        # List the pieces of a unit under it
        unit, _, pieces = argument.partition("=")
        runs = [(unit, unit)]
        if pieces:
            print(f"pnr: {unit:<22} in pieces")
            runs = [(piece, "  " + piece) for piece in pieces.split(",")]

        for run, name in runs:
            try:
                figures = read_unit(os.path.join(folder, run))
            except (OSError, ValueError) as error:
                print(f"pnr: {name:<22} failed, {error}")
                failed.append(run)
                continue
            print("pnr: %-22s %7d %9.1f %6d %9.1f %8.1f %9.1f %8.1f %5d %8d" % (
                name, figures["cells"], figures["cell_area"], figures["macros"],
                figures["setup_WC"], figures["hold_WC"], figures["setup_BC"], figures["hold_BC"],
                figures["drc"], figures["unrouted"]))
            slacks = [figures[f"{kind}_{corner}"] for corner in CORNERS for kind in ("setup", "hold")]
            if min(slacks) < 0 or figures["drc"] or figures["unrouted"]:
                missed.append(run)
    if missed:
        print("pnr: missed on " + " ".join(missed))
    if failed:
        print("pnr: no result for " + " ".join(failed))
    if missed or failed:
        sys.exit(1)
    print("pnr: every unit and piece routed and met at WC and BC")

if __name__ == "__main__":
    main()
