#!/usr/bin/env python3
# Sequence file optimization

import re
import sys
from pathlib import Path

DEFINITION = re.compile(r"^(?:VL_ATTR_COLD |VL_INLINE_OPT )?[A-Za-z_][\w:<>* ]*?\b(\w+)\(.*\) \{$")


def fast_classes(folder, prefix):
    names, listing = [], False
    for line in (folder / f"{prefix}_classes.mk").read_text().splitlines():
        if line.startswith("VM_CLASSES_FAST"):
            listing = True
        elif listing and line.strip().endswith("\\"):
            names.append(line.strip().rstrip("\\").strip())
        else:
            listing = False
    return names


# Keep a file only when every function it defines is a piece of a timed initial block
def sequence_only(path):
    names = [match.group(1) for match in map(DEFINITION.match, path.read_text(errors="replace").splitlines())
             if match]
    return bool(names) and all("___eval_initial__" in name and "__Vtiming__" in name for name in names)


# Compile each picked file as slow code
# GCC rejects a precompiled header made at another optimization level, so the file also takes
# the header of the slow code.
def main():
    folder, prefix = Path(sys.argv[1]), sys.argv[2]
    picked = [name for name in fast_classes(folder, prefix) if sequence_only(folder / f"{name}.cpp")]
    print(f"# Written by dv/unit/common/sequence_opt.py: {len(picked)} files of timed initial blocks")
    for name in picked:
        print(f"{name}.o: override OPT_FAST = $(OPT_SLOW)")
        print(f"{name}.o: override VK_PCH_I_FAST = $(VK_PCH_I_SLOW)")
        print(f"{name}.o: $(VK_PCH_H).slow.gch")
    print(f"sequence_opt: {len(picked)} sequence files compiled as slow code", file=sys.stderr)


if __name__ == "__main__":
    main()
