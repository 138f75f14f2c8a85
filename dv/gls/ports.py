#!/usr/bin/env python3
# =============================================================================
# ports.py : port declarations of a netlist top for the reset check
# =============================================================================

import re
import sys

DECLARATION = re.compile(r"^\s*(input|output)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s+)?\\?([A-Za-z_][\w$]*)\s*;")


def read_ports(path, top):
    ports = []
    inside = False
    with open(path) as netlist:
        for line in netlist:
            if not inside:
                inside = re.match(rf"^\s*module\s+\\?{re.escape(top)}\s*\(", line) is not None
                continue
            if re.match(r"^\s*endmodule", line):
                break
            match = DECLARATION.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                ports.append((direction, name, width))
    return ports


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: ports.py <netlist> <output include>")
    ports = read_ports(sys.argv[1], "kz_top_pnr")
    inputs = [port for port in ports if port[0] == "input"]
    outputs = [port for port in ports if port[0] == "output"]
    if not inputs or not outputs:
        sys.exit(f"ports: no kz_top_pnr ports found in {sys.argv[1]}")

    lines = ["// Written by dv/gls/ports.py from the netlist, not edited by hand", ""]
    for _, name, width in inputs:
        lines.append(f"  logic [{width - 1}:0] {name};")
    for _, name, width in outputs:
        lines.append(f"  wire  [{width - 1}:0] {name};")
    lines.append("")

    lines.append("  kz_top_pnr u_dut (")
    connections = [f"    .{name}({name})" for _, name, _ in ports]
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")

    lines.append("  task automatic zero_inputs();")
    for _, name, _ in inputs:
        lines.append(f"    {name} = '0;")
    lines.append("  endtask")
    lines.append("")

    lines.append("  task automatic check_outputs_known(output int unsigned unknown);")
    lines.append("    unknown = 0;")
    for _, name, _ in outputs:
        lines.append(f"    if ($isunknown({name})) begin")
        lines.append(f"      $display(\"%t ERROR output {name} unknown: %b\", $realtime, {name});")
        lines.append("      unknown++;")
        lines.append("    end")
    lines.append("  endtask")

    with open(sys.argv[2], "w") as include:
        include.write("\n".join(lines) + "\n")
    print(f"ports: {len(inputs)} inputs, {len(outputs)} outputs, "
          f"{sum(port[2] for port in ports)} bits")


if __name__ == "__main__":
    main()
