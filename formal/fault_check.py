#!/usr/bin/env python3
# =============================================================================
# fault_check.py : runs each proof on a copy of the RTL with one fault
# =============================================================================

"""Each fault is applied to a copy in the build folder, never to rtl/. The
proof must end in FAIL; PASS, UNKNOWN, ERROR, a time-out or a fault whose
text is no longer in the source is reported and makes the script exit 1."""

import argparse
import pathlib
import re
import shutil
import subprocess
import sys

# name, source, original text, faulty text, sby file, task, what it breaks
FAULTS = [
    ("fifo_read", "rtl/common/vz_fifo.v",
     "assign rd_data = rd_sel[rd_ptr];",
     "assign rd_data = rd_sel[wr_ptr];",
     "formal/fifo.sby", "flops", "head read from the write pointer"),
    ("fifo_bypass", "rtl/common/vz_fifo.v",
     "& ~rd_pend & (q_keep != 2'd2);",
     "& (q_keep != 2'd2);",
     "formal/fifo.sby", "ram", "bypass overtakes a read in flight"),
    ("obuf_stall", "rtl/obuf/vz_obuf.v",
     "assign out_free = ~sb_tvalid | sb_tready;",
     "assign out_free = ~sb_tvalid | 1'b1;",
     "formal/obuf.sby", "port", "port register reloads while stalled"),
    ("obuf_stall_hdr", "rtl/obuf/vz_obuf.v",
     "assign out_free = ~sb_tvalid | sb_tready;",
     "assign out_free = ~sb_tvalid | 1'b1;",
     "formal/obuf.sby", "hdr", "port register reloads while stalled"),
    ("obuf_tag", "rtl/obuf/vz_obuf.v",
     "in_tag_a     <= dm_desc[DESC_TAG_LSB +: TAG_W];",
     "in_tag_a     <= dm_desc[DESC_TAG_LSB + 1 +: TAG_W];",
     "formal/obuf.sby", "symbols", "tag taken from the wrong descriptor bits"),
    ("obuf_tag_hdr", "rtl/obuf/vz_obuf.v",
     "in_tag_a     <= dm_desc[DESC_TAG_LSB +: TAG_W];",
     "in_tag_a     <= dm_desc[DESC_TAG_LSB + 1 +: TAG_W];",
     "formal/obuf.sby", "hdr", "tag taken from the wrong descriptor bits"),
    ("obuf_marks", "rtl/obuf/vz_obuf.v",
     "in_beat_a <= {dm_eos, dm_sos, dm_csi, dm_sc, dm_data};",
     "in_beat_a <= {dm_sos, dm_eos, dm_csi, dm_sc, dm_data};",
     "formal/obuf.sby", "symbols", "first and last markers swapped"),
    ("obuf_marks_whole", "rtl/obuf/vz_obuf.v",
     "in_beat_a <= {dm_eos, dm_sos, dm_csi, dm_sc, dm_data};",
     "in_beat_a <= {dm_sos, dm_eos, dm_csi, dm_sc, dm_data};",
     "formal/obuf.sby", "whole", "first and last markers swapped"),
    ("obuf_quiet_stuck", "rtl/obuf/vz_obuf.v",
     "          if (~reg_srst_req)\n            state <= ST_RUN;",
     "          if (~reg_srst_req)\n            state <= ST_QUIET;",
     "formal/obuf.sby", "srst", "quiet kept after the request falls"),
    ("obuf_no_skip", "rtl/obuf/vz_obuf.v",
     "        skip <= 1'b1;",
     "        skip <= 1'b0;",
     "formal/obuf.sby", "srst_beats", "rest of the cut symbol delivered"),
    ("report_quiet_stuck", "rtl/report/vz_report.v",
     "          if (~reg_srst_req)\n            state <= ST_RUN;",
     "          if (~reg_srst_req)\n            state <= ST_QUIET;",
     "formal/report.sby", "fields_bmc", "quiet kept after the request falls"),
    ("report_cut_kept", "rtl/report/vz_report.v",
     "assign out_pop   = last_load | close;",
     "assign out_pop   = last_load;",
     "formal/report.sby", "fields_bmc", "cut report kept for delivery"),
    ("report_tag", "rtl/report/vz_report.v",
     "= out_desc[DESC_TAG_LSB +: TAG_W];",
     "= out_desc[DESC_TAG_LSB + 1 +: TAG_W];",
     "formal/report.sby", "fields_bmc", "tag taken from the wrong descriptor bits"),
    ("report_pop", "rtl/report/vz_report.v",
     "assign last_load = load & (beat == RP_BEATS[1:0] - 2'd1);",
     "assign last_load = load & (beat == 2'd1);",
     "formal/report.sby", "fields_bmc", "report popped after its second beat"),
    ("fft_pop", "rtl/fft/vz_fft_reorder.v",
     "assign desc_pop  = start;",
     "assign desc_pop  = start & ~head_or[0];",
     "formal/fft.sby", "order_bmc", "descriptor not popped for every symbol"),
]


def run_fault(root, build, fault):
    name, source, old, new, sby, task, _ = fault
    work = build / name
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)

    text = (root / source).read_text()
    if text.count(old) != 1:
        return "MISSING"
    faulty = work / pathlib.Path(source).name
    faulty.write_text(text.replace(old, new))

    # point the proof's file list at the faulty copy
    original = (root / sby).read_text()
    config = re.sub(r"^%s$" % re.escape(source),
                    "%s %s" % (pathlib.Path(source).name, faulty),
                    original, flags=re.M)
    if config == original:
        return "MISSING"
    job = work / "fault.sby"
    job.write_text(config)

    try:
        subprocess.run(["sby", "-f", "--prefix", str(work / "run"), str(job), task],
                       cwd=root, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                       timeout=600, check=False)
    except subprocess.TimeoutExpired:
        return "TIMEOUT"
    status = work / ("run_%s" % task) / "status"
    if not status.exists():
        return "ERROR"
    return status.read_text().split()[0]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--build", default="build/formal/faults")
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()

    root = pathlib.Path(args.root).resolve()
    build = (root / args.build).resolve()
    failures = 0
    for fault in FAULTS:
        if args.names and fault[0] not in args.names:
            continue
        result = run_fault(root, build, fault)
        caught = result == "FAIL"
        failures += not caught
        print("%-15s %-8s %-8s %s (%s)" % (fault[0], fault[5], result,
                                           "caught" if caught else "NOT CAUGHT",
                                           fault[6]))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
