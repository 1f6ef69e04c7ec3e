#!/usr/bin/env python3
"""Coverage-directed knob search"""

import argparse
import concurrent.futures
import json
import math
import os
import random
import re
import shutil
import subprocess
import sys
import time

# Knob ranges for short runs: name, low, high, chance of the low value
KNOBS = [
    ("mps", 0, 4, 0.4),
    ("queues", 1, 16, 0.1),
    ("sq_depth_min", 2, 16, 0.2),
    ("sq_depth_max", 2, 64, 0.1),
    ("cq_depth_min", 2, 16, 0.2),
    ("cq_depth_max", 2, 64, 0.1),
    ("commands", 2, 16, 0.0),
    ("gap_max", 0, 200, 0.2),
    ("db_pct", 0, 100, 0.1),
    ("db_per_cmd", 0, 1, 0.7),
    ("head_db_pct", 0, 100, 0.1),
    ("wrr", 0, 1, 0.6),
    ("hpw", 0, 15, 0.1),
    ("mpw", 0, 15, 0.1),
    ("lpw", 0, 15, 0.1),
    ("burst", 0, 7, 0.3),
    ("write_pct", 0, 100, 0.1),
    ("blocks_max", 1, 32, 0.1),
    ("offset_pct", 0, 100, 0.2),
    ("list_pct", 0, 60, 0.3),
    ("list_pages_max", 3, 40, 0.2),
    ("list_offset_pct", 0, 100, 0.2),
    ("chain_end_pct", 0, 100, 0.3),
    ("last_slot_pct", 0, 100, 0.3),
    ("latency", 20, 1400, 0.0),
    ("ar_bp_pct", 0, 60, 0.4),
    ("aw_bp_pct", 0, 60, 0.4),
    ("w_bp_pct", 0, 60, 0.4),
    ("r_gap_pct", 0, 50, 0.4),
    ("reorder", 0, 1, 0.5),
    ("interleave", 0, 1, 0.5),
    ("reorder_spread", 1, 128, 0.1),
    ("service_min", 1, 100, 0.1),
    ("service_max", 1, 2000, 0.1),
    ("cmd_bp_pct", 0, 60, 0.4),
    ("h2d_bp_pct", 0, 60, 0.4),
    ("packet_beats", 1, 128, 0.1),
    ("cpl_gap_pct", 0, 50, 0.4),
    ("d2h_gap_pct", 0, 50, 0.4),
    ("bar_bp_pct", 0, 50, 0.4),
    ("mbx_bp_pct", 0, 50, 0.4),
    ("err_drain_gap", 0, 20, 0.4),
    ("status_pct", 0, 30, 0.5),
    ("read_err_pct", 0, 20, 0.6),
    ("write_err_pct", 0, 20, 0.6),
    ("list_err_pct", 0, 20, 0.6),
    ("entry_err_pct", 0, 20, 0.6),
    ("coal_thr", 0, 15, 0.6),
    ("coal_time", 0, 8, 0.5),
    ("coal_tick", 100, 5000, 0.0),
    ("cd_pct", 0, 100, 0.5),
    ("disable_at", 0, 40000, 0.7),
    ("reset_at", 0, 40000, 0.8),
]

# Branch arms as make coverage counts them, summed over instances and builds
BRANCH_KINDS = ("if", "elsif", "else", "case", "cond_then", "cond_else")
POINT_TYPES = ("line", "branch")
RTL_PATH = re.compile(r"(?:^|/)(rtl/.+)$")
ASAP7_PATH = "rtl/common/asap7/"


def log(message):
    print(f"cdg: {message}", flush=True)


# Coverage data

def parse_point(key):
    fields = {}
    for item in key.split("\x01"):
        if "\x02" in item:
            name, value = item.split("\x02", 1)
            fields[name] = value
    return fields


def point_id(fields):
    """File under rtl/, line, column and kind, or None for any other point"""
    match = RTL_PATH.search(os.path.normpath(fields.get("f", "")))
    if (not match or match.group(1).startswith(ASAP7_PATH)
            or fields.get("t") not in POINT_TYPES):
        return None
    return (match.group(1), int(fields.get("l", "0")), fields.get("n", ""), fields.get("o", ""))


def read_coverage(path):
    """Hit count of every RTL line and branch point, summed over its instances"""
    counts = {}
    pattern = re.compile(r"^C '(.*)' (\d+)\s*$")
    with open(path, encoding="latin-1") as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            match = pattern.match(line)
            if not match:
                raise ValueError(f"{path} line {number} unparsed")
            ident = point_id(parse_point(match.group(1)))
            if ident is not None:
                counts[ident] = counts.get(ident, 0) + int(match.group(2))
    if not counts:
        raise ValueError(f"{path} holds no RTL line or branch points")
    return counts


class Design:
    """Branch arms of the RTL and the neighbors that measure closeness"""

    def __init__(self, points):
        self.branches = sorted(key for key in points if key[3] in BRANCH_KINDS)
        self.branch_set = set(self.branches)
        self.neighbors = {}
        by_file = {}
        for key in points:
            by_file.setdefault(key[0], []).append(key)

        # Sibling arms share the statement's line, and the point just above encloses or precedes it
        for keys in by_file.values():
            keys.sort(key=lambda item: (item[1], item[2], item[3]))
            for index, key in enumerate(keys):
                if key[3] not in BRANCH_KINDS:
                    continue
                near = [other for other in keys if other[1] == key[1] and other != key]
                for back in range(index - 1, -1, -1):
                    if keys[back][1] < key[1]:
                        near.append(keys[back])
                        break
                self.neighbors[key] = near


def reach(design, counts, key):
    return max((counts.get(other, 0) for other in design.neighbors.get(key, [])), default=0)


# Candidates

def repair(knobs):
    """Keep a run short and inside what the test checks"""
    page = 4096 << knobs["mps"]

    # Lists of up to 256 KiB and about 512 KiB of data in all, so a run takes a minute or two
    knobs["list_pages_max"] = max(3, min(knobs["list_pages_max"], (256 << 10) // page))
    share = knobs["list_pct"] / 100.0
    per_command = (share * (3 + knobs["list_pages_max"]) / 2 * page
                   + (1 - share) * knobs["blocks_max"] / 2 * 512)
    while knobs["queues"] * knobs["commands"] * per_command > (512 << 10):
        if knobs["commands"] > 2:
            knobs["commands"] -= 1
        elif knobs["queues"] > 1:
            knobs["queues"] -= 1
        else:
            break
    return knobs


def random_knobs(rng):
    knobs = {}
    for name, low, high, zero in KNOBS:
        knobs[name] = low if rng.random() < zero else rng.randint(low, high)
    return repair(knobs)


def mutate(rng, knobs, rate):
    child = dict(knobs)
    for name, low, high, zero in KNOBS:
        if rng.random() >= rate:
            continue
        if rng.random() < zero:
            child[name] = low
        elif rng.random() < 0.5:
            span = max(1, (high - low) // 8)
            child[name] = min(high, max(low, child[name] + rng.randint(-span, span)))
        else:
            child[name] = rng.randint(low, high)
    return repair(child)


def crossover(rng, first, second):
    return {name: (first if rng.random() < 0.5 else second)[name] for name, _, _, _ in KNOBS}


def write_knobs(path, knobs, header):
    with open(path, "w") as handle:
        for line in header:
            handle.write(f"# {line}\n")
        for name, _, _, _ in KNOBS:
            handle.write(f"{name} {knobs[name]}\n")


def run_candidate(args, folder, knobs):
    os.makedirs(folder, exist_ok=True)
    knob_path = os.path.join(folder, "candidate.knobs")
    coverage_path = os.path.join(folder, "coverage.dat")
    log_path = os.path.join(folder, "run.log")
    write_knobs(knob_path, knobs, ["Candidate of the coverage-directed search"])
    if os.path.exists(coverage_path):
        os.remove(coverage_path)
    command = [args.bin, "+TEST=knobs", f"+SEED={args.sim_seed}", f"+KNOBS={knob_path}",
               f"+MAX_CYCLES={args.max_cycles}", f"+verilator+coverage+file+{coverage_path}"]
    started = time.time()
    status = "pass"
    try:
        with open(log_path, "w") as output:
            result = subprocess.run(command, stdout=output, stderr=subprocess.STDOUT,
                                    timeout=args.timeout, cwd=folder)
        text = open(log_path, errors="replace").read()
        passed = (result.returncode == 0 and re.search(r"^PASS", text, re.M)
                  and not re.search(r"^FAIL", text, re.M))
        if not passed:
            status = "fail"
    except subprocess.TimeoutExpired:
        status = "timeout"
    cycles = 0
    text = open(log_path, errors="replace").read()

    # A hang also ends at the cycle limit, so such a run is a failure to look at
    if "watchdog after" in text:
        status = "cycle limit"
    match = re.search(r"errors, (\d+) cycles", text)
    if match:
        cycles = int(match.group(1))
    counts = None
    if status == "pass":
        if not os.path.exists(coverage_path):
            status = "no coverage"
        else:
            counts = read_coverage(coverage_path)
    return {"knobs": knobs, "status": status, "counts": counts, "seconds": time.time() - started,
            "cycles": cycles, "folder": folder}


# Fitness: newly covered branches, then closeness to the uncovered ones

def score(design, covered, best_reach, result):
    counts = result["counts"]
    if counts is None:
        result["new"] = []
        result["closeness"] = 0.0
        result["fitness"] = -1.0
        return
    result["new"] = [key for key in design.branches
                     if counts.get(key, 0) > 0 and key not in covered]
    terms = []
    for key, best in best_reach.items():
        if key in covered or best <= 0:
            continue
        terms.append(math.log1p(reach(design, counts, key)) / math.log1p(best))
    result["closeness"] = sum(terms) / len(terms) if terms else 0.0
    result["fitness"] = len(result["new"]) + result["closeness"]


def tournament(rng, population, size=3):
    entrants = rng.sample(population, min(size, len(population)))
    return max(entrants, key=lambda item: item["fitness"])["knobs"]


def main():
    parser = argparse.ArgumentParser(description="Coverage-directed search over the knobs test")
    parser.add_argument("--bin", required=True, help="coverage-instrumented top-level binary")
    parser.add_argument("--work", required=True, help="folder for candidates and results")
    parser.add_argument("--baseline", action="append", default=[],
                        help="coverage data to start from (repeatable)")
    parser.add_argument("--population", type=int, default=12)
    parser.add_argument("--generations", type=int, default=6)
    parser.add_argument("--minutes", type=float, default=0,
                        help="start no generation after this many minutes (0 for no limit)")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1, help="seed of the search itself")
    parser.add_argument("--sim-seed", type=int, default=1, help="seed of every simulation")
    parser.add_argument("--max-cycles", type=int, default=120000)
    parser.add_argument("--timeout", type=int, default=300, help="seconds per candidate")
    parser.add_argument("--mutation", type=float, default=0.15)
    parser.add_argument("--elite", type=int, default=2)
    args = parser.parse_args()

    # Each run starts in its own folder
    args.bin = os.path.abspath(args.bin)
    args.work = os.path.abspath(args.work)
    if not os.access(args.bin, os.X_OK):
        log(f"no binary {args.bin}")
        return 1
    rng = random.Random(args.seed)
    started = time.time()
    os.makedirs(args.work, exist_ok=True)
    winners_dir = os.path.join(args.work, "winners")
    shutil.rmtree(winners_dir, ignore_errors=True)
    os.makedirs(winners_dir)

    # Start from the baseline, or from nothing
    covered = set()
    design = None
    for path in args.baseline:
        counts = read_coverage(path)
        covered |= {key for key, count in counts.items() if count > 0}
        log(f"baseline {path}: {len(counts)} RTL points, {len(covered)} hit so far")

    if not args.baseline:
        log("no baseline, so the search starts from nothing")
    population = [random_knobs(rng) for _ in range(args.population)]
    seen = {}
    best_reach = {}
    winners = []
    failures = []
    history = []
    baseline_branches = None
    number = 0

    generations = 0
    for generation in range(args.generations):
        if args.minutes and time.time() - started > 60 * args.minutes:
            log(f"time limit of {args.minutes:g} minutes reached before generation {generation}")
            break
        generations += 1
        log(f"generation {generation}: {len(population)} candidates on {args.jobs} jobs")
        results = []
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = {}
            for knobs in population:
                # Reuse the run of a knob set seen before, because every run has the same seed
                signature = tuple(knobs[name] for name, _, _, _ in KNOBS)
                if signature in seen:
                    results.append(dict(seen[signature], generation=generation, gain=0, cached=True))
                    continue
                folder = os.path.join(args.work, "runs", f"g{generation:02d}_c{number:03d}")
                futures[pool.submit(run_candidate, args, folder, knobs)] = (number, signature)
                number += 1
            for future in concurrent.futures.as_completed(futures):
                result = future.result()
                result["id"], signature = futures[future]
                result["generation"] = generation
                seen[signature] = result
                results.append(result)
                log(f"  candidate {result['id']}: {result['status']}, {result['cycles']} cycles, "
                    f"{result['seconds']:.0f} s")

        # The design's points come from the first run that wrote coverage
        for result in results:
            if design is None and result["counts"] is not None:
                design = Design(result["counts"])
        if design is None or not design.branches:
            log("no candidate wrote coverage of RTL branches")
            return 1
        if baseline_branches is None:
            baseline_branches = len(design.branch_set & covered)
            log(f"{len(design.branches)} RTL branches, {baseline_branches} covered by the "
                "baseline")

        # Best neighbor reach seen so far for each uncovered branch
        for result in results:
            if result["counts"] is None:
                continue
            for key in design.branches:
                if key in covered:
                    continue
                value = reach(design, result["counts"], key)
                if value > best_reach.get(key, 0):
                    best_reach[key] = value
        for result in results:
            score(design, covered, best_reach, result)
            if result["status"] != "pass" and not result.get("cached"):
                failures.append(result)
        results.sort(key=lambda item: item["fitness"], reverse=True)

        # Accept the candidates that still add branches, best first
        for result in results:
            if result["counts"] is None:
                continue
            gain = [key for key in design.branches
                    if result["counts"].get(key, 0) > 0 and key not in covered]
            if not gain:
                continue
            covered |= set(gain)
            for key in gain:
                best_reach.pop(key, None)
            result["gain"] = len(gain)
            winners.append(result)
        total = len(design.branch_set & covered)
        log(f"generation {generation} done: best fitness {results[0]['fitness']:.3f}, "
            f"{total} of {len(design.branches)} branches covered "
            f"({100.0 * total / len(design.branches):.2f}%), {len(winners)} winners, "
            f"{time.time() - started:.0f} s")
        history.append({"generation": generation, "candidates": len(results),
                        "gained": sum(item.get("gain", 0) for item in results), "covered": total,
                        "best": results[0]["fitness"]})

        # Next generation: elites, then crossover and mutation of tournament picks
        ranked = [item for item in results if item["counts"] is not None] or results
        population = [item["knobs"] for item in ranked[:args.elite]]
        while len(population) < args.population:
            child = crossover(rng, tournament(rng, ranked), tournament(rng, ranked))
            population.append(mutate(rng, child, args.mutation))

    # Winning knob sets and the run's figures
    for order, result in enumerate(winners):
        name = f"cdg_{order:02d}"
        header = [
            "Generated by dv/cdg/search.py (make cdg); do not edit by hand",
            f"Search seed {args.seed}, generation {result['generation']}, candidate "
            f"{result['id']}, {result['gain']} branches new to the search, "
            f"{result['cycles']} cycles",
        ]
        write_knobs(os.path.join(winners_dir, f"{name}.knobs"), result["knobs"], header)
    uncovered = sorted(key for key in design.branches if key not in covered)
    with open(os.path.join(args.work, "uncovered.txt"), "w") as handle:
        for key in uncovered:
            handle.write(f"{key[0]}:{key[1]} column {key[2]} {key[3]}\n")
    wall = time.time() - started
    summary = {
        "candidates": number,
        "generations": generations,
        "population": args.population,
        "jobs": args.jobs,
        "seed": args.seed,
        "sim_seed": args.sim_seed,
        "baseline": args.baseline,
        "branches": len(design.branches),
        "baseline_branches": baseline_branches,
        "covered_branches": len(design.branch_set & covered),
        "gained": len(design.branch_set & covered) - baseline_branches,
        "winners": [{"name": f"cdg_{order:02d}", "gain": item["gain"], "cycles": item["cycles"],
                     "seconds": round(item["seconds"], 1), "folder": item["folder"]}
                    for order, item in enumerate(winners)],
        "failures": [{"status": item["status"], "folder": item["folder"]} for item in failures],
        "history": history,
        "wall_seconds": round(wall, 1),
    }
    with open(os.path.join(args.work, "summary.json"), "w") as handle:
        json.dump(summary, handle, indent=2)
    log(f"{number} candidates in {generations} generations, "
        f"{summary['gained']} branches gained over the baseline "
        f"({summary['covered_branches']} of {summary['branches']}), "
        f"{len(winners)} winners, {len(failures)} failed runs, {wall / 60:.1f} minutes")
    for item in failures:
        log(f"failed run: {item['status']} in {item['folder']}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
