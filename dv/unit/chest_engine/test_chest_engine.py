# =============================================================================
# test_chest_engine.py : transform engine against the model and NumPy
# =============================================================================

import os

import numpy as np

import cocotb
from cocotb.triggers import RisingEdge, Timer

import engine_stim as es
from vzmodel import chest_dft, chest_engine, tx

CAPTURE = "capture.txt"


def new_stim(dut):
    stim = es.Stimulus(int(dut.NUM_ANT.value), int(dut.LOG2_NMAX.value))
    stim.reset(2)
    stim.idle(5)
    return stim


async def play_and_check(dut, stim):
    words = stim.write(os.getcwd())
    assert words <= int(dut.MAX_WORDS.value), "stimulus longer than the player memory"
    dut.n_words.value = words
    dut.start.value = 1
    await RisingEdge(dut.done)
    dut.start.value = 0
    await Timer(20, unit="ns")
    report, worst = es.check(stim, es.read_capture(CAPTURE), dut._log)
    dut._log.info("%d passes, %d dropped, largest error %.3f of the bound against NumPy",
                  len(stim.passes), report.dropped, worst)
    assert not report.errors, f"{len(report.errors)} mismatches, first: {report.errors[0]}"
    return worst


def forward_count(m):
    """Forward passes of a set at this size: G = N/M."""
    return 8 if m <= 7 else 4 if m <= 9 else 2


@cocotb.test()
async def every_size_sets(dut):
    """Every M: inverse pass, back-to-back fixed-schedule passes, a halving forward pass."""
    stim = new_stim(dut)
    rng = np.random.default_rng(11)
    for m in stim.sizes:
        active = 1 + m % stim.ants
        size = 1 << m
        stim.transform(es.disk(rng, active, size, 32760), m, inverse=True)
        radius = chest_engine.safe_input(m, True)
        for residue in range(forward_count(m)):
            stim.transform(es.disk(rng, active, size, radius), m, fixed=True,
                           wait="idle" if residue == 0 else None)
        stim.transform(es.disk(rng, stim.ants, size, 32760), m)
    stim.drain()
    worst = await play_and_check(dut, stim)
    assert all(p["out"]["sat_count"] == 0 for p in stim.passes)
    assert worst > 0


@cocotb.test()
async def antenna_counts(dut):
    """One to NUM_ANT active antennas at the smallest and largest M, full-scale tones."""
    stim = new_stim(dut)
    rng = np.random.default_rng(12)
    for m in (stim.sizes[0], stim.sizes[-1]):
        size = 1 << m
        for active in range(1, stim.ants + 1):
            bins = rng.integers(0, size, active)
            tone = np.exp(2j * np.pi * np.outer(bins, np.arange(size)) / size)
            stim.transform(np.round(32000 * tone), m, inverse=True)
            radius = chest_engine.safe_input(m, True) - 2
            stim.transform(np.round(radius * tone.conj()), m, fixed=True)
    stim.drain()
    await play_and_check(dut, stim)


@cocotb.test()
async def channel_sets(dut):
    """Sets of the estimate path: filled grid of a channel, then the turned taps."""
    stim = new_stim(dut)
    rng = np.random.default_rng(13)
    nmax = 1 << stim.lmax
    for n, spacing in ((256, 8), (1024, 4), (nmax, 2)):
        size = n // spacing
        m = size.bit_length() - 1
        delays = np.sort(rng.choice(np.arange(1, 40), 8, replace=False))
        taps = rng.normal(size=(stim.ants, 8)) + 1j * rng.normal(size=(stim.ants, 8))
        k = tx.subcarriers(n)
        h = taps @ np.exp(-2j * np.pi * np.outer(delays + 8, k) / n)
        index, point = chest_dft.grid_points(size)
        captured = np.zeros((stim.ants, size), dtype=complex)
        values = h[:, point * spacing + n // 2] * 2 ** 13 / np.abs(h).max()
        captured[:, index] = np.round(values.real) + 1j * np.round(values.imag)
        r_ref = int(round(-(8 + delays[0]) * 2 ** 32 / n)) & chest_dft.M32
        out = stim.transform(chest_dft.inverse_input(n, spacing, captured, r_ref), m,
                             inverse=True)
        response = chest_engine.natural(out["re"], m) + 1j * chest_engine.natural(out["im"], m)
        spread = min(40, size - 9)
        first, last = chest_dft.window(n, r_ref, 8, spread, 4, 4)
        inputs, _ = chest_dft.forward_inputs(n, spacing, response, first, last)
        for residue in range(spacing):
            stim.transform(inputs[residue], m, fixed=True, wait="idle" if residue == 0 else None)
    stim.drain()
    await play_and_check(dut, stim)


@cocotb.test()
async def saturation_flags(dut):
    """Overload on every pass kind: per-item flags and counts as the model."""
    stim = new_stim(dut)
    rng = np.random.default_rng(14)
    for m in (stim.sizes[0], 8, stim.sizes[-1]):
        size = 1 << m
        square = np.round(rng.uniform(-32767, 32767, (stim.ants, size))
                          + 1j * rng.uniform(-32767, 32767, (stim.ants, size)))
        stim.transform(square, m, inverse=True)
        constant = np.zeros((stim.ants, size), dtype=complex)
        constant[0] = 20000
        stim.transform(constant, m, fixed=True)
        stim.transform(square, m, fixed=True, wait=None)
        stim.transform(square, m)
    stim.drain()
    await play_and_check(dut, stim)
    assert sum(p["out"]["sat_count"] > 0 for p in stim.passes) >= 6


@cocotb.test()
async def handshake_back_to_back(dut):
    """Same-size passes with and without gaps while busy, size changes when idle."""
    stim = new_stim(dut)
    rng = np.random.default_rng(15)
    sizes = list(stim.sizes)
    for m in (sizes[1], sizes[0], sizes[-2], sizes[2]):
        size = 1 << m
        radius = chest_engine.safe_input(m, True)
        stim.transform(es.disk(rng, stim.ants, size, 32760), m, inverse=True)
        stim.transform(es.disk(rng, stim.ants, size, 32760), m, inverse=True, wait=None)
        stim.transform(es.disk(rng, stim.ants, size, radius), m, fixed=True)
        stim.idle(3)
        stim.transform(es.disk(rng, stim.ants, size, radius), m, fixed=True, wait="slot")
        stim.transform(es.disk(rng, stim.ants, size, radius), m, fixed=True, wait=None)
    stim.drain()
    await play_and_check(dut, stim)


@cocotb.test()
async def abandon_in_flight(dut):
    """Abandon during an input, during an output, between back-to-back passes and when idle."""
    stim = new_stim(dut)
    rng = np.random.default_rng(16)
    for m in (stim.sizes[0], 9, stim.sizes[-1]):
        size = 1 << m
        radius = chest_engine.safe_input(m, True)
        stim.transform(es.disk(rng, stim.ants, size, 32760), m)
        # input cut in slot NUM_ANT-1 half way, then a new pass of another kind at once
        stim.transform(es.disk(rng, stim.ants, size, 32760), m, inverse=True,
                       items=size * stim.ants // 2 - 1)
        stim.abandon()
        stim.transform(es.disk(rng, stim.ants, size, radius), m, fixed=True, wait="slot")
        # output half out
        stim.transform(es.disk(rng, stim.ants, size, radius), m, fixed=True, wait=None)
        stim.abandon(after=size * stim.ants // 2 + 11)
        stim.transform(es.disk(rng, stim.ants, size, 32760), m, inverse=True, wait="slot")
        # two back-to-back passes, dropped while the second is fed
        stim.transform(es.disk(rng, stim.ants, size, radius), m, fixed=True)
        stim.transform(es.disk(rng, stim.ants, size, radius), m, fixed=True, wait=None,
                       items=size * stim.ants // 4)
        stim.abandon()
        stim.transform(es.disk(rng, stim.ants, size, radius), m, fixed=True, wait="slot")
        stim.drain()
        stim.abandon(after=5)
    stim.idle(4)
    await play_and_check(dut, stim)


@cocotb.test()
async def reset_mid_pass(dut):
    """Reset inside an input and inside an output, a pass at the first slot 0 after it."""
    stim = new_stim(dut)
    rng = np.random.default_rng(17)
    m = stim.sizes[-1]
    size = 1 << m
    radius = chest_engine.safe_input(m, True)
    stim.transform(es.disk(rng, stim.ants, size, 32760), m, inverse=True,
                   items=size * stim.ants // 3)
    stim.reset(3)
    stim.transform(es.disk(rng, stim.ants, size, radius), m, fixed=True, wait="slot")
    stim.idle(size * stim.ants // 2)
    stim.reset(1)
    stim.transform(es.disk(rng, stim.ants, 32, 32760), 5, inverse=True, wait="slot")
    stim.drain()
    await play_and_check(dut, stim)
