#!/usr/bin/env python3
# =============================================================================
# gate_reset_tb.py : reset-from-X testbench for one gate netlist
# =============================================================================
"""Testbench that takes a gate netlist from unknown state through reset.

Every output is control unless it is stream payload. A qualifier is an
output whose name ends in valid, found or pready, and it is control itself.
It covers the outputs that start with its prefix (its name without that
ending) or equal that prefix without its last underscore: dm_data beside
dm_valid, in_pwr beside in_pwr_valid, acq_pre_time beside acq_found,
apb_prdata beside apb_pready. A covered output is payload unless its name
ends in a control word (valid, ready, last, sos, eos, slot, push, bound,
quiet, drop, irq, pslverr), so in_td_slot and win_push stay control beside
in_td_valid and win_valid. Where two qualifiers cover an output, the one
with the longer prefix does (ce_snr beside ce_valid and ce_snr_valid).
Only an unknown control output fails the run. Unknown payload outputs are
listed for information, each with the samples in which its qualifier was
low, high or unknown while the payload itself was unknown.
"""

import argparse
import re
import sys

RESET_CYCLES = 8
CHECK_CYCLES = 16
HALF_PERIOD_NS = 1.302
CONTROL_WORDS = ("valid", "ready", "last", "sos", "eos", "slot", "push", "bound",
                 "quiet", "drop", "irq", "pslverr")
QUALIFIER_WORDS = ("valid", "found", "pready")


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
    """Payload output names, each mapped to the qualifier that covers it."""
    outputs = [name for name, direction, _ in ports if direction == "output"]
    prefixes = {}
    for name in outputs:
        for word in QUALIFIER_WORDS:
            if name.endswith(word) and len(name) > len(word):
                prefixes[name] = name[:-len(word)]
                break
    payload = {}
    for name in outputs:
        if name in prefixes or name.endswith(CONTROL_WORDS):
            continue
        covering = [(len(prefix), qualifier) for qualifier, prefix in prefixes.items()
                    if name.startswith(prefix) or name == prefix.rstrip("_")]
        if covering:
            payload[name] = max(covering)[1]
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
    add("  integer qualifier_not_low;")
    add("  integer cycle;")
    add("")
    outputs = [p for p in ports if p[1] == "output"]
    add("  // Ports seen unknown, one flag each")
    add("  reg [%d:0] seen;" % max(len(outputs) - 1, 0))
    add("")
    data_names = [name for name, _, _ in outputs if name in payload]
    last = max(len(data_names) - 1, 0)
    add("  // Qualifier state in the samples with unknown payload")
    add("  integer qualifier_low [0:%d];" % last)
    add("  integer qualifier_high [0:%d];" % last)
    add("  integer qualifier_x [0:%d];" % last)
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
    for index, (name, direction, width) in enumerate(outputs):
        kind = "data" if name in payload else "control"
        add("      if (^%s === 1'bx && !seen[%d]) begin" % (signal(name), index))
        add("        seen[%d] = 1'b1;" % index)
        add("        unknown_%s = unknown_%s + 1;" % (kind, kind))
        add("        $display(\"GATE unknown %s %%0s %s = %%b\", phase, %s);"
            % (kind, name.lstrip("\\"), signal(name)))
        add("      end")
    for index, name in enumerate(data_names):
        qualifier = signal(payload[name])
        add("      if (^%s === 1'bx) begin" % signal(name))
        add("        if (^%s === 1'bx)" % qualifier)
        add("          qualifier_x[%d] = qualifier_x[%d] + 1;" % (index, index))
        add("        else if (|%s)" % qualifier)
        add("          qualifier_high[%d] = qualifier_high[%d] + 1;" % (index, index))
        add("        else")
        add("          qualifier_low[%d] = qualifier_low[%d] + 1;" % (index, index))
        add("      end")
    add("    end")
    add("  endtask")
    add("")
    add("  // Stimulus")
    add("  initial begin")
    add("    unknown_control = 0;")
    add("    unknown_data    = 0;")
    add("    qualifier_not_low = 0;")
    add("    seen            = '0;")
    for index in range(len(data_names)):
        add("    qualifier_low[%d] = 0;" % index)
        add("    qualifier_high[%d] = 0;" % index)
        add("    qualifier_x[%d] = 0;" % index)
    for name, direction, width in outputs:
        if name in payload:
            add("    $display(\"GATE port data %s %s\");"
                % (name.lstrip("\\"), payload[name].lstrip("\\")))
        else:
            add("    $display(\"GATE port control %s\");" % name.lstrip("\\"))
    add("    p_rst_n = 1'bx;")
    for name, direction, width in ports:
        if direction == "input" and name not in ("clk", "rst_n"):
            add("    %s = '0;" % signal(name))
    add("    #1 p_rst_n = 1'b0;")
    add("    repeat (%d) @(posedge p_clk);" % RESET_CYCLES)
    add("    @(negedge p_clk);")
    add("    check_outputs(\"in_reset\");")
    add("    p_rst_n = 1'b1;")
    add("    for (cycle = 0; cycle < %d; cycle = cycle + 1) begin" % CHECK_CYCLES)
    add("      @(negedge p_clk);")
    add("      check_outputs(\"after_reset\");")
    add("    end")
    add("")
    add("    // Payload by the state of its qualifier")
    for index, name in enumerate(data_names):
        add("    $display(\"GATE qualifier %s %s low %%0d high %%0d unknown %%0d\","
            % (name.lstrip("\\"), payload[name].lstrip("\\")))
        add("             qualifier_low[%d], qualifier_high[%d], qualifier_x[%d]);"
            % (index, index, index))
        add("    if (qualifier_high[%d] + qualifier_x[%d] != 0)" % (index, index))
        add("      qualifier_not_low = qualifier_not_low + 1;")
    add("")
    data = len(data_names)
    add("    $display(\"GATE summary control %d data %d unknown_control %%0d unknown_data %%0d "
        "qualifier_not_low %%0d\"," % (len(outputs) - data, data))
    add("             unknown_control, unknown_data, qualifier_not_low);")
    add("    if (unknown_control != 0)")
    add("      $error(\"control outputs unknown after reset\");")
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
