#!/usr/bin/env python3
# =============================================================================
# flow_report.py : synthesis, layout and equivalence results by unit
# =============================================================================
"""Judges the reports of the release flow; a missing report fails.

usage: flow_report.py synth DIR | eqjob DIR TOP LIBS | pnr DIR UNIT... | payload DIR UNIT...
"""

import glob
import json
import os
import re
import sys
import textwrap

# -----------------------------------------------------------------------------
# Readers
# -----------------------------------------------------------------------------


def read_text(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError:
        return None


def read_synth(folder):
    """Figures of one gatesyn run: cells, registers, area, slacks."""
    report = read_text(os.path.join(folder, "synth.rpt"))
    log = read_text(os.path.join(folder, "synth.log"))
    if report is None or log is None:
        return None
    figures = {}
    for key, pattern in (("cells", r"^cells (\d+)"),
                         ("registers", r"^registers (\d+)"),
                         ("area", r"^area ([\d.]+)"),
                         ("ws", r"^worst slack (-?[\d.]+|none)"),
                         ("tns", r"^total negative slack (-?[\d.]+)")):
        found = re.search(pattern, report, re.M)
        if found:
            figures[key] = found.group(1)
    # FLOW-040: slack by the layout estimate; FLOW-042: clock relaxed
    estimate = re.search(r"FLOW-040\].*?met with (-?\d+) ps to spare", log)
    missed = re.search(r"FLOW-040\].*?missed by (-?\d+) ps", log)
    if estimate:
        figures["estimate"] = estimate.group(1)
    elif missed:
        figures["estimate"] = "-" + missed.group(1)
    figures["relaxed"] = "FLOW-042" in log
    latest = re.search(r"FLOW-046\] the latest path runs from (\S+) to (\S+?);", log)
    if latest:
        figures["path"] = "%s -> %s" % (latest.group(1), latest.group(2))
    return figures


def read_pairs(path):
    text = read_text(path)
    if text is None:
        return None
    pairs = {}
    for line in text.splitlines():
        words = line.split()
        if len(words) == 2:
            pairs[words[0]] = words[1]
    return pairs


def read_json(path):
    text = read_text(path)
    if text is None:
        return None
    try:
        return json.loads(text)
    except ValueError:
        return None


def read_times(folder):
    stamps = {}
    for name in ("start", "synth", "layout", "eq", "gate"):
        text = read_text(os.path.join(folder, "time." + name))
        if text and text.strip().isdigit():
            stamps[name] = int(text)
    spans = {}
    order = ["start", "synth", "layout", "eq", "gate"]
    for before, after in zip(order, order[1:]):
        if before in stamps and after in stamps:
            spans[after] = stamps[after] - stamps[before]
    return spans


# -----------------------------------------------------------------------------
# synth
# -----------------------------------------------------------------------------


def synth_summary(folder):
    figures = read_synth(folder)
    if figures is None or "cells" not in figures:
        print("synth: no report in %s" % folder)
        return 1
    lines = ["cells %s" % figures.get("cells"),
             "registers %s" % figures.get("registers"),
             "area_um2 %s" % figures.get("area"),
             "setup_ws_ideal_ps %s" % figures.get("ws"),
             "setup_tns_ideal_ps %s" % figures.get("tns"),
             "setup_ws_estimate_ps %s" % figures.get("estimate", "missing"),
             "latest_path %s" % figures.get("path", "missing"),
             "clock_relaxed %s" % ("yes" if figures["relaxed"] else "no")]
    with open(os.path.join(folder, "summary.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    for line in lines:
        print("synth: " + line)
    if figures["relaxed"]:
        print("synth: FAIL, the clock was relaxed (FLOW-042)")
        return 1
    if "estimate" not in figures:
        print("synth: FAIL, no slack estimate in the log")
        return 1
    return 0


# -----------------------------------------------------------------------------
# eqjob
# -----------------------------------------------------------------------------


def eq_job(folder, top, libraries):
    """Job for the routed netlist against the reference of the RTL.

    An x that the findings name (undriven nets, reads past an end, full_case)
    lets the netlist take any value there: golden_x is then dont_care, and the
    pass line says so.
    """
    findings = read_text(os.path.join(folder, "in", "ref.findings")) or ""
    kinds = set(line.split()[0] for line in findings.splitlines() if line.strip())
    loose = kinds & {"x", "undriven", "full_case", "parallel_case", "z"}
    lines = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        "verilog_design1_top: '%s'" % top,
        "verilog_design2_top: '%s'" % top,
        "liberty_files: [%s]" % ", ".join("'%s'" % lib for lib in libraries.split()),
        "mode: replace",
        "golden_x: %s" % ("dont_care" if loose else "free"),
        "coarse_cells: true",
        "clock: ['clk']",
        "hints: ['in/stages']",
        "budget_wall_s: 1200",
        "threads: 4",
        "report_json: 'eq.json'",
    ]
    with open(os.path.join(folder, "job.yaml"), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(os.path.join(folder, "findings.kinds"), "w") as handle:
        handle.write(" ".join(sorted(kinds)) + "\n")
    return 0


# -----------------------------------------------------------------------------
# pnr
# -----------------------------------------------------------------------------

EQ_EXIT = {0: "equivalent", 1: "not equivalent", 2: "no answer", 3: "netlist refused",
           4: "job or reference refused", 5: "could not run"}


def number(value):
    try:
        return float(value)
    except (TypeError, ValueError):
        return None


def unit_lines(folder, unit):
    """(check, passed, text) for one unit."""
    base = os.path.join(folder, unit)
    rows = []

    synth = read_synth(os.path.join(base, "syn"))
    if synth is None or "cells" not in synth:
        rows.append(("synth", False, "no synthesis report"))
        return rows
    rows.append(("synth", not synth["relaxed"],
                 "cells %s area %s ws %s est %s%s"
                 % (synth["cells"], synth["area"], synth.get("ws"), synth.get("estimate", "?"),
                    " FLOW-042" if synth["relaxed"] else "")))

    results = glob.glob(os.path.join(base, "orfs", "reports", "asap7", unit, "base"))
    logs = glob.glob(os.path.join(base, "orfs", "logs", "asap7", unit, "base"))
    flow_rc = (read_text(os.path.join(base, "orfs.rc")) or "").strip()
    signoff = read_pairs(os.path.join(results[0], "6_signoff.rpt")) if results else None
    rows.append(("layout", flow_rc == "0" and signoff is not None,
                 "flow exit %s" % (flow_rc or "missing")))

    if signoff is None:
        for check in ("cells", "routed", "drc", "setup_WC", "hold_BC"):
            rows.append((check, False, "no sign-off report"))
    else:
        rows.append(("cells", "cells" in signoff,
                     "cells %s area %s" % (signoff.get("cells"), signoff.get("cell_area"))))
        unrouted = number(signoff.get("unrouted_nets"))
        rows.append(("routed", unrouted == 0,
                     "%s of %s signal nets unrouted" % (signoff.get("unrouted_nets"),
                                                         signoff.get("signal_nets"))))
        route = read_json(os.path.join(logs[0], "5_2_route.json")) if logs else None
        drc = route.get("detailedroute__route__drc_errors") if route else None
        rows.append(("drc", drc == 0, "%s router violations" % drc))
        for check, ws, tns in (("setup_WC", "setup_ws_WC", "setup_tns_WC"),
                               ("hold_BC", "hold_ws_BC", "hold_tns_BC"),
                               ("setup_BC", "setup_ws_BC", "setup_tns_BC"),
                               ("hold_WC", "hold_ws_WC", "hold_tns_WC")):
            value = number(signoff.get(ws))
            rows.append((check, value is not None and value >= 0,
                         "ws %s tns %s ps" % (signoff.get(ws), signoff.get(tns))))

    eq_rc = (read_text(os.path.join(base, "eq", "eq.rc")) or "").strip()
    kinds = (read_text(os.path.join(base, "eq", "findings.kinds")) or "").strip()
    eq_text = EQ_EXIT.get(int(eq_rc), "exit " + eq_rc) if eq_rc.isdigit() else "did not run"
    if eq_rc == "0" and kinds:
        eq_text += " (reference findings: %s)" % kinds
    rows.append(("equivalence", eq_rc == "0", eq_text))

    gate_rc = (read_text(os.path.join(base, "gate", "gate.rc")) or "").strip()
    gate_log = read_text(os.path.join(base, "gate", "gate.log")) or ""
    summary = re.search(r"GATE summary control (\d+) data (\d+) "
                        r"unknown_control (\d+) unknown_data (\d+)", gate_log)
    netlist = (read_text(os.path.join(base, "gate", "netlist")) or "").strip()
    source = "" if "6_final" in netlist else ", synthesized netlist"
    if summary:
        control_ports = sorted(set(re.findall(r"GATE unknown control \S+ (\S+)", gate_log)))
        data_ports = sorted(set(re.findall(r"GATE unknown data \S+ (\S+)", gate_log)))
        rows.append(("gate_ctrl", summary.group(3) == "0",
                     "%s of %s control ports unknown%s%s"
                     % (summary.group(3), summary.group(1),
                        (": " + " ".join(control_ports)) if control_ports else "", source)))
        rows.append(("gate_data", None,
                     "%s of %s payload ports unknown%s%s"
                     % (summary.group(4), summary.group(2),
                        (": " + " ".join(data_ports)) if data_ports else "", source)))
    else:
        rows.append(("gate_ctrl", False, "no summary (exit %s)%s" % (gate_rc or "missing", source)))

    times = read_times(base)
    if times:
        rows.append(("runtime", None, " ".join("%s %ds" % item for item in times.items())))
    return rows


def pnr_table(folder, units):
    failed = 0
    for unit in units:
        for check, passed, text in unit_lines(folder, unit):
            # None marks a line given for information, which neither passes nor fails
            verdict = "info" if passed is None else ("pass" if passed else "FAIL")
            print("%-10s %-11s %-4s %s" % (unit, check, verdict, text))
            failed += 1 if passed is False else 0
    print("pnr: %d failed checks" % failed)
    return 1 if failed else 0


# -----------------------------------------------------------------------------
# payload
# -----------------------------------------------------------------------------

PAYLOAD_HEADER = ("Unit", "Payload unknown in or after reset", "Qualified by",
                  "Qualifier while unknown")
PAYLOAD_WIDTH = 52


def payload_rows(folder, unit):
    """(qualifier, state, payload names) groups of one unit, or an error text."""
    log = read_text(os.path.join(folder, unit, "gate", "gate.log"))
    if log is None:
        return "no gate-level log"
    summary = re.search(r"GATE summary .* unknown_data (\d+) qualifier_not_low (\d+)", log)
    if summary is None:
        return "no summary with qualifier counts in the gate-level log"
    if "6_final" not in (read_text(os.path.join(folder, unit, "gate", "netlist")) or ""):
        return "gate-level run not on the routed netlist"
    unknown = set(re.findall(r"GATE unknown data \S+ (\S+)", log))
    covers = re.findall(r"GATE qualifier (\S+) (\S+) low (\d+) high (\d+) unknown (\d+)", log)
    if len(unknown) != int(summary.group(1)) or unknown - set(cover[0] for cover in covers):
        return "unknown payload without its qualifier line in the gate-level log"

    groups = {}
    for name, qualifier, low, high, undefined in covers:
        if name not in unknown:
            continue
        counts = [(word, count) for word, count in (("low", low), ("high", high),
                                                   ("unknown", undefined)) if count != "0"]
        state = "low" if len(counts) == 1 and counts[0][0] == "low" else \
            ", ".join("%s %s" % count for count in counts)
        groups.setdefault((qualifier, state), []).append(name)
    return [(qualifier, state, names) for (qualifier, state), names in groups.items()]


def payload_table(folder, units):
    """reStructuredText table of the unknown payload outputs by qualifier."""
    lines = []
    errors = []
    not_low = 0
    for unit in units:
        groups = payload_rows(folder, unit)
        if isinstance(groups, str):
            errors.append("payload: %s: %s" % (unit, groups))
            continue
        if not groups:
            lines.append((unit, "none", "", ""))
        for qualifier, state, names in groups:
            wrapped = textwrap.wrap(", ".join(names), PAYLOAD_WIDTH, break_on_hyphens=False)
            lines.append((unit, wrapped[0], qualifier, state))
            lines.extend(("", more, "", "") for more in wrapped[1:])
            not_low += 0 if state == "low" else len(names)
    if errors:
        print("\n".join(errors), file=sys.stderr)
        return 1

    widths = [max(len(row[column]) for row in lines + [PAYLOAD_HEADER]) for column in range(4)]
    rule = "  ".join("=" * width for width in widths)
    print(rule)
    for row in [PAYLOAD_HEADER, None] + lines + [None]:
        print(rule if row is None else "  ".join(
            cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    if not_low:
        print("payload: %d outputs unknown while their qualifier was high or unknown" % not_low,
              file=sys.stderr)
        return 1
    return 0


def main(argv):
    if len(argv) >= 2 and argv[0] == "synth":
        return synth_summary(argv[1])
    if len(argv) == 4 and argv[0] == "eqjob":
        return eq_job(argv[1], argv[2], argv[3])
    if len(argv) >= 2 and argv[0] == "pnr":
        return pnr_table(argv[1], argv[2:])
    if len(argv) >= 2 and argv[0] == "payload":
        return payload_table(argv[1], argv[2:])
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
