#!/usr/bin/env python3
# =============================================================================
# gate_reset_tb.py : reset-from-X testbench for one gate netlist
# =============================================================================
"""Testbench that takes a gate netlist from unknown state through reset.

Stream payload ports are counted apart from control ports, because their
value is free while the stream's valid is low. A payload port shares the
prefix of an output named PREFIXvalid and is not itself a valid, ready, sos,
eos or last flag (dm_data beside dm_valid, rp_tdata beside rp_tvalid).
"""

import argparse
import re
import sys

RESET_CYCLES = 8
IDLE_CYCLES = 4
HALF_PERIOD_NS = 1.302
FLAGS = ("valid", "ready", "sos", "eos", "last")


def read_ports(netlist, top):
    """Return (name, direction, width) of each port of module top."""
    text = open(netlist).read()
    match = re.search(r"\bmodule\s+\\?%s\s*(#\s*\(.*?\)\s*)?\((.*?)\);(.*?)\bendmodule"
                      % re.escape(top), text, re.S)
    if not match:
        sys.exit("gate_reset_tb: module %s not found in %s" % (top, netlist))
    body = match.group(3)
    ports = []
    declaration = re.compile(r"^\s*(input|output)\s+(?:wire\s+|reg\s+)?"
                             r"(\[\s*(\d+)\s*:\s*(\d+)\s*\])?\s*([^;]+);", re.M)
    for found in declaration.finditer(body):
        direction = found.group(1)
        width = 1
        if found.group(2):
            width = abs(int(found.group(3)) - int(found.group(4))) + 1
        for name in found.group(5).split(","):
            name = name.strip()
            if name:
                ports.append((name, direction, width))
    if not ports:
        sys.exit("gate_reset_tb: no ports of %s in %s" % (top, netlist))
    return ports


def signal(name):
    """A testbench signal name for a port, escaped names made plain."""
    return "p_" + re.sub(r"\W", "_", name.lstrip("\\"))


def payload_ports(ports):
    """Names of the outputs that a stream's valid qualifies."""
    outputs = [name for name, direction, _ in ports if direction == "output"]
    prefixes = [name[:-len("valid")] for name in outputs
                if name.endswith("valid") and len(name) > len("valid")]
    payload = set()
    for name in outputs:
        if name.endswith(FLAGS):
            continue
        if any(name.startswith(prefix) for prefix in prefixes):
            payload.add(name)
    return payload


def write_testbench(top, ports, out):
    payload = payload_ports(ports)
    names = [p[0] for p in ports]
    for required in ("clk", "rst_n"):
        if required not in names:
            sys.exit("gate_reset_tb: %s has no port %s" % (top, required))

    lines = []
    add = lines.append
    add("// " + "=" * 77)
    add("// tb_gate.sv : reset from unknown state of %s" % top)
    add("// " + "=" * 77)
    add("")
    add("`timescale 1ns/1ps")
    add("")
    add("module tb_gate;")
    add("")
    add("  // Ports")
    for name, direction, width in ports:
        kind = "reg " if direction == "input" else "wire"
        add("  %s [%d:0] %s;" % (kind, width - 1, signal(name)))
    add("")
    add("  integer unknown_control;")
    add("  integer unknown_data;")
    add("")
    add("  // Device")
    add("  %s u_dut (" % top)
    connections = ["    .%s (%s)" % (name if not name.startswith("\\") else name + " ",
                                      signal(name)) for name in names]
    add(",\n".join(connections))
    add("  );")
    add("")
    add("  // Clock")
    add("  initial p_clk = 1'b0;")
    add("  always #%.3f p_clk = ~p_clk;" % HALF_PERIOD_NS)
    add("")
    add("  // Output check")
    add("  task check_outputs(input [8*16-1:0] phase);")
    add("    begin")
    for name, direction, width in ports:
        if direction != "output":
            continue
        kind = "data" if name in payload else "control"
        add("      if (^%s === 1'bx) begin" % signal(name))
        add("        unknown_%s = unknown_%s + 1;" % (kind, kind))
        add("        $display(\"GATE unknown %s %%0s %s = %%b\", phase, %s);"
            % (kind, name.lstrip("\\"), signal(name)))
        add("      end")
    add("    end")
    add("  endtask")
    add("")
    add("  // Stimulus")
    add("  initial begin")
    add("    unknown_control = 0;")
    add("    unknown_data    = 0;")
    add("    p_rst_n = 1'bx;")
    for name, direction, width in ports:
        if direction == "input" and name not in ("clk", "rst_n"):
            add("    %s = '0;" % signal(name))
    add("    #1 p_rst_n = 1'b0;")
    add("    repeat (%d) @(posedge p_clk);" % RESET_CYCLES)
    add("    @(negedge p_clk);")
    add("    check_outputs(\"in_reset\");")
    add("    p_rst_n = 1'b1;")
    add("    repeat (%d) @(posedge p_clk);" % IDLE_CYCLES)
    add("    @(negedge p_clk);")
    add("    check_outputs(\"after_reset\");")
    outputs = [p for p in ports if p[1] == "output"]
    data = sum(1 for p in outputs if p[0] in payload)
    add("    $display(\"GATE summary control %d data %d unknown_control %%0d unknown_data %%0d\","
        % (len(outputs) - data, data))
    add("             unknown_control, unknown_data);")
    add("    if (unknown_control != 0 || unknown_data != 0)")
    add("      $error(\"outputs unknown after reset\");")
    add("    $finish;")
    add("  end")
    add("")
    add("endmodule")
    open(out, "w").write("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    write_testbench(args.top, read_ports(args.netlist, args.top), args.out)


if __name__ == "__main__":
    main()
