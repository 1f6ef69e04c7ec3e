#!/usr/bin/env python3
"""Coverage report of the RTL and the cover points."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ARMS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}
LINE_COMMENTS = {"block", "if", "elsif", "else", "case"}
RECORD = re.compile(r"^C '(.*)' (\d+)$")
LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b")
GROUP = re.compile(r"^\s*covergroup\s+(\w+)")
OPENERS = re.compile(r"\b(begin|function|task|case|casez|casex)\b")
CLOSERS = re.compile(r"\b(end|endfunction|endtask|endcase)\b")


class ReportError(Exception):
    pass


def collapse(text):
    return " ".join(text.split())


# Find the data file of every test in the suite list
def test_files(list_path, known_path, cov_dir):
    names = [line.split()[0] for line in Path(list_path).read_text().splitlines()
             if line.strip() and not line.startswith("#")]
    if not names:
        raise ReportError(f"no tests in {list_path}")
    known = set()
    if known_path and Path(known_path).exists():
        known = {line.split()[0] for line in Path(known_path).read_text().splitlines()
                 if line.strip() and not line.startswith("#")}
    found, missing, waived = [], [], []
    for name in names:
        path = Path(cov_dir) / f"{name}.dat"
        if path.exists() and path.stat().st_size > 0:
            found.append(path)
        elif name in known:
            waived.append(name)
        else:
            missing.append(name)
    return found, missing, waived


# Parse a coverage file, failing on any line that is not a point
def parse(path):
    points = []
    for number, line in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if number == 1 and line.startswith("# SystemC::Coverage"):
            continue
        match = RECORD.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {line[:80]}")
        keys = {}
        for field in match.group(1).split("\x01"):
            if field:
                key, _, value = field.partition("\x02")
                keys[key] = value
        if not {"f", "l", "t"} <= keys.keys():
            raise ReportError(f"{path}:{number}: point without file, line or type")
        keys["count"] = int(match.group(2))
        points.append(keys)
    if not points:
        raise ReportError(f"{path}: no coverage points")
    return points


def relative(root, name):
    path = Path(name)
    if path.is_absolute():
        try:
            return path.resolve().relative_to(root).as_posix()
        except ValueError:
            return path.as_posix()
    return path.as_posix()


# Lines of a point, without the generate header that Verilator lists ahead of an arm
def span(point):
    first = int(point["l"])
    lines = set()
    for part in point.get("S", "").split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        low, high = int(low), int(high or low)
        if high >= first:
            lines.update(range(low, high + 1))
    return lines or {first}


# Find the source lines that an exclusion names
def exclusion_lines(root, entry):
    path = root / entry["file"]
    if not path.exists():
        raise ReportError(f"{entry['where']}: file not found: {entry['file']}")
    text = path.read_text().splitlines()
    pattern = collapse(entry["pattern"])
    hits = [i for i, line in enumerate(text, 1) if pattern in collapse(line)]
    if len(hits) != 1:
        raise ReportError(f"{entry['where']}: pattern found {len(hits)} times in "
                          f"{entry['file']}")
    start = hits[0]
    if entry["kind"] == "line":
        return {start}
    depth = 0
    for number in range(start, len(text) + 1):
        code = text[number - 1].split("//")[0]
        depth += len(OPENERS.findall(code)) - len(CLOSERS.findall(code))
        if depth <= 0:
            return set(range(start, number + 1))
    raise ReportError(f"{entry['where']}: block at line {start} has no end")


def read_exclusions(path):
    entries, covers = [], {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ")]
        where = f"{path}:{number}"
        if fields[0] in ("line", "block") and len(fields) == 4 and all(fields):
            entries.append({"kind": fields[0], "file": fields[1], "pattern": fields[2],
                            "reason": fields[3], "where": where})
        elif fields[0] == "cover" and len(fields) == 3 and all(fields):
            covers[fields[1]] = fields[2]
        else:
            raise ReportError(f"{where}: malformed entry")
    return entries, covers


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", type=Path, required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--known")
    parser.add_argument("--cov-dir", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--covers", required=True)
    parser.add_argument("--bar", type=float, default=90.0)
    parser.add_argument("--merged", required=True)
    parser.add_argument("--annotate")
    parser.add_argument("--uncovered", type=int, default=6)
    args = parser.parse_args()
    root = args.root.resolve()

    # Merge the data of the last suite run
    found, missing, waived = test_files(args.list, args.known, args.cov_dir)
    print(f"coverage: merging {len(found)} data files")
    for name in waived:
        print(f"coverage: no data from {name}, a listed known issue that failed")
    if missing:
        raise ReportError(f"no coverage data from {len(missing)} tests: {' '.join(missing)}")
    merge = subprocess.run(["verilator_coverage", "--write", args.merged] +
                           [str(path) for path in found], capture_output=True, text=True)
    if merge.returncode != 0:
        raise ReportError(f"verilator_coverage failed: {merge.stderr.strip()}")
    if args.annotate:
        subprocess.run(["verilator_coverage", "--annotate", args.annotate, args.merged],
                       capture_output=True, text=True, check=False)
    points = parse(args.merged)

    # Group the RTL points by file, line, column and kind over instances and builds
    rtl, covers = {}, {}
    for point in points:
        name = relative(root, point["f"])
        kind = point["t"]
        if kind in ("line", "branch") and name.startswith("rtl/") and \
                not name.startswith("rtl/common/asap7/"):
            comment = point.get("o", "")
            key = (name, int(point["l"]), point.get("n", ""), comment)
            entry = rtl.setdefault(key, {"count": 0, "span": set()})
            entry["count"] += point["count"]
            entry["span"] |= span(point)
        elif kind in ("user", "covergroup") and name.startswith("dv/coverage/"):
            label = point["h"].split(".")[-1] if kind == "user" else point["h"]
            covers[label] = covers.get(label, 0) + point["count"]
    if not rtl:
        raise ReportError("no RTL line or branch points in the data")

    # Apply the exclusions, each of which must cover unhit points only
    entries, cover_reasons = read_exclusions(args.exclusions)
    excluded = defaultdict(set)
    for entry in entries:
        lines = exclusion_lines(root, entry)
        matched = [key for key in rtl if key[0] == entry["file"] and key[1] in lines]
        if not matched:
            raise ReportError(f"{entry['where']}: exclusion matches no coverage point")
        hit = [key for key in matched if rtl[key]["count"] > 0]
        if hit:
            raise ReportError(f"{entry['where']}: excluded code was hit at line {hit[0][1]}")
        for key in matched:
            rtl[key]["excluded"] = True
            excluded[entry["file"]] |= (rtl[key]["span"] & lines) | {key[1]}
    print(f"coverage: {len(entries)} exclusions applied")

    # Count lines and branches per unit
    line_hits = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    for (name, _, _, comment), entry in rtl.items():
        unit = name.split("/")[1]
        if comment in ARMS and not entry.get("excluded"):
            branches[unit][1] += 1
            branches[unit][0] += entry["count"] > 0
        if comment in LINE_COMMENTS:
            for number in entry["span"] - excluded[name]:
                key = (name, number)
                line_hits[unit][key] = line_hits[unit].get(key, False) or entry["count"] > 0

    units = sorted(set(line_hits) | set(branches))
    print(f"{'unit':<12} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>8}")
    total_lines, total_branches = [0, 0], [0, 0]
    for unit in units:
        hit, total = sum(line_hits[unit].values()), len(line_hits[unit])
        b_hit, b_total = branches[unit]
        total_lines = [total_lines[0] + hit, total_lines[1] + total]
        total_branches = [total_branches[0] + b_hit, total_branches[1] + b_total]
        print(f"{unit:<12} {hit:>7}/{total:<7} {percent(hit, total):>6.1f}% "
              f"{b_hit:>7}/{b_total:<7} {percent(b_hit, b_total):>7.1f}%")
    line_pct, branch_pct = percent(*total_lines), percent(*total_branches)
    print(f"{'total':<12} {total_lines[0]:>7}/{total_lines[1]:<7} {line_pct:>6.1f}% "
          f"{total_branches[0]:>7}/{total_branches[1]:<7} {branch_pct:>7.1f}%")

    # List the largest uncovered stretches of each unit
    print("largest uncovered areas:")
    for unit in units:
        runs = []
        for name, number in sorted(key for key, hit in line_hits[unit].items() if not hit):
            if runs and runs[-1][0] == name and number <= runs[-1][2] + 3:
                runs[-1][2] = number
                runs[-1][3] += 1
            else:
                runs.append([name, number, number, 1])
        for name, low, high, count in sorted(runs, key=lambda run: -run[3])[:args.uncovered]:
            print(f"  {unit:<10} {name}:{low}-{high} ({count} lines)")

    # Report every cover point
    expected = set()
    for path in sorted(Path(args.covers).glob("*.sv")):
        for line in path.read_text().splitlines():
            for pattern in (LABEL, GROUP):
                match = pattern.match(line)
                if match:
                    expected.add(match.group(1))
    present = {label.split(".")[0] for label in covers} | set(covers)
    absent = sorted(expected - present)
    print(f"cover points: {len(covers)}")
    unhit = []
    for label in sorted(covers):
        print(f"  {covers[label]:>12}  {label}")
        if covers[label] == 0:
            unhit.append(label)
    print(f"unhit cover points: {len(unhit)}")
    for label in unhit:
        print(f"  {label}: {cover_reasons.get(label, 'no reason given')}")
    unexplained = [label for label in unhit if label not in cover_reasons]
    stale = sorted(label for label in cover_reasons if covers.get(label, 0) > 0)
    for label in stale:
        print(f"  {label}: listed as unhit but hit {covers[label]} times")

    # Judge the run
    failures = []
    if line_pct < args.bar:
        failures.append(f"line coverage {line_pct:.1f}% is below {args.bar:.0f}%")
    if branch_pct < args.bar:
        failures.append(f"branch coverage {branch_pct:.1f}% is below {args.bar:.0f}%")
    if absent:
        failures.append(f"cover points missing from the data: {' '.join(absent)}")
    if unexplained:
        failures.append(f"{len(unexplained)} unhit cover points have no written reason: "
                        f"{' '.join(unexplained)}")
    if stale:
        failures.append(f"{len(stale)} cover points listed as unhit were hit")
    for failure in failures:
        print(f"coverage: FAIL {failure}")
    if failures:
        return 1
    print("coverage: pass")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError, ValueError) as error:
        print(f"coverage: FAIL {error}")
        sys.exit(1)
