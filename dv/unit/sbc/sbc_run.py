# =============================================================================
# sbc_run.py : player control and result comparison for the correlator
# =============================================================================

import pathlib

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, RisingEdge, with_timeout

from vzmodel import sbc as model


def signed(value, width):
    return model.wrap(value, width)


async def play(dut, plan, cap_taps=False):
    """Play a plan through the harness and return the estimate lines."""
    folder = pathlib.Path.cwd()
    frames = plan.write(folder, cap_taps)
    clock = cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.start.value = 0
    await ClockCycles(dut.clk, 3)
    dut.start.value = 1
    await with_timeout(RisingEdge(dut.done), 4 * frames * 2 + 20000, "ns")
    await ClockCycles(dut.clk, 2)
    dut.start.value = 0
    clock.cancel()
    ests = []
    for line in (folder / "sbc_est.txt").read_text().split("\n"):
        if not line.strip():
            continue
        f = line.split()
        ests.append(dict(cycle=int(f[0]), key=(
            int(f[1], 16), int(f[2], 16), signed(int(f[3], 16), 16),
            signed(int(f[4], 16), 16), signed(int(f[5], 16), 16), int(f[6]), int(f[7]),
            signed(int(f[8], 16), 32))))
    return ests


def expected(plan, sbc=None, skip=(), empty_before=(), ant_en=None, at_start=False):
    """Model estimates of every region in order. Threshold, mode and M are
    taken at the region's strobe, or at its correlation start with at_start.
    empty_before lists the regions after a reset or a loss of lock."""
    sbc = sbc or model.Sbc(plan.num_ant, plan.log2_nmax)
    out = []
    stream = plan.model_stream()
    refs = sorted(plan.references, key=lambda r: r[0])
    for k, rgn in enumerate(plan.regions):
        if k in empty_before:
            sbc.reset()
        # references strobed up to the cycle of the region's correlation start
        start = plan.start_cycle(rgn)
        while refs and plan.reference_cycle(refs[0][0]) <= start:
            group, ref = refs.pop(0)
            sbc.take_reference(ref, plan.reference_shifts.get(group))
        if k in skip:
            continue
        if at_start:
            thresh = plan.reg_at_start(rgn, plan.thresh)
            avg = plan.reg_at_start(rgn, plan.avg)
            mode = plan.reg_at_start(rgn, plan.mode)
        else:
            thresh = plan.reg_at_strobe(k, plan.thresh)
            avg = plan.reg_at_strobe(k, plan.avg)
            mode = plan.reg_at_strobe(k, plan.mode)
        en = ant_en if ant_en is not None else plan.reg_at_start(rgn, plan.ant_en)
        out.append(sbc.region(stream, rgn, thresh, avg, en, mode))
    return out


def compare(log, got, want):
    """Field-by-field comparison; returns the number of mismatches."""
    bad = 0
    if len(got) != len(want):
        log.error("estimate count %d, model %d", len(got), len(want))
        bad += 1
    for k, (g, w) in enumerate(zip(got, want)):
        if g["key"] != w.key():
            bad += 1
            if bad < 12:
                log.error("estimate %d: unit %s model %s", k, g["key"], w.key())
    return bad


def read_taps(folder=None):
    folder = folder or pathlib.Path.cwd()
    rows = []
    for line in (folder / "sbc_taps.txt").read_text().split("\n"):
        if line.strip():
            rows.append([int(x, 16) for x in line.split()])
    return np.array(rows, dtype=np.int64).reshape(-1, 8)
