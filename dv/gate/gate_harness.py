#!/usr/bin/env python3
import argparse
import re
import sys

CONTROL_WORDS = ("valid", "ready", "idle", "busy", "irq")


def read_ports(netlist, top):
    text = open(netlist).read()
    start = re.search(r"^\s*module\s+" + re.escape(top) + r"\s*\(", text, re.M)
    if not start:
        sys.exit(f"gate_harness: module {top} not found in {netlist}")
    body = text[start.end():]
    body = body[: body.index("endmodule")]
    ports = []
    pattern = re.compile(r"^\s*(input|output|inout)\s+(\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;", re.M)
    for match in pattern.finditer(body):
        direction, _, msb, lsb, name = match.groups()
        width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
        ports.append((direction, name, width))
    if not ports:
        sys.exit(f"gate_harness: no ports found for {top}")
    return ports


def local_name(name):
    return "p_" + re.sub(r"\W", "_", name.lstrip("\\").replace(".", "__"))


def is_control(name):
    last = re.split(r"[._]", name.lstrip("\\"))[-1].lower()
    return last in CONTROL_WORDS


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("top")
    args = parser.parse_args()

    ports = read_ports(args.netlist, args.top)
    names = {name for _, name, _ in ports}
    # A block with registers needs both; one without a clock holds no state,
    # so its outputs are checked with the inputs at zero alone.
    if "clk" in names and "rst_n" not in names:
        sys.exit(f"gate_harness: {args.top} has registers but no port rst_n")
    controls = [(name, width) for direction, name, width in ports
                if direction == "output" and is_control(name)]
    # A block without handshake outputs (gxa_ring_ctrl) has every output checked.
    if not controls:
        controls = [(name, width) for direction, name, width in ports if direction == "output"]
    if not controls:
        sys.exit(f"gate_harness: {args.top} has no outputs")
    control_bits = sum(width for _, width in controls)

    lines = []
    lines.append("package gate_harness_pkg;")
    lines.append(f"  localparam int unsigned ControlBits = {control_bits};")
    # Names are listed from bit 0 up, which is the last port of the concatenation.
    labels = []
    for name, width in reversed(controls):
        plain = name.lstrip("\\")
        if width == 1:
            labels.append(plain)
        else:
            labels.extend(f"{plain}[{bit}]" for bit in range(width))
    lines.append("  localparam string ControlNames[ControlBits] = '{")
    lines.append(",\n".join(f'      "{label}"' for label in labels))
    lines.append("  };")
    lines.append("endpackage")
    lines.append("")
    lines.append("module gate_harness (")
    lines.append("    input logic clk,")
    lines.append("    input logic rst_n,")
    lines.append("    output logic [gate_harness_pkg::ControlBits-1:0] control")
    lines.append(");")
    for direction, name, width in ports:
        if name in ("clk", "rst_n"):
            continue
        lines.append(f"  wire [{width - 1}:0] {local_name(name)};")
        if direction == "input":
            lines.append(f"  assign {local_name(name)} = '0;")
    lines.append("")
    lines.append(f"  {args.top} u_dut (")
    connections = []
    for _, name, _ in ports:
        target = name if name in ("clk", "rst_n") else local_name(name)
        pin = name + " " if name.startswith("\\") else name
        connections.append(f"      .{pin}({target})")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")
    lines.append("  assign control = {" + ", ".join(local_name(name) for name, _ in controls) + "};")
    lines.append("endmodule")
    # The harness goes to the build folder and is never committed.
    print("\n".join(lines))


if __name__ == "__main__":
    main()
