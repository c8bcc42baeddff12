# =============================================================================
# test_fft.py : FFT unit tests against NumPy and the bit-exact model
# =============================================================================

import os

import numpy as np

import cocotb
from cocotb.triggers import RisingEdge, Timer

import fft_stim as fs

CAPTURE = "capture.txt"


def build_params(dut):
    ants = int(dut.NUM_ANT.value)
    lmax = int(dut.LOG2_NMAX.value)
    long_run = int(dut.LONG.value)
    return ants, lmax, long_run


async def play(dut, stim):
    frames = stim.write(os.getcwd())
    assert frames <= int(dut.MAX_FRAMES.value), "stimulus longer than the player memory"
    dut.n_frames.value = frames
    dut.start.value = 1
    await RisingEdge(dut.done)
    dut.start.value = 0
    await Timer(20, unit="ns")
    return fs.read_capture(CAPTURE)


def new_stim(dut, seed):
    ants, lmax, long_run = build_params(dut)
    rng = np.random.default_rng(seed)
    stim = fs.Stimulus(ants, lmax, rng)
    stim.reset(2)
    stim.bubbles(int(rng.integers(3, 20)))
    return stim, rng, long_run


@cocotb.test()
async def sizes_random_and_tones(dut):
    """Every size with Gaussian, full-disk random and full-scale tone symbols."""
    stim, rng, long_run = new_stim(dut, 101)
    repeats = 4 if long_run else 1
    for _ in range(repeats):
        for n in range(8, stim.lmax + 1):
            size = 2 ** n
            for source in ("gauss", "disk", "tone"):
                if source == "gauss":
                    x = fs.gauss(rng, stim.ants, size, 2.0 ** 12)
                elif source == "disk":
                    x = fs.disk(rng, stim.ants, size)
                else:
                    x = fs.tone(rng, stim.ants, size)
                stim.symbol(x, n)
                stim.bubbles(int(rng.integers(8, size // 4 + 1)))
    stim.drain()
    items, strays = await play(dut, stim)
    count, sats, _ = fs.check(stim, items, strays, dut._log)
    assert count == len(stim.symbols)
    assert sats == 0, "a symbol inside the full-scale circle saturated"


@cocotb.test()
async def size_sequence_short_prefix(dut):
    """Random per-symbol sizes at L = 8, with the largest-smallest-largest change."""
    stim, rng, long_run = new_stim(dut, 202)
    lmax = stim.lmax
    sizes = [lmax, 8, lmax, 8, 8, lmax - 1, 8, lmax]
    sizes += list(rng.integers(8, lmax + 1, 40 if long_run else 10))
    for n in sizes:
        n = int(n)
        stim.symbol(fs.gauss(rng, stim.ants, 2 ** n, 2.0 ** 11), n)
        stim.bubbles(8)
    # shortest symbols at the closest spacing (263 pushes) fill the
    # descriptor FIFO to its bound
    burst = 2 * 2 ** lmax // 263 + 4
    for _ in range(burst):
        stim.symbol(fs.gauss(rng, stim.ants, 256, 2.0 ** 11), 8)
        stim.bubbles(7)
    stim.drain()
    items, strays = await play(dut, stim)
    count, _, _ = fs.check(stim, items, strays, dut._log)
    assert count == len(sizes) + burst
    depth = int(dut.u_fft.DESC_DEPTH.value)
    level = int(dut.desc_level_max.value)
    dut._log.info("descriptor FIFO reached %d of %d", level, depth)
    assert depth - 2 <= level <= depth


@cocotb.test()
async def bubbles_and_holds(dut):
    """Held frames inside windows and bubble gaps of 7 to 40 between symbols."""
    stim, rng, long_run = new_stim(dut, 303)
    count_syms = 16 if long_run else 6
    for _ in range(count_syms):
        n = int(rng.integers(8, min(stim.lmax, 10) + 1))
        stim.symbol(fs.gauss(rng, stim.ants, 2 ** n, 2.0 ** 12), n, hold_prob=0.04)
        stim.bubbles(int(rng.choice([7, 8, 9, 40])))
    stim.holds(5)
    stim.bubbles(3)
    stim.holds(2)
    stim.drain()
    items, strays = await play(dut, stim)
    count, _, _ = fs.check(stim, items, strays, dut._log)
    assert count == count_syms


@cocotb.test()
async def saturation_count(dut):
    """Overload symbols set FLAG_FFT_SAT and pulse fft_sat once each."""
    stim, rng, _ = new_stim(dut, 404)
    kinds = ["gauss", "overload", "overload", "gauss", "overload", "gauss"]
    for i, kind in enumerate(kinds):
        n = int(rng.integers(8, 11))
        size = 2 ** n
        x = fs.overload(rng, stim.ants, size) if kind == "overload" else \
            fs.gauss(rng, stim.ants, size, 2.0 ** 12)
        stim.symbol(x, n, sat_flag_in=(i == 5))
        stim.bubbles(8)
    stim.drain()
    items, strays = await play(dut, stim)
    count, sats, _ = fs.check(stim, items, strays, dut._log)
    assert count == len(kinds)
    assert sats == kinds.count("overload"), f"{sats} saturated symbols"
    pulses = sum(1 for item in items if item[7])
    assert pulses == sats


@cocotb.test()
async def reset_mid_symbol(dut):
    """Reset inside a window, the window's tail without its start, a reset with
    a symbol in flight, and windows starting on the first cycle after a reset."""
    stim, rng, _ = new_stim(dut, 505)
    lmax = stim.lmax
    n = lmax
    size = 2 ** n
    # first symbol cut by the reset half way
    stim.symbol(fs.gauss(rng, stim.ants, size, 2.0 ** 12), n)
    cut = stim.symbols[-1]["frame"] + size // 2
    stim.frames = stim.frames[:cut]
    stim.reset(3)
    # rest of the cut window, pushed without its start
    stim.fragment(fs.gauss(rng, stim.ants, size // 2, 2.0 ** 12))
    stim.bubbles(8)
    for n in (8, lmax, 9):
        stim.symbol(fs.gauss(rng, stim.ants, 2 ** n, 2.0 ** 12), n)
        stim.bubbles(8)
    stim.drain()
    # reset again while a symbol is in flight, then restart
    stim.symbol(fs.gauss(rng, stim.ants, 512, 2.0 ** 12), 9)
    stim.bubbles(300)
    stim.reset(1)
    stim.symbol(fs.tone(rng, stim.ants, 256), 8)
    stim.bubbles(8)
    stim.drain()
    items, strays = await play(dut, stim)
    count, _, _ = fs.check(stim, items, strays, dut._log)
    assert count == 4, f"{count} symbols out of the four not cut by a reset"


@cocotb.test()
async def abort_mid_window(dut):
    """Windows completed with zero groups after FLAG_ABORT rises in win_desc
    leave with FLAG_ABORT, their neighbours without it."""
    stim, rng, _ = new_stim(dut, 606)
    lmax = stim.lmax
    flag = 1 << (fs.DESC_FLAG_LSB + fs.FLAG_ABORT)
    # (log2 size, first zero group or None, abort already at win_sos)
    plan = [(9, None, False),
            (9, 200, False),
            (8, None, False),
            (lmax, 2 ** lmax // 3, False),
            (10, None, False),
            (8, 1, False),
            (8, None, False),
            (9, 511, False),
            (9, None, False),
            (8, 100, True),
            (8, None, False)]
    for n, abort_at, abort_in in plan:
        size = 2 ** n
        x = fs.gauss(rng, stim.ants, size, 2.0 ** 12)
        hold = 0.04 if abort_at is not None else 0.0
        stim.symbol(x, n, hold_prob=hold, abort_in=abort_in, abort_at=abort_at)
        # win_desc keeps the flag until the next window start
        stim.bubbles(int(rng.integers(8, 40)), abort=(abort_at is not None or abort_in))
    stim.drain()
    items, strays = await play(dut, stim)
    count, _, _ = fs.check(stim, items, strays, dut._log)
    assert count == len(plan)
    flags = [bool(item[8] & flag) for item in items if item[1]]
    want = [abort_at is not None or abort_in for _, abort_at, abort_in in plan]
    assert flags == want, f"FLAG_ABORT per symbol {flags}, expected {want}"
