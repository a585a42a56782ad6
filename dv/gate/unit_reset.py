#!/usr/bin/env python3
# Write an Icarus testbench that starts a unit netlist from X, holds its
# inputs at zero through reset and after it, and checks its control outputs.
# Control bits are read from the unit's RTL ports: every one-bit output, the
# valid bit of every struct whose first field is valid (one per element of a
# packed array), and every other logic vector except the AXI address and
# write channel payloads. Those may stay unknown while their valid is low, as
# AXI allows, and are checked only while it is high. WLAST counts as payload.
import glob
import re
import sys

RESET_CYCLES = 16
RUN_CYCLES = 64


def ports(netlist, top):
    with open(netlist) as f:
        text = f.read()
    match = re.search(r"^module " + re.escape(top) + r"\s*\((.*?)\);(.*?)^endmodule", text, re.S | re.M)
    if not match:
        sys.exit(f"unit_reset.py: no module {top} in {netlist}")
    found = []
    for direction, width, name in re.findall(r"^\s*(input|output)\s+(\[\d+:\d+\]\s+)?(\w+)\s*;", match.group(2), re.M):
        msb, lsb = (0, 0)
        if width:
            msb, lsb = (int(x) for x in re.findall(r"\d+", width))
        found.append((direction, msb, lsb, name))
    if not any(name == "i_clk" for _, _, _, name in found) or not any(name == "i_rst_n" for _, _, _, name in found):
        sys.exit(f"unit_reset.py: {top} has no i_clk or i_rst_n")
    return found


AXI_PAYLOAD = {
    "o_awid": "o_awvalid",
    "o_awaddr": "o_awvalid",
    "o_awlen": "o_awvalid",
    "o_awsize": "o_awvalid",
    "o_awburst": "o_awvalid",
    "o_awcache": "o_awvalid",
    "o_awprot": "o_awvalid",
    "o_wdata": "o_wvalid",
    "o_wstrb": "o_wvalid",
    "o_wlast": "o_wvalid",
}


def package_facts(root):
    constants = {}
    valid_first = set()
    for path in sorted(glob.glob(f"{root}/rtl/*/*_pkg.sv")):
        with open(path) as f:
            text = f.read()
        for name, value in re.findall(r"localparam\s+int\s+unsigned\s+(\w+)\s*=\s*(\d+)\s*;", text):
            constants[name] = int(value)
        for first, name in re.findall(r"typedef struct packed \{\s*(?://[^\n]*\s*)*([^;]+);.*?\}\s*(\w+)\s*;", text, re.S):
            if re.fullmatch(r"logic\s+valid", first.strip()):
                valid_first.add(name)
    return constants, valid_first


def control_bits(root, top, port_list):
    # (port, [bit, ...]) for the control outputs, None for all bits
    constants, valid_first = package_facts(root)
    rtl = glob.glob(f"{root}/rtl/*/{top}.sv")
    if len(rtl) != 1:
        sys.exit(f"unit_reset.py: no single RTL file for {top}")
    with open(rtl[0]) as f:
        header = f.read().split(");", 1)[0]
    widths = {name: msb - lsb + 1 for direction, msb, lsb, name in port_list if direction == "output"}
    checks = []
    for kind, dims, name in re.findall(r"output\s+(\w+)\s*((?:\[[^\]]+\]\s*)*)(o_\w+)", header):
        if name not in widths:
            sys.exit(f"unit_reset.py: {name} of the RTL is not a port of the netlist")
        if kind in valid_first:
            count = 1
            for dim in re.findall(r"\[([^:\]]+):0\]", dims):
                count *= eval(dim, {}, constants) + 1
            element = widths[name] // count
            if element * count != widths[name]:
                sys.exit(f"unit_reset.py: {name} is {widths[name]} bits, not {count} elements")
            checks.append((name, [k * element + element - 1 for k in range(count)]))
        elif kind == "logic" and name not in AXI_PAYLOAD:
            checks.append((name, None))
    payloads = [(name, AXI_PAYLOAD[name]) for name in widths if name in AXI_PAYLOAD]
    for name, valid in payloads:
        if valid not in widths:
            sys.exit(f"unit_reset.py: {name} has no {valid}")
    return checks, payloads


def main():
    if len(sys.argv) != 5:
        sys.exit("usage: unit_reset.py ROOT NETLIST TOP OUT.sv")
    root, netlist, top, out_path = sys.argv[1:]
    port_list = ports(netlist, top)
    checks, payloads = control_bits(root, top, port_list)
    lines = ["`timescale 1ns / 1ps", "", "module tb_unit_reset;", "  logic i_clk = 1'b0;",
             "  always #7.8125 i_clk = !i_clk;", "  logic i_rst_n = 1'b0;"]
    outputs = []
    for direction, msb, lsb, name in port_list:
        if name in ("i_clk", "i_rst_n"):
            continue
        kind = "logic" if direction == "input" else "wire"
        value = " = '0" if direction == "input" else ""
        lines.append(f"  {kind} [{msb}:{lsb}] {name}{value};")
        if direction == "output":
            outputs.append(name)
    lines.append(f"  {top} u_dut (")
    lines.append(",\n".join(f"      .{name}({name})" for _, _, _, name in port_list))
    lines.append("  );")
    lines.append("  int unknown_cycles = 0;")
    lines.append("  task automatic check(input string phase);")
    lines.append("    int bad = 0;")
    for name, bits in checks:
        terms = name if bits is None else "{" + ", ".join(f"{name}[{bit}]" for bit in bits) + "}"
        lines.append(f"    if ((^{terms}) === 1'bx) begin")
        lines.append(f"      bad++;")
        lines.append(f"      $display(\"X %s at %0t: {name} = %b\", phase, $time, {terms});")
        lines.append("    end")
    for name, valid in payloads:
        lines.append(f"    if ({valid} === 1'b1 && (^{name}) === 1'bx) begin")
        lines.append(f"      bad++;")
        lines.append(f"      $display(\"X %s at %0t: {name} = %b with {valid} high\", phase, $time, {name});")
        lines.append("    end")
    for name in outputs:
        if name not in {check[0] for check in checks} or any(check[0] == name and check[1] for check in checks):
            lines.append(f"    if (phase == \"end\" && (^{name}) === 1'bx) $display(\"note: data of {name} unknown\");")
    lines.append("    if (bad != 0) unknown_cycles++;")
    lines.append("  endtask")
    lines.append("  initial begin")
    lines.append(f"    repeat ({RESET_CYCLES}) @(negedge i_clk);")
    lines.append("    check(\"in reset\");")
    lines.append("    i_rst_n = 1'b1;")
    lines.append(f"    repeat ({RUN_CYCLES}) begin")
    lines.append("      @(negedge i_clk);")
    lines.append("      check(\"after reset\");")
    lines.append("    end")
    lines.append("    check(\"end\");")
    lines.append(f"    if (unknown_cycles == 0) $display(\"TEST PASSED: {top} outputs known through and after reset\");")
    lines.append(f"    else $display(\"TEST FAILED: {top} had unknown outputs in %0d checks\", unknown_cycles);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    with open(out_path, "w") as out:
        out.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
