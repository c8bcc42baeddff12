# =============================================================================
# test_demap.py : demapper against the bit-exact and float models
# =============================================================================

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from vzmodel import demap as model
from vzmodel import layout
from vzmodel.rx_float import maxlog_llr
from vzmodel.tx import constellation

LATENCY = 17
Y_MAX = (1 << 17) - 1
G_MAX = (1 << 18) - 1

GEXP_MASK = (1 << layout.DESC_FIELDS["bexp"][1]) - 1


def descriptor(seq, tag, mcode, gexp=0):
    # The move comes from its own generator per sequence number, so that the
    # item stimulus drawn from the test generator stays the same.
    move = int(np.random.default_rng(seq).integers(0, 1 << layout.DESC_FIELDS["move"][1]))
    return layout.desc_pack(seq=seq, tag=tag, m_code=mcode, move=move, bexp=gexp)


def gexp_of(item):
    return model.gexp_signed(layout.field_get(item["desc"], "bexp"))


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


def symbol(rng, mcode, count, seq, noise=0.05, edge=True, gexp=9):
    """Items of one symbol: dicts with y_i, y_q, g, sc and flags.

    gexp is the combiner's exponent g written into the descriptor.
    """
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
                          eos=n == count - 1,
                          desc=descriptor(seq, seq % 16, mcode, gexp)))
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
    return model.demap(y_i, y_q, g, mcode, scale, mode, gexp_of(items[0]))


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


# exponents per symbol: the combiner's range, its ends and codes beyond it
GEXP_SWEEP = (9, 0, 24, -24, 31, -32, 16, -17, 13, 6, -3, 20, 11)


@cocotb.test()
async def llr_every_modulation(dut):
    """Every modulation, scale and exponent against vzmodel.demap, one item per cycle."""
    await start(dut)
    rng = np.random.default_rng(3)
    checked = 0
    for mcode in range(5):
        for n, scale in enumerate((0, 1, 16, 77, 255)):
            gexp = GEXP_SWEEP[(5 * mcode + n) % len(GEXP_SWEEP)]
            items = symbol(rng, mcode, 400, seq=mcode * 8 + 1, gexp=gexp)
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
        for scale, gexp in ((4, 6), (40, 10), (200, 13)):
            items = symbol(rng, mcode, 300, seq=2, noise=0.08, edge=False, gexp=gexp)
            out = await play(dut, [None] * 2 + items, settings={0: (scale, 0)})
            assert len(out) == len(items)
            y = np.array([it["y_i"] + 1j * it["y_q"] for it in items])
            g = np.array([it["g"] for it in items], dtype=float)
            ref = np.clip(maxlog_llr(y, g, bits) * scale / 2 ** (4 + gexp), -31, 31)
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
    """Symbol mode carries y, G, the exponent g and the mode bit."""
    await start(dut, mode=1)
    rng = np.random.default_rng(5)
    cases = ((0, -5), (4, 31), (2, 24), (1, -32))
    symbols = [symbol(rng, mcode, 200, seq=7 + n, gexp=gexp)
               for n, (mcode, gexp) in enumerate(cases)]
    # back to back, so the exponent changes between adjacent items
    out = await play(dut, [None] + [it for items in symbols for it in items])
    assert len(out) == 200 * len(cases)
    for n, ((mcode, gexp), items) in enumerate(zip(cases, symbols)):
        got_items = out[200 * n:200 * (n + 1)]
        check_items(items, got_items, mcode, 16, 1)
        for it, got in zip(items, got_items):
            word = got["data"]
            assert word >> 63 == 1 and (word >> 60) & 0x7 == 0
            assert (word >> 36) & G_MAX == it["g"]
            assert (word >> 54) & GEXP_MASK == gexp & GEXP_MASK
            assert model.unpack_gexp(word) == gexp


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


def base_symbol(rng, mcode, count, gexp, g_low, g_high):
    """y and G of one symbol at exponent gexp, noise of variance 2^g G per sample."""
    points, _ = constellation(2 * (mcode + 1))
    g = rng.integers(g_low, g_high, count)
    x = points[rng.integers(0, points.size, count)]
    std = np.sqrt(g * 2.0 ** gexp / 2)
    y = g * x + (rng.normal(size=count) + 1j * rng.normal(size=count)) * std
    return np.round(y.real).astype(np.int64), np.round(y.imag).astype(np.int64), g


def scaled_symbol(base, shift, mcode, gexp, seq, rng):
    """The base symbol with y and G multiplied by 2^shift and exponent gexp."""
    y_i, y_q, g = base
    count = len(g)
    return [dict(y_i=int(y_i[n]) << shift, y_q=int(y_q[n]) << shift, g=int(g[n]) << shift,
                 sc=int(rng.integers(0, 1 << 13)), sos=n == 0, eos=n == count - 1,
                 desc=descriptor(seq, seq % 16, mcode, gexp))
            for n in range(count)]


@cocotb.test()
async def exponent_change_keeps_llr_scale(dut):
    """Back-to-back symbols with the same y 2^-g and G 2^-g give the same soft bits and CSI."""
    # (modulation, scale, base exponent, G range of the base, exponent steps)
    cases = ((1, 16, 3, 256, 1024, (0, 5, 2, 6, 1, 4)),
             (3, 8, 0, 512, 2048, (0, 3, 5, 1, 4, 2)),
             (4, 3, -4, 1024, 2048, (0, 3, 5, 1, 4, 2)))
    rng = np.random.default_rng(31)
    for mcode, scale, gbase, g_low, g_high, steps in cases:
        await start(dut, scale=scale)
        bits = 2 * (mcode + 1)
        base = base_symbol(rng, mcode, 64, gbase, g_low, g_high)
        symbols = [scaled_symbol(base, step, mcode, gbase + step, 20 + n, rng)
                   for n, step in enumerate(steps)]
        schedule = [it for items in symbols for it in items]
        out = await play(dut, schedule)
        assert len(out) == len(schedule)
        first_llr = first_csi = None
        unsaturated = 0
        for n, (step, items) in enumerate(zip(steps, symbols)):
            got = out[64 * n:64 * (n + 1)]
            check_items(items, got, mcode, scale, 0)
            llr = np.array([model.unpack_llr(o["data"], bits) for o in got])
            csi = np.array([o["csi"] for o in got])
            y = np.array([it["y_i"] + 1j * it["y_q"] for it in items])
            g = np.array([it["g"] for it in items], dtype=float)
            ref = np.clip(maxlog_llr(y, g, bits) * scale / 2 ** (4 + gbase + step), -31, 31)
            assert np.abs(llr - ref).max() <= 1.25, (
                f"mcode {mcode} g {gbase + step}: {np.abs(llr - ref).max():.3f} from float")
            unsaturated += int(np.sum(np.abs(llr) < 31))
            if first_llr is None:
                first_llr, first_csi = llr, csi
                assert 0 < csi.min() and csi.max() < 255
                continue
            assert np.abs(llr - first_llr).max() <= 1, f"mcode {mcode} g {gbase + step}"
            assert np.array_equal(csi, first_csi), f"CSI moved at g {gbase + step}"
        assert unsaturated > 0.2 * 64 * bits * len(steps), f"mcode {mcode}: {unsaturated} unsaturated"


@cocotb.test()
async def csi_code(dut):
    """CSI is 8 log2(G 2^-g) + 64 in eighths of an octave, clamped to 0 and 255."""
    await start(dut)
    rng = np.random.default_rng(17)
    codes = []
    for n, gexp in enumerate((0, 11, -9, 24, -24, 31, -32, 5)):
        items = symbol(rng, 2, 120, seq=40 + n, edge=False, gexp=gexp)
        gains = [0, 1, 2, 3, 7, 8, 9, G_MAX, 1 << 17] + [
            int(v) for v in np.round(2.0 ** rng.uniform(0, 18, 111)).clip(1, G_MAX)]
        for it, value in zip(items, gains):
            it["g"] = value
        out = await play(dut, items)
        check_items(items, out, 2, 16, 0)
        clamped = min(max(model.gexp_signed(gexp), -24), 24)
        for it, got in zip(items, out):
            codes.append(got["csi"])
            if it["g"] == 0:
                assert got["csi"] == 0
                continue
            ideal = 8 * (np.log2(it["g"]) - clamped) + 64
            if 0 < got["csi"] < 255:
                assert abs(got["csi"] - ideal) <= 1, f"G {it['g']} g {gexp}: {got['csi']}"
            elif got["csi"] == 0:
                assert ideal < 1
            else:
                assert ideal > 254
    assert codes.count(0) > 9 and codes.count(255) > 9
    assert sum(0 < c < 255 for c in codes) > 400
