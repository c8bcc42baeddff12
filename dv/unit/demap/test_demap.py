# =============================================================================
# test_demap.py : demapper against the bit-exact and float models
# =============================================================================

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from vzmodel import demap as model
from vzmodel.rx_float import maxlog_llr
from vzmodel.tx import constellation

LATENCY = 16
Y_MAX = (1 << 17) - 1
G_MAX = (1 << 18) - 1

# descriptor fields
DESC_SEQ_LSB = 0
DESC_TAG_LSB = 40
DESC_M_LSB = 59


def descriptor(seq, tag, mcode):
    return seq << DESC_SEQ_LSB | tag << DESC_TAG_LSB | mcode << DESC_M_LSB


def to_u(value, width):
    return int(value) & ((1 << width) - 1)


async def start(dut, scale=16, mode=0):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.reg_llr_scale.value = scale
    dut.reg_out_mode.value = mode
    idle(dut)
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


def idle(dut):
    dut.mrc_valid.value = 0
    dut.mrc_sos.value = 0
    dut.mrc_eos.value = 0
    dut.mrc_sc.value = 0
    dut.mrc_y_i.value = 0
    dut.mrc_y_q.value = 0
    dut.mrc_g.value = 0
    dut.mrc_desc.value = 0


def symbol(rng, mcode, count, seq, noise=0.05, edge=True):
    """Items of one symbol: dicts with y_i, y_q, g, sc and flags."""
    bits = 2 * (mcode + 1)
    points, _ = constellation(bits)
    g = rng.integers(1000, 1 << 17, count)
    x = points[rng.integers(0, points.size, count)]
    sigma = noise * rng.uniform(0.0, 3.0, count)
    y = g * x + (rng.normal(size=count) + 1j * rng.normal(size=count)) * g * sigma
    y_i = np.clip(np.round(y.real), -Y_MAX - 1, Y_MAX).astype(np.int64)
    y_q = np.clip(np.round(y.imag), -Y_MAX - 1, Y_MAX).astype(np.int64)
    if edge and count > 12:
        corner = [(-Y_MAX - 1, Y_MAX, G_MAX), (Y_MAX, -Y_MAX - 1, G_MAX),
                  (0, 0, 0), (Y_MAX, Y_MAX, 0), (-Y_MAX - 1, 0, 1), (0, 0, G_MAX),
                  (5, -5, 1 << 17), (Y_MAX, -Y_MAX - 1, 1 << 10), (1, -1, G_MAX)]
        for n, (a, b, c) in enumerate(corner):
            y_i[n], y_q[n], g[n] = a, b, c
    items = []
    for n in range(count):
        items.append(dict(y_i=int(y_i[n]), y_q=int(y_q[n]), g=int(g[n]),
                          sc=int(rng.integers(0, 1 << 13)), sos=n == 0,
                          eos=n == count - 1, desc=descriptor(seq, seq % 16, mcode)))
    return items


async def play(dut, schedule, settings=None, tail=LATENCY + 8, now=False):
    """Drive one item (or None) per cycle and collect the outputs.

    settings maps a cycle to (scale, mode) applied in that cycle. With now set,
    the first item is driven at once, in the current falling edge.
    """
    out = []
    settings = settings or {}
    for cycle in range(len(schedule) + tail):
        if cycle > 0 or not now:
            await FallingEdge(dut.clk)
        if int(dut.dm_valid.value):
            out.append(dict(data=int(dut.dm_data.value), csi=int(dut.dm_csi.value),
                            sc=int(dut.dm_sc.value), sos=int(dut.dm_sos.value),
                            eos=int(dut.dm_eos.value), desc=int(dut.dm_desc.value),
                            cycle=cycle))
        if cycle in settings:
            dut.reg_llr_scale.value, dut.reg_out_mode.value = settings[cycle]
        item = schedule[cycle] if cycle < len(schedule) else None
        if item is None:
            idle(dut)
            continue
        dut.mrc_valid.value = 1
        dut.mrc_sos.value = int(item["sos"])
        dut.mrc_eos.value = int(item["eos"])
        dut.mrc_sc.value = item["sc"]
        dut.mrc_y_i.value = to_u(item["y_i"], 18)
        dut.mrc_y_q.value = to_u(item["y_q"], 18)
        dut.mrc_g.value = item["g"]
        dut.mrc_desc.value = item["desc"]
        item["cycle"] = cycle
    return out


def expect(items, mcode, scale, mode):
    y_i = [it["y_i"] for it in items]
    y_q = [it["y_q"] for it in items]
    g = [it["g"] for it in items]
    return model.demap(y_i, y_q, g, mcode, scale, mode)


def check_items(items, out, mcode, scale, mode):
    data, csi = expect(items, mcode, scale, mode)
    assert len(out) == len(items), f"{len(out)} outputs for {len(items)} items"
    for n, (it, got) in enumerate(zip(items, out)):
        assert got["cycle"] - it["cycle"] == LATENCY, "latency"
        assert got["data"] == data[n], (
            f"item {n} mcode {mcode} scale {scale}: {got['data']:016x} != {data[n]:016x}")
        assert got["csi"] == csi[n]
        assert got["sc"] == it["sc"]
        assert got["sos"] == int(it["sos"]) and got["eos"] == int(it["eos"])
        if it["sos"]:
            assert got["desc"] == it["desc"]


@cocotb.test()
async def llr_every_modulation(dut):
    """Every modulation and scale against vzmodel.demap, one item per cycle."""
    await start(dut)
    rng = np.random.default_rng(3)
    checked = 0
    for mcode in range(5):
        for scale in (0, 1, 16, 77, 255):
            items = symbol(rng, mcode, 400, seq=mcode * 8 + 1)
            schedule = [None] * 2 + items
            out = await play(dut, schedule, settings={0: (scale, 0)})
            check_items(items, out, mcode, scale, 0)
            checked += len(items)
    assert checked == 5 * 5 * 400


@cocotb.test()
async def llr_against_float_maxlog(dut):
    """Soft bits agree with exact float max-log LLRs within the rounding bound."""
    await start(dut)
    rng = np.random.default_rng(8)
    worst = 0.0
    saturated = unsaturated = 0
    for mcode in range(5):
        bits = 2 * (mcode + 1)
        for scale in (4, 40, 200):
            items = symbol(rng, mcode, 300, seq=2, noise=0.08, edge=False)
            out = await play(dut, [None] * 2 + items, settings={0: (scale, 0)})
            assert len(out) == len(items)
            y = np.array([it["y_i"] + 1j * it["y_q"] for it in items])
            g = np.array([it["g"] for it in items], dtype=float)
            ref = np.clip(maxlog_llr(y, g, bits) * scale / 2 ** 13, -31, 31)
            got = np.array([model.unpack_llr(o["data"], bits) for o in out])
            err = np.abs(got - ref)
            worst = max(worst, float(err.max()))
            assert err.max() <= 0.75, f"mcode {mcode} scale {scale}: error {err.max():.3f}"
            assert np.all(np.sign(got[np.abs(ref) >= 1]) == np.sign(ref[np.abs(ref) >= 1]))
            saturated += int(np.sum(np.abs(got) == 31))
            unsaturated += int(np.sum(np.abs(got) < 31))
    assert saturated > 100 and unsaturated > 1000
    dut._log.info("largest deviation from float max-log: %.3f LSB", worst)


@cocotb.test()
async def symbol_mode_layout(dut):
    """Symbol mode carries y and g with the mode bit; CSI is unchanged."""
    await start(dut, mode=1)
    rng = np.random.default_rng(5)
    for mcode in (0, 4):
        items = symbol(rng, mcode, 200, seq=7)
        out = await play(dut, [None] + items)
        check_items(items, out, mcode, 16, 1)
        for it, got in zip(items, out):
            word = got["data"]
            assert word >> 63 == 1 and (word >> 54) & 0x1FF == 0
            assert (word >> 36) & G_MAX == it["g"]


@cocotb.test()
async def settings_taken_at_sos(dut):
    """Scale and mode written mid-symbol apply from the next SOS on."""
    await start(dut, scale=16, mode=0)
    rng = np.random.default_rng(9)
    first = symbol(rng, 2, 60, seq=1)
    second = symbol(rng, 3, 60, seq=2)
    third = symbol(rng, 1, 60, seq=3)
    schedule = []
    for items in (first, second, third):
        for it in items:
            schedule.append(it)
            schedule.append(None)
    # second symbol starts at cycle 120, third at 240
    settings = {30: (200, 1), 150: (3, 0), 239: (90, 1)}
    out = await play(dut, schedule, settings=settings)
    assert len(out) == 180
    check_items(first, out[:60], 2, 16, 0)
    check_items(second, out[60:120], 3, 200, 1)
    check_items(third, out[120:], 1, 90, 1)


@cocotb.test()
async def spaced_and_bursty_input(dut):
    """Items every cycle, every fourth cycle and in random gaps."""
    await start(dut, scale=40)
    rng = np.random.default_rng(12)
    items = symbol(rng, 4, 500, seq=9)
    schedule = []
    for it in items:
        schedule.append(it)
        schedule.extend([None] * int(rng.choice([0, 0, 1, 3, 3, 7])))
    out = await play(dut, schedule)
    check_items(items, out, 4, 40, 0)


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset empties the pipeline; an item in the first cycle after it passes."""
    await start(dut, scale=16)
    rng = np.random.default_rng(21)
    items = symbol(rng, 1, 40, seq=4)
    for cycle, it in enumerate(items[:20]):
        await FallingEdge(dut.clk)
        dut.mrc_valid.value = 1
        dut.mrc_sos.value = int(it["sos"])
        dut.mrc_eos.value = 0
        dut.mrc_y_i.value = to_u(it["y_i"], 18)
        dut.mrc_y_q.value = to_u(it["y_q"], 18)
        dut.mrc_g.value = it["g"]
        dut.mrc_desc.value = it["desc"]
    dut.rst_n.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.dm_valid.value) == 0
    dut.rst_n.value = 1
    fresh = symbol(rng, 0, 30, seq=5)
    out = await play(dut, fresh, now=True)
    check_items(fresh, out, 0, 16, 0)
