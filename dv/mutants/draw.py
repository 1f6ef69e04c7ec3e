#!/usr/bin/env python3
# Mutant line draw

import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

TOTAL = 30
CONTROL_TOTAL = 15
UNITS = ["regs", "qctx", "sq_arb", "sq_fetch", "cmd_parse", "prp_walk", "rd_mover",
         "wr_mover", "cpl", "intr", "host_port", "ctrl", "common"]
TESTS = {
    "common/mbo_fifo.sv": "tb_mbo_fifo",
    "common/mbo_skid.sv": "tb_mbo_skid",
    "common/mbo_ram_sp.sv": "tb_mbo_ram",
    "common/mbo_ram_sp_macro.sv": "tb_mbo_ram",
    "common/mbo_ram_1r1w.sv": "tb_mbo_ram",
    "common/mbo_ram_1r1w_macro.sv": "tb_mbo_ram",
    "common/mbo_rst_sync.sv": "tb_mbo_rst_sync",
    "common/mbo_rr_arb.sv": "tb_mbo_rr_arb",
    "common/mbo_err_merge.sv": "tb_mbo_err_merge",
    "common/mbo_fn_count.sv": "tb_mbo_host_port",
    "common/mbo_reg_slice.sv": "tb_mbo_cmd_parse",
    "prp_walk/mbo_prp_list.sv": "tb_mbo_prp_walk_list",
}
UNIT_TESTS = {"regs": "tb_mbo_regs_ctrl", "ctrl": "tb_mbo_regs_ctrl", "qctx": "qctx",
              "sq_arb": "sq_arb", "sq_fetch": "tb_mbo_sq_fetch",
              "cmd_parse": "tb_mbo_cmd_parse", "prp_walk": "tb_mbo_prp_walk",
              "rd_mover": "tb_mbo_rd_mover", "wr_mover": "tb_mbo_wr_mover",
              "cpl": "tb_mbo_cpl_wr", "intr": "tb_mbo_intr", "host_port": "tb_mbo_host_port"}

SKIP = re.compile(r"^(end(\s*:\s*\w+)?|end else( begin)?|begin(\s*:\s*\w+)?|else( begin)?|endcase|"
                  r"default\s*:\s*;|[)}\]]+\s*[,;]?|[(\[{]|'\{|(logic|int|bit|integer|automatic|localparam|genvar)\b.*)$")
DECLARATION = re.compile(r"^\w+(::\w+)?(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*;$")
CONTROL_WORDS = {"state", "valid", "ready", "en", "enable", "we", "count", "cnt", "ptr", "pointer", "credit",
                 "credits", "busy", "pend", "pending", "full", "empty", "grant", "req", "request", "fire", "push",
                 "pop", "done", "stall", "hold", "room", "claim", "alloc", "free", "sent", "start", "stop", "flag",
                 "sel", "select", "armed", "active", "live", "drop", "retire", "kill", "mask", "sync", "last",
                 "first", "next", "take", "ok", "hit", "match", "wrap", "underflow", "overflow", "open", "close",
                 "waiting", "owner", "quiesce", "idle", "stopped", "resetting", "disabling", "tick", "load", "shst",
                 "due", "issue", "issued", "wait", "found", "any", "read", "write", "re", "ren", "wen", "accept",
                 "pick", "used", "closed"}


# List logic lines inside always blocks and assign statements
def candidates(path):
    lines = path.read_text().splitlines()
    inside_always = False
    inside_assign = False
    depth = 0
    found = []
    for text in lines:
        code = re.sub(r"//.*", "", text).strip()
        if not code:
            continue
        words = re.findall(r"\b(begin|end|case|casez|endcase)\b", code)
        opening = sum(word in ("begin", "case", "casez") for word in words)
        closing = sum(word in ("end", "endcase") for word in words)
        if re.match(r"always(_ff|_comb|_latch)?\b", code):
            inside_always = True
            depth = opening - closing
            continue
        if code.startswith("assign "):
            inside_assign = True
        if inside_always or inside_assign:
            if re.search(r"\w", code) and not SKIP.match(code) and not DECLARATION.match(code):
                found.append(code)
        if inside_assign and code.endswith(";"):
            inside_assign = False
        if inside_always:
            depth += opening - closing
            if depth <= 0 and (closing or code.endswith(";")):
                inside_always = False
    return [line for line in found if lines_matching(lines, line) == 1]


def lines_matching(lines, target):
    return sum(" ".join(line.split()) == " ".join(target.split()) for line in lines)


# Call a line control when it decides, steps or gates something
def classify(line):
    if re.match(r"(if|else if|end else if|unique case|unique0 case|case|casez|for)\b|[\w:, ]+:\s*begin$|.*\) begin$",
                line):
        return "control"
    target = re.split(r"<=|(?<![=!<>])=(?!=)|:", line.removeprefix("assign "), maxsplit=1)[0]
    target = re.sub(r"\[[^\]]*\]", "", target).split(".")[-1]
    parts = set(re.split(r"[^a-z0-9]+", target.lower()))
    return "control" if parts & CONTROL_WORDS else "data"


# Split a total by weight with largest remainder
def shares(total, weights):
    whole = sum(weights.values())
    exact = {key: total * value / whole for key, value in weights.items()}
    result = {key: int(value) for key, value in exact.items()}
    order = sorted(weights, key=lambda key: (-(exact[key] - result[key]), key))
    for key in order[:total - sum(result.values())]:
        result[key] += 1
    return result


def shuffle(items, count, seed):
    if count == 0:
        return []
    with tempfile.NamedTemporaryFile() as source:
        source.write(random.Random(seed).randbytes(1 << 20))
        source.flush()
        drawn = subprocess.run(["shuf", "-n", str(count), f"--random-source={source.name}"],
                               input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return drawn.stdout.splitlines()


def main():
    root = Path(sys.argv[1] if len(sys.argv) > 1 else ".")

    # Gather candidates per unit
    pool = {}
    for unit in UNITS:
        pool[unit] = {"control": [], "data": []}
        for path in sorted((root / "rtl" / unit).glob("*.sv")):
            relative = path.relative_to(root / "rtl").as_posix()
            for line in candidates(path):
                pool[unit][classify(line)].append(f"{relative}\t{line}")

    # Share the mutants by logic lines, then the control half by share
    size = {unit: len(pool[unit]["control"]) + len(pool[unit]["data"]) for unit in UNITS}
    share = shares(TOTAL, size)
    control = {unit: share[unit] // 2 for unit in UNITS}
    odd = [unit for unit in sorted(UNITS, key=lambda key: -size[key]) if share[unit] % 2]
    for unit in odd[:CONTROL_TOTAL - sum(control.values())]:
        control[unit] += 1
    for unit in UNITS:
        print(f"draw: {unit:10} {size[unit]:5} logic lines, {share[unit]} mutants, {control[unit]} control",
              file=sys.stderr)

    # Draw once per unit and class
    print("# id\tunit\tfile\told\tnew\tclass\ttest\tstatus")
    number = 0
    for unit in UNITS:
        for kind, count in (("control", control[unit]), ("data", share[unit] - control[unit])):
            for entry in shuffle(pool[unit][kind], count, f"maribo-mutants-{unit}-{kind}"):
                number += 1
                file, line = entry.split("\t", 1)
                test = TESTS.get(file, UNIT_TESTS.get(unit, ""))
                print(f"m{number:02}\t{unit}\trtl/{file}\t{line}\t\t{kind}\tunit_{test}\t")


if __name__ == "__main__":
    main()
