# =============================================================================
# test_mrc.py : combiner tests against the bit-exact model
# =============================================================================

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from vzmodel import layout, mrc

KIND_GUARD, KIND_DATA, KIND_PILOT, KIND_PRE = 0, 1, 2, 3
CLOCK = []


def make_symbol(rng, num_ant, sym_idx, seq, n=64, level=12, exp_spread=3, big=False):
    k = np.arange(-n // 2, n // 2)
    kind = np.full(n, KIND_GUARD)
    used = (np.abs(k) >= 1) & (np.abs(k) <= 13 * n // 32)
    kind[used] = KIND_DATA if sym_idx else KIND_PRE
    if sym_idx:
        kind[used & (k % 6 == 0)] = KIND_PILOT
    amp = 1 << level
    h = np.clip(np.round(rng.standard_normal((n, num_ant, 2)) * amp), -32768, 32767)
    r = np.clip(np.round(rng.standard_normal((n, num_ant, 2)) * amp), -32768, 32767)
    if big:
        h[::7] = 32767
        r[::7] = -32768
    base = int(rng.integers(10, 40))
    w_man = [int(v) for v in rng.integers(32768, 65536, size=num_ant)]
    w_exp = [min(63, int(base + rng.integers(0, exp_spread + 1))) for _ in range(num_ant)]
    if big:
        w_exp = [int(rng.integers(0, 6)) for _ in range(num_ant)]
    g_exp = int(rng.integers(-20, 20))
    move_w = layout.DESC_FIELDS["move"][1]
    bexp_w = layout.DESC_FIELDS["bexp"][1]
    desc = layout.desc_pack(seq=seq, sym=sym_idx, move=int(rng.integers(0, 1 << move_w)),
                            bexp=int(rng.integers(0, 1 << bexp_w)))
    return dict(k=k, kind=kind, h=h.astype(np.int64), r=r.astype(np.int64), w_man=w_man,
                w_exp=w_exp, g_exp=g_exp, desc=desc)


def write_files(symbols, num_ant, rng, dense=True, gap=40):
    words = [0] * 20
    rows = []
    for idx, s in enumerate(symbols):
        n = len(s["k"])
        w = s["desc"]
        for a in range(num_ant):
            w = (w << 16) | s["w_man"][num_ant - 1 - a]
        for a in range(num_ant):
            w = (w << 6) | s["w_exp"][num_ant - 1 - a]
        w = (w << 6) | (s["g_exp"] & 0x3F)
        rows.append(w)
        for m in range(n):
            for a in range(num_ant):
                sos = int(m == 0 and a == 0)
                eos = int(m == n - 1 and a == num_ant - 1)
                word = (1 << 95) | (sos << 94) | (eos << 93) | (a << 91)
                word |= int(s["kind"][m]) << 89
                word |= (int(s["k"][m]) & 0x1FFF) << 76
                word |= (idx & 0xFF) << 64
                word |= (int(s["r"][m, a, 0]) & 0xFFFF) << 48
                word |= (int(s["r"][m, a, 1]) & 0xFFFF) << 32
                word |= (int(s["h"][m, a, 0]) & 0xFFFF) << 16
                word |= int(s["h"][m, a, 1]) & 0xFFFF
                words.append(word)
            if not dense:
                words.extend([0] * (4 - num_ant))
            elif rng.random() < 0.1:
                words.extend([0] * int(rng.integers(1, 4)))
        words.extend([0] * gap)
    words.extend([0] * 40)
    with open("mrc_stim.hex", "w") as f:
        f.write("\n".join(f"{v:024x}" for v in words) + "\n")
    with open("mrc_sym.hex", "w") as f:
        f.write("\n".join(f"{v:x}" for v in rows) + "\n")
    # the player stops well inside the trailing zeros
    return len(words) - 30


def expected(symbols, ant_en):
    out = []
    for s in symbols:
        if layout.field_get(s["desc"], "sym") == 0:
            continue
        idx, yi, yq, g = mrc.combine(s["kind"], s["h"], s["r"], s["w_man"], s["w_exp"],
                                     ant_en)
        desc = layout.field_set(s["desc"], "bexp", s["g_exp"])
        for m in range(len(idx)):
            out.append((int(m == 0), int(m == len(idx) - 1), int(s["k"][idx[m]]),
                        int(yi[m]), int(yq[m]), int(g[m]), desc))
    return out


def parse():
    got = []
    with open("mrc_out.txt") as f:
        for line in f:
            p = line.split()
            flags, sc, yi, yq, g, desc = (int(v, 16) for v in p[1:])
            got.append(((flags >> 1) & 1, flags & 1, sc - 0x2000 if sc & 0x1000 else sc,
                        yi - 0x40000 if yi & 0x20000 else yi,
                        yq - 0x40000 if yq & 0x20000 else yq, g, desc))
    return got


async def start(dut, ant_en):
    # one clock per test: tasks end with the test that started them
    if not CLOCK or CLOCK[-1].done():
        CLOCK.append(cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start()))
    dut.play.value = 0
    dut.load.value = 0
    dut.close.value = 0
    dut.in_ant_en.value = ant_en
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 4)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)


async def run(dut, symbols, ant_en, rng, dense=True, reset_at=None, gap=40):
    length = write_files(symbols, int(dut.NUM_ANT.value), rng, dense, gap)
    dut.load.value = 1
    await ClockCycles(dut.clk, 1)
    await FallingEdge(dut.clk)
    dut.play.value = 1
    if reset_at is None:
        await ClockCycles(dut.clk, length)
    else:
        await ClockCycles(dut.clk, reset_at)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 2)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, length - reset_at - 3)
    dut.close.value = 1
    await ClockCycles(dut.clk, 2)
    dut.play.value = 0
    dut.load.value = 0
    dut.close.value = 0
    await ClockCycles(dut.clk, 2)
    return parse()


def check(got, exp, log):
    if len(got) != len(exp):
        for m in range(min(len(got), len(exp))):
            if got[m] != exp[m]:
                log(f"first difference at {m}: got {got[m][:6]} expected {exp[m][:6]}")
                break
    assert len(got) == len(exp), f"{len(got)} items, expected {len(exp)}"
    for m, (a, b) in enumerate(zip(got, exp)):
        assert a == b, f"item {m}: got {a} expected {b}"
    log(f"{len(exp)} combined subcarriers bit-exact")


@cocotb.test()
async def random_symbols(dut):
    """Random weights, channels and kinds, dense and paced input, bit-exact."""
    num_ant = int(dut.NUM_ANT.value)
    rng = np.random.default_rng(5)
    ant_en = (1 << num_ant) - 1
    await start(dut, ant_en)
    symbols = [make_symbol(rng, num_ant, j % 5, j) for j in range(12)]
    check(await run(dut, symbols, ant_en, rng, dense=True), expected(symbols, ant_en),
          dut._log.info)
    symbols = [make_symbol(rng, num_ant, 1 + j % 4, 20 + j, exp_spread=40) for j in range(6)]
    check(await run(dut, symbols, ant_en, rng, dense=False), expected(symbols, ant_en),
          dut._log.info)


@cocotb.test()
async def symbols_back_to_back(dut):
    """Symbols with no gap, preambles between data symbols and exponents that
    differ from symbol to symbol: every item keeps its own symbol's scale and
    descriptor while the next symbol enters."""
    num_ant = int(dut.NUM_ANT.value)
    rng = np.random.default_rng(10)
    ant_en = (1 << num_ant) - 1
    await start(dut, ant_en)
    order = [1, 0, 1, 2, 0, 3, 4, 0, 0, 5]
    symbols = [make_symbol(rng, num_ant, j, 40 + i, exp_spread=40)
               for i, j in enumerate(order)]
    for dense in (True, False):
        check(await run(dut, symbols, ant_en, rng, dense=dense, gap=0),
              expected(symbols, ant_en), dut._log.info)


@cocotb.test()
async def disabled_antennas(dut):
    """in_ant_en removes an antenna whatever weight it carries."""
    num_ant = int(dut.NUM_ANT.value)
    rng = np.random.default_rng(6)
    for ant_en in ((0b0110, 0b1000) if num_ant == 4 else (0b01, 0b10)):
        await start(dut, ant_en)
        symbols = [make_symbol(rng, num_ant, 1 + j % 3, j) for j in range(5)]
        check(await run(dut, symbols, ant_en, rng), expected(symbols, ant_en), dut._log.info)


@cocotb.test()
async def saturation(dut):
    """Full-scale inputs with large weights saturate y and G as the model does."""
    num_ant = int(dut.NUM_ANT.value)
    rng = np.random.default_rng(7)
    ant_en = (1 << num_ant) - 1
    await start(dut, ant_en)
    symbols = [make_symbol(rng, num_ant, 1 + j % 3, j, level=14, big=True) for j in range(4)]
    exp = expected(symbols, ant_en)
    assert any(abs(e[3]) == 131072 or e[3] == 131071 for e in exp), "no saturation exercised"
    check(await run(dut, symbols, ant_en, rng), exp, dut._log.info)


@cocotb.test()
async def reset_mid_symbol(dut):
    """A reset inside a symbol drops it; the next symbol combines normally."""
    num_ant = int(dut.NUM_ANT.value)
    rng = np.random.default_rng(8)
    ant_en = (1 << num_ant) - 1
    await start(dut, ant_en)
    symbols = [make_symbol(rng, num_ant, 1 + j, j) for j in range(3)]
    per_sym = 20 + 64 * num_ant
    got = await run(dut, symbols, ant_en, rng, dense=False, reset_at=20 + 64 * 2)
    exp = expected(symbols[1:], ant_en)
    got = [g for g in got if (g[6] & 0xFFFF) >= 1]
    assert per_sym > 0
    check(got, exp, dut._log.info)


@cocotb.test()
async def symbol_at_reset_release(dut):
    """A data symbol whose first item is taken on the first clock after a
    reset combines exactly. The reset cuts the previous symbol after a data
    subcarrier, and no item may follow the reset but the new symbol's."""
    num_ant = int(dut.NUM_ANT.value)
    rng = np.random.default_rng(9)
    ant_en = (1 << num_ant) - 1
    await start(dut, ant_en)
    n, cut = 64, 24
    symbols = [make_symbol(rng, num_ant, 1, 0, n=n), make_symbol(rng, num_ant, 2, 1, n=n)]
    assert symbols[0]["kind"][cut - 1] == KIND_DATA
    length = write_files(symbols, num_ant, rng, dense=False)

    # first symbol stops after its subcarrier cut - 1, four words per subcarrier
    first_end = 20 + 4 * cut
    second_sos = 20 + 4 * n + 40
    with open("mrc_stim.hex") as f:
        words = f.read().split()
    words[first_end:20 + 4 * n] = ["0" * 24] * (20 + 4 * n - first_end)
    with open("mrc_stim.hex", "w") as f:
        f.write("\n".join(words) + "\n")

    dut.load.value = 1
    await ClockCycles(dut.clk, 1)
    await FallingEdge(dut.clk)
    dut.play.value = 1

    # The harness presents word j to the unit at the clock after cycle reads
    # j + 1, so the reset ends just before the clock that takes second_sos.
    while int(dut.cycle.value) != second_sos - 8:
        await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    while int(dut.cycle.value) != second_sos + 1:
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, length - second_sos)

    dut.close.value = 1
    await ClockCycles(dut.clk, 2)
    dut.play.value = 0
    dut.load.value = 0
    dut.close.value = 0
    await ClockCycles(dut.clk, 2)
    # the cut symbol (seq 0) leaves its first subcarriers before the reset
    got = [g for g in parse() if (g[6] & 0xFFFF) >= 1]
    check(got, expected(symbols[1:], ant_en), dut._log.info)
