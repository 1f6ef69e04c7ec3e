#!/usr/bin/env python3
# Netlist cells spread over module copies

import argparse
import re
import sys
from collections import Counter

INSTANCE = re.compile(r'^(\s+)(\w+_ASAP7_75t_R)(\s)')
MODULE = re.compile(r'^module\s+(\w+)\s*\(')


def read_modules(paths):
    modules = {}
    for path in paths:
        name = None
        lines = []
        with open(path) as source:
            for line in source:
                match = MODULE.match(line)
                if match:
                    name = match.group(1)
                    lines = []
                if name is not None:
                    lines.append(line)
                    if line.startswith('endmodule'):
                        modules[name] = ''.join(lines)
                        name = None
    return modules


def main():
    parser = argparse.ArgumentParser(description='Spread the cell instances of a netlist over numbered copies of each cell module')
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--cells', nargs='+', required=True)
    parser.add_argument('--per-copy', type=int, default=1000)
    parser.add_argument('--out-netlist', required=True)
    parser.add_argument('--out-cells', required=True)
    args = parser.parse_args()

    if args.per_copy < 1:
        sys.exit('gl_spread: --per-copy must be at least 1')

    # Rename every instance to a copy of its cell
    print(f'gl_spread: reading {args.netlist}', flush=True)
    seen = Counter()
    with open(args.netlist) as source, open(args.out_netlist, 'w') as target:
        for line in source:
            match = INSTANCE.match(line)
            if match:
                cell = match.group(2)
                copy = seen[cell] // args.per_copy
                seen[cell] += 1
                line = f'{match.group(1)}{cell}_c{copy}{line[match.end(2):]}'
            target.write(line)

    # Write the copies of every cell in use
    modules = read_modules(args.cells)
    missing = sorted(cell for cell in seen if cell not in modules)
    if missing:
        sys.exit(f'gl_spread: no model for {", ".join(missing)}')

    copies = 0
    with open(args.out_cells, 'w') as target:
        target.write('`timescale 1ns/10ps\n')
        for cell in sorted(seen):
            count = (seen[cell] + args.per_copy - 1) // args.per_copy
            header = re.compile(rf'^module\s+{cell}\b')
            for copy in range(count):
                target.write('\n' + header.sub(f'module {cell}_c{copy}', modules[cell], count=1))
            copies += count

    total = sum(seen.values())
    largest, largest_count = seen.most_common(1)[0] if seen else ('none', 0)
    print(f'gl_spread: {total} cells of {len(seen)} types in {copies} module copies, '
          f'at most {args.per_copy} instances each (largest type {largest}, {largest_count} cells)')


if __name__ == '__main__':
    main()
