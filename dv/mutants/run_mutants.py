#!/usr/bin/env python3
# Mutant runner

import argparse
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

COPIED = ["Makefile", "rtl", "dv", "model", "syn"]
LATER = [("rtl/top", "each mutant would need a top testbench build of 10 to 20 minutes"),
         ("rtl/common/asap7", "macro simulation models, not product logic")]
MAX_WAIVED = 2


def collapse(text):
    return " ".join(text.split())


def read_table(path):
    rows = []
    for text in path.read_text().splitlines():
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if len(fields) != 8:
            sys.exit(f"mutants: bad table row, {len(fields)} fields: {text}")
        keys = ["id", "unit", "file", "old", "new", "kind", "test", "status"]
        rows.append(dict(zip(keys, fields)))
    return rows


def clean_env():
    env = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        env.pop(name, None)
    return env


def descendants(pid):
    children = {}
    for stat in Path("/proc").glob("[0-9]*/stat"):
        try:
            parent = int(stat.read_text().rpartition(")")[2].split()[1])
        except (OSError, IndexError, ValueError):
            continue
        children.setdefault(parent, []).append(int(stat.parent.name))
    found = []
    waiting = [pid]
    while waiting:
        for child in children.get(waiting.pop(), []):
            found.append(child)
            waiting.append(child)
    return found


# Stop a command and everything it started
# Killing make alone leaves Verilator and the compiler running as orphans, so the tree is frozen
# first, collected again until no new process appears, and then killed.
def kill_tree(process):
    stopped = set()
    while True:
        fresh = [pid for pid in [process.pid] + descendants(process.pid) if pid not in stopped]
        if not fresh:
            break
        for pid in fresh:
            try:
                os.kill(pid, signal.SIGSTOP)
            except ProcessLookupError:
                pass
            stopped.add(pid)
    for pid in stopped:
        try:
            os.kill(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    process.wait()


def run(command, log, timeout, cwd=None):
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                   env=clean_env())
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            kill_tree(process)
            return None


VERDICT = Path(__file__).resolve().parent.parent / "verdict.sh"


# Judge a run with the suite's verdict script
def passed(code, log):
    if code is None:
        return False
    done = subprocess.run([str(VERDICT), str(code), str(log)], stdout=subprocess.PIPE,
                          stderr=subprocess.STDOUT, text=True)
    verdict = done.stdout.strip()
    if done.returncode not in (0, 1) or verdict not in ("pass", "fail"):
        sys.exit(f"mutants: verdict script {VERDICT} failed: {verdict}")
    return verdict == "pass"


def kill_reason(code, log):
    text = Path(log).read_text(errors="replace")
    if "watchdog" in text.lower():
        return "cycle watchdog"
    if "FAIL" in text:
        return "test check"
    if "Assertion failed" in text:
        named = [name for name, time in failures(log) if time is not None]
        return f"bound assertion {named[0]}" if named else "bound assertion"
    if code != 0:
        return f"exit {code}"
    return "no PASS line"


# List the checks that failed in a log, in the order they were printed
# Verilator prints an assertion as "[<time>] %Error: <file>:<line>: Assertion failed in
# <scope>.<label>: <message>". A bench check carries no time.
ASSERTION = re.compile(r"^\[(\d+)\] %Error: \S+: Assertion failed in (\S+?): ")


def failures(log):
    found = []
    for text in Path(log).read_text(errors="replace").splitlines():
        hit = ASSERTION.match(text)
        if hit:
            found.append((hit.group(2).rsplit(".", 1)[-1], int(hit.group(1))))
        elif text.startswith(("FAIL", "ERROR")) or "%Fatal" in text:
            found.append(("watchdog" if "watchdog" in text.lower() else "test check", None))
    return found


# Tell whether the probe's own assertion fired first
# The first failure and every assertion of the same time form the first cycle. An assertion that
# failed under a raised error limit does not always fail the run, so any message counts.
def probe_outcome(row, code, log):
    found = failures(log)
    if not found:
        if passed(code, log):
            return "survives", f"{row['test']} passes with the fault"
        return "other", f"exit {code} without a check message"
    target = row["kind"]
    name, time = found[0]
    first = [name]
    if time is not None:
        first = []
        for name, when in found:
            if when != time:
                break
            if name not in first:
                first.append(name)
    if target in first:
        others = [name for name in first if name != target]
        beside = f", with {' '.join(others)} in the same cycle" if others else ", alone in its cycle"
        return "fires", f"{target} at {time}{beside}"
    when = [time for name, time in found if name == target]
    if not when:
        return "other", f"{' '.join(first)} first, {target} never"
    beside = sorted({name for name, time in found if time == when[0] and name != target})
    company = f" with {' '.join(beside)}" if beside else " alone"
    return "other", f"{' '.join(first)} first, {target} at {when[0]}{company}"


def read_durations(path):
    took = {}
    if path and path.is_file():
        for text in path.read_text().splitlines():
            fields = text.split()
            if len(fields) == 2 and not text.startswith("#") and fields[1].isdigit():
                took[fields[0]] = int(fields[1])
    return took


def suite_command(test_list, test):
    for text in Path(test_list).read_text().splitlines():
        name, _, command = text.partition(" ")
        if name == test:
            return command
    return None


# Find the old line, first in the named file, then anywhere in its unit
def locate(root, row):
    named = root / row["file"]
    target = collapse(row["old"])
    if named.is_file():
        hits = [i for i, t in enumerate(named.read_text().splitlines()) if collapse(t) == target]
        if len(hits) == 1:
            return named, hits[0], None
        if len(hits) > 1:
            return None, None, f"old line occurs {len(hits)} times in {row['file']}"
    folder = root / "rtl" / row["unit"]
    found = []
    for path in sorted(folder.rglob("*.sv*")):
        if "asap7" in path.relative_to(folder).parts:
            continue
        for i, text in enumerate(path.read_text().splitlines()):
            if collapse(text) == target:
                found.append((path, i))
    if len(found) != 1:
        return None, None, f"old line occurs {len(found)} times in rtl/{row['unit']}"
    return found[0][0], found[0][1], None


# Check that the copy differs from the tree in exactly the planted line
def check_copy(root, copy, changed, index, new):
    differing = []
    for name in COPIED:
        source = root / name
        paths = [source] if source.is_file() else sorted(p for p in source.rglob("*") if p.is_file())
        for path in paths:
            relative = path.relative_to(root)
            if (copy / relative).read_bytes() != path.read_bytes():
                differing.append(relative)
    if differing != [changed]:
        return f"copy differs in {[str(p) for p in differing]}"
    before = (root / changed).read_text().splitlines()
    after = (copy / changed).read_text().splitlines()
    lines = [i for i in range(max(len(before), len(after)))
             if i >= len(before) or i >= len(after) or before[i] != after[i]]
    if lines != [index] or collapse(after[index]) != collapse(new):
        return f"copy differs in lines {lines}"
    return None


def prove(root, copy, work, status):
    template = root / status.split()[1]
    if not template.is_file():
        return False, f"proof {template.relative_to(root)} missing"
    if shutil.which("eqy") is None:
        return False, "eqy not found"
    script = work / template.name
    script.write_text(template.read_text().replace("@GOLD@", str(root)).replace("@GATE@", str(copy)))
    log = work / "eqy.log"
    code = run(["eqy", "-f", str(script), "-d", str(work / "eqy"), "-j", "1"], log, 1800)
    text = log.read_text(errors="replace")
    if code == 0 and "Successfully proved designs equivalent" in text:
        return True, "proved by eqy"
    return False, f"eqy did not prove it (log {log})"


# Run one mutant and drop its copy
# Only the logs stay, because 30 copies with their bench builds fill several gigabytes. A copy
# that cannot be written counts as an error of that mutant.
def mutate(args, root, row):
    work = args.build / row["id"]
    try:
        return mutate_copy(args, root, row)
    except OSError as problem:
        return row, "error", f"copy or log failed ({problem})", 0
    finally:
        if not args.keep_copies:
            for folder in (work / "src", work / "build"):
                shutil.rmtree(folder, ignore_errors=True)


def mutate_copy(args, root, row):
    work = args.build / row["id"]
    copy = work / "src"
    build = work / "build"
    start = time.time()

    def result(kind, detail):
        took = int(time.time() - start)
        return row, kind, f"{detail}, {took}s", took

    # Copy the tree and plant the fault
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    path, index, problem = locate(root, row)
    if problem:
        return result("error", problem)
    for name in COPIED:
        source = root / name
        if source.is_dir():
            shutil.copytree(source, copy / name, ignore=shutil.ignore_patterns("build"))
        elif source.is_file():
            copy.mkdir(exist_ok=True)
            shutil.copy2(source, copy / name)
    relative = path.relative_to(root)
    lines = (copy / relative).read_text().splitlines(keepends=True)
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    (copy / relative).write_text("".join(lines))
    problem = check_copy(root, copy, relative, index, row["new"])
    if problem:
        return result("error", problem)
    moved = "" if str(relative) == row["file"] else f" (found in {relative})"

    # Build the bench in the copy and take its suite command line
    # The copy keeps the suite's build flags, coverage included, so the base check of the suite's
    # own binary stands for it. Its generated C++ names the tree's own sources, so the compiler
    # cache serves every file the fault leaves alone.
    test = row["test"].removeprefix("unit_")
    make = ["make", "-C", str(copy), f"BUILD_DIR={build}", f"JOBS={args.build_jobs}",
            f"SOURCE_ROOT={root}"] + args.make_var
    if run(make + [f"{build}/test_list.txt"], work / "list.log", 300) != 0:
        return result("error", "no test list")
    command = suite_command(build / "test_list.txt", row["test"])
    if command is None:
        return result("error", f"{row['test']} is not in the suite")
    binary = command.split()[0]
    code = run(make + [binary], work / "build.log", args.build_timeout)
    if code is None:
        return result("error", f"build of {test} hit the {args.build_timeout}s limit")
    if code != 0:
        return result("error", f"build of {test} failed (log {work / 'build.log'})")

    # Run the bench and judge it
    log = work / "run.log"
    code = run(["bash", "-c", " ".join([command] + args.run_arg)], log, args.run_timeout, cwd=copy)
    if code is None and args.probes and failures(log):
        kind, detail = probe_outcome(row, code, log)
        return result(kind, f"{detail}, run stopped at the {args.run_timeout}s limit{moved}")
    if code is None:
        return result("error", f"run hit the {args.run_timeout}s limit")
    if code < 0 or code > 128:
        return result("error", f"run crashed with code {code} (log {log})")
    if args.probes:
        kind, detail = probe_outcome(row, code, log)
        return result(kind, detail + moved)
    if not passed(code, log):
        return result("killed", kill_reason(code, log) + moved)
    status = row["status"]
    if status.startswith("proved"):
        proved, detail = prove(root, copy, work, status)
        return result("proved" if proved else "survived", detail + moved)
    if status.startswith("waived"):
        return result("waived", status.partition(" ")[2] + moved)
    return result("survived", f"{row['test']} passes with the fault" + moved)


def file_hash(path):
    digest = hashlib.sha256()
    with open(path, "rb") as data:
        for block in iter(lambda: data.read(1 << 20), b""):
            digest.update(block)
    return digest.hexdigest()


# Find the suite's own pass of a test on the current binary
# The suite runner leaves each test's command, binary hash and exit code next to its log. Its run
# counts only when the command is the one in the list, the run ended after the binary was last
# built and the binary still has the hash it had when the run started.
def suite_pass(args, command, test):
    if args.suite_logs is None:
        return None
    log, code, used, built = (args.suite_logs / f"{test}.{kind}"
                              for kind in ("log", "rc", "cmd", "bin"))
    binary = Path(command.split()[0])
    if not all(path.is_file() for path in (log, code, used, built, binary)):
        return None
    if used.read_text().strip() != command.strip():
        return None
    if code.stat().st_mtime < binary.stat().st_mtime:
        return None
    if built.read_text().strip() != file_hash(binary):
        return None
    text = code.read_text().strip()
    if not text.isdigit() or not passed(int(text), log):
        return None
    return log


# Check a named test on the unmodified tree
# A pass of the suite on the same binary stands, and any other case runs the test here. Its
# coverage data then goes next to its log, to leave the suite's data as make coverage reads it.
def check_base(args, root, test):
    command = suite_command(args.list, test)
    if command is None:
        return test, "is not in the suite", ""
    if suite_pass(args, command, test):
        return test, None, " in the suite run"
    log = args.build / f"{test}.base.log"
    words = [f"+verilator+coverage+file+{args.build / test}.base.dat"
             if word.startswith("+verilator+coverage+file+") else word for word in command.split()]
    code = run(["bash", "-c", " ".join(words)], log, args.run_timeout, cwd=root)
    if not passed(code, log):
        return test, f"fails without a fault (log {log})", ""
    return test, None, ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", type=Path, default=Path("."))
    parser.add_argument("--table", type=Path, default=Path("dv/mutants/mutants.tsv"))
    parser.add_argument("--list", type=Path, required=True)
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--build-jobs", type=int, default=1)
    parser.add_argument("--build-timeout", type=int, default=2400)
    parser.add_argument("--run-timeout", type=int, default=600)
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--durations", type=Path)
    parser.add_argument("--mutant-durations", type=Path)
    parser.add_argument("--suite-logs", type=Path)
    parser.add_argument("--keep-copies", action="store_true")
    parser.add_argument("--probes", action="store_true",
                        help="the class column names the assertion that must fire first")
    parser.add_argument("--make-var", action="append", default=[],
                        help="NAME=VALUE for the build of each copy")
    parser.add_argument("--run-arg", action="append", default=[],
                        help="argument added to the command of each faulty run")
    args = parser.parse_args()
    root = args.root.resolve()
    args.build = args.build.resolve()
    args.build.mkdir(parents=True, exist_ok=True)
    started = time.time()
    label = "probes" if args.probes else "mutants"

    rows = read_table(root / args.table)
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    errors = 0
    if sum(row["status"].startswith("waived") for row in rows) > MAX_WAIVED:
        print(f"mutants: more than {MAX_WAIVED} mutants are waived")
        errors += 1
    units = {}
    for row in rows:
        units.setdefault(row["unit"], []).append(row["id"])
    for unit, ids in units.items():
        print(f"{label}: {unit:10} {len(ids)} faults ({' '.join(ids)})")
    if not args.probes:
        for folder, reason in LATER:
            print(f"mutants: {folder} still to come, {reason}")

    # Run every named test on the unmodified tree first
    tests = sorted({row["test"] for row in rows})
    print(f"{label}: checking {len(tests)} tests without faults on {args.jobs} jobs")
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(check_base, args, root, test) for test in tests]
        for future in as_completed(futures):
            test, problem, where = future.result()
            if problem:
                print(f"{label}: {test} {problem}", flush=True)
                errors += 1
            else:
                print(f"{label}: {test} passes without a fault{where}", flush=True)
    if errors:
        print(f"{label}: {errors} errors before any fault ran")
        return 1

    # Run the faults, the longest first
    # A mutant's own recorded time goes first, because a fault that hangs its bench runs to the
    # watchdog, far beyond the test's time in the suite. A mutant without a record takes its test's.
    if args.probes:
        counts = {"fires": 0, "other": 0, "survives": 0, "error": 0}
    else:
        counts = {"killed": 0, "proved": 0, "waived": 0, "survived": 0, "error": 0}
    changed = 0
    print(f"{label}: running {len(rows)} faults on {args.jobs} jobs")
    took_test = read_durations(args.durations)
    took_mutant = read_durations(args.mutant_durations)
    ordered = sorted(rows, key=lambda row: -took_mutant.get(row["id"], took_test.get(row["test"], 0)))
    record = args.build / "durations.txt"
    record.write_text("")
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(mutate, args, root, row) for row in ordered]
        for future in as_completed(futures):
            row, kind, detail, took = future.result()
            counts[kind] += 1
            with record.open("a") as out:
                out.write(f"{row['id']} {took}\n")
            note = ""
            if args.probes and kind != row["status"].split()[0]:
                changed += 1
                note = f", table says {row['status'].split()[0]}"
            print(f"{label}: {row['id']} {row['unit']:10} {row['test']:28} {kind} ({detail}{note})",
                  flush=True)

    minutes = (time.time() - started) / 60
    if args.probes:
        print(f"probes: {counts['fires']} fire, {counts['other']} caught by another check first, "
              f"{counts['survives']} survive, {counts['error']} errors, {changed} differ from the "
              f"table in {minutes:.1f} minutes")
        return 1 if changed or counts["error"] else 0
    print(f"mutants: {counts['killed']} killed, {counts['proved']} proved, {counts['waived']} waived, "
          f"{counts['survived']} survived, {counts['error']} errors in {minutes:.1f} minutes")
    return 1 if counts["survived"] or counts["error"] else 0


if __name__ == "__main__":
    sys.exit(main())
