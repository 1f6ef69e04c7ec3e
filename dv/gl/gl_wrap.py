#!/usr/bin/env python3
# Unit netlist wrapper

import argparse
import re
import sys

PORT_RE = re.compile(
    r"^\s*(input|output|inout)\b.*?\b(\w+)\s*((?:\[[^\]]*\]\s*)*)\s*,?\s*(?://.*)?$")
PARAM_RE = re.compile(r"^\s*parameter\b(.*?)\b(\w+)\s*=\s*(.+?)\s*,?\s*(?://.*)?$")
NET_PORT_RE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?([\w$]+)\s*;")


def fail(message):
    print(f"gl_wrap: {message}", file=sys.stderr)
    sys.exit(1)


def rtl_header(path, module):
    # Take the module header up to the end of its port list
    lines = open(path).read().splitlines()
    start = None
    for index, line in enumerate(lines):
        if re.match(rf"^module\s+{module}\b", line):
            start = index
        elif start is not None and re.match(r"^\);", line):
            return lines[start:index + 1]
    fail(f"no header of module {module} in {path}")


def rtl_ports_and_params(header):
    ports = []
    params = []
    in_ports = False
    for line in header:
        code = re.sub(r"//.*", "", line)
        code = re.sub(r"/\*.*?\*/", "", code).rstrip()
        if not code.strip():
            continue
        if re.match(r"^\)\s*\(", code.strip()):
            in_ports = True
            continue
        if re.match(r"^module\s+\w+\s*\($", code.strip()):
            in_ports = True
            continue
        match = PARAM_RE.match(code)
        if match and not in_ports:
            params.append((match.group(2), match.group(3)))
            continue
        match = PORT_RE.match(code)
        if match:
            dims = match.group(3).strip()
            if dims and not re.fullmatch(r"\[[^:\]]+\]", dims):
                fail(f"port {match.group(2)} has unpacked dimensions {dims}, only [N] is handled")
            ports.append((match.group(1), match.group(2), dims))
    if not ports:
        fail("no ports found in the RTL header")
    return ports, params


def netlist_ports(text, module):
    # Read the port widths of the netlist top
    match = re.search(rf"^module {module}\((.*?)\);(.*?)^endmodule", text, re.S | re.M)
    if not match:
        fail(f"top {module} missing from the netlist")
    widths = {}
    for line in match.group(2).splitlines():
        port = NET_PORT_RE.match(line)
        if port:
            high = int(port.group(2)) if port.group(2) else 0
            low = int(port.group(3)) if port.group(3) else 0
            widths[port.group(4)] = (port.group(1), abs(high - low) + 1)
    return widths


def shadow_lines(args, module, ports, params, body):
    # Run a renamed copy of the RTL beside the netlist and report where the outputs differ
    names = [name for _, name, _ in ports]
    if "clk" not in names or "rst_n" not in names:
        fail("a shadow run needs ports clk and rst_n")
    text = open(args.rtl).read()
    text, count = re.subn(rf"^module\s+{module}\b", f"module {module}_rtl", text, flags=re.M)
    if count != 1:
        fail(f"module {module} found {count} times in {args.rtl}")
    with open(args.shadow, "w") as out:
        out.write(text)
    outputs = [(name, dims) for direction, name, dims in ports if direction == "output"]
    if any(dims for _, dims in outputs):
        fail("a shadow run cannot compare unpacked output ports")
    body.append("  // Compare the outputs with the RTL on every falling edge out of reset")
    for name, _ in outputs:
        body.append(f"  logic [$bits({name})-1:0] shadow_{name};")
    body.append(f"  int shadow_reports[{len(outputs)}];")
    body.append("")
    overrides = ", ".join(f".{name}({name})" for name, _ in params)
    body.append(f"  {module}_rtl #({overrides}) u_shadow (")
    lines = [f"    .{name}({'shadow_' + name if direction == 'output' else name})"
             for direction, name, _ in ports]
    body.append(",\n".join(lines))
    body.append("  );")
    body.append("")
    body.append("  always @(negedge clk) begin")
    body.append("    if (rst_n) begin")
    for index, (name, _) in enumerate(outputs):
        body.append(f"      if (shadow_{name} !== {name} && shadow_reports[{index}] < 4) begin")
        body.append(f"        $display(\"gl shadow: %t {module} {name} RTL %h netlist %h\", $time, "
                    f"shadow_{name}, {name});")
        body.append(f"        shadow_reports[{index}]++;")
        body.append("      end")
    body.append("    end")
    body.append("  end")
    body.append("")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--module", required=True)
    parser.add_argument("--rtl", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--params", default="")
    parser.add_argument("--out-netlist", required=True)
    parser.add_argument("--out-wrapper", required=True)
    parser.add_argument("--shadow", help="write a renamed RTL copy here and compare it with the netlist")
    args = parser.parse_args()

    module = args.module
    gate = f"{module}_gl"
    header = rtl_header(args.rtl, module)
    ports, params = rtl_ports_and_params(header)
    text = open(args.netlist).read()
    widths = netlist_ports(text, module)

    # Match the port lists of the RTL and the netlist
    rtl_names = [name for _, name, _ in ports]
    missing = sorted(set(rtl_names) - set(widths))
    extra = sorted(set(widths) - set(rtl_names))
    if missing or extra:
        fail(f"ports differ, missing in the netlist {missing}, only in the netlist {extra}")
    for direction, name, _ in ports:
        if widths[name][0] != direction:
            fail(f"port {name} is {direction} in the RTL and {widths[name][0]} in the netlist")

    # Take the synthesized values of the parameters
    words = args.params.split()
    if len(words) % 2:
        fail(f"odd parameter list '{args.params}'")
    synthesized = dict(zip(words[0::2], words[1::2]))
    names = [name for name, _ in params]
    for name in synthesized:
        if name not in names:
            fail(f"synthesized parameter {name} is not a parameter of {module}")

    # Rename the netlist top
    renamed, count = re.subn(rf"^module {module}\(", f"module {gate}(", text, flags=re.M)
    if count != 1:
        fail(f"netlist top {module} found {count} times")
    with open(args.out_netlist, "w") as out:
        out.write(renamed)

    # Write the wrapper
    body = []
    body.append(f"// Netlist of {module} behind its RTL ports")
    body.append("")
    body.extend(header)
    body.append("")
    connect = {}
    arrays = [(d, n, dims) for d, n, dims in ports if dims]
    if arrays:
        body.append("  // Pack the unpacked ports, element 0 in the top bits as the netlist has it")
    for direction, name, dims in arrays:
        flat = f"{name}_flat"
        connect[name] = flat
        element = f"$bits({name}[0])"
        slice_ = f"{flat}[($size({name})-1-i)*{element}+:{element}]"
        body.append(f"  logic [$bits({name})-1:0] {flat};")
        body.append(f"  for (genvar i = 0; i < $size({name}); i++) begin : g_{name}")
        if direction == "input":
            body.append(f"    assign {slice_} = {name}[i];")
        else:
            body.append(f"    assign {name}[i] = {slice_};")
        body.append("  end")
        body.append("")
    body.append(f"  {gate} u_gl (")
    lines = [f"    .{name}({connect.get(name, name)})" for name in rtl_names]
    body.append(",\n".join(lines))
    body.append("  );")
    body.append("")
    if args.shadow:
        shadow_lines(args, module, ports, params, body)
    body.append("  // Stop when the top sizes the unit other than it was synthesized")
    body.append("  initial begin")
    for name, default in params:
        expect = synthesized.get(name, f"({default})")
        body.append(f"    if ({name} != {expect}) begin")
        body.append(f"      $fatal(1, \"{module} netlist: {name} is %0d, synthesized at %0d\", "
                    f"{name}, {expect});")
        body.append("    end")
    for _, name, _ in ports:
        body.append(f"    if ($bits({name}) != {widths[name][1]}) begin")
        body.append(f"      $fatal(1, \"{module} netlist: port {name} has %0d bits in the RTL "
                    f"and {widths[name][1]} in the netlist\", $bits({name}));")
        body.append("    end")
    body.append("  end")
    body.append("")
    body.append("endmodule")
    with open(args.out_wrapper, "w") as out:
        out.write("\n".join(body) + "\n")

    cells = len(re.findall(r"_ASAP7_75t_R ", text))
    print(f"gl_wrap: {module} netlist with {cells} cells, {len(ports)} ports "
          f"({len(arrays)} unpacked) and {len(params)} parameters checked")


if __name__ == "__main__":
    main()
