# =============================================================================
# test_chest.py : channel estimator and combiner tests
# =============================================================================

import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from chest_bench import (combine_model, compare, evm_report, parse_output, run_model,
                         write_stim)
from chest_stim import Stream
from vzmodel import chest
from vzmodel import tx

CLOCK = []

# Worst estimate error on a noiseless 3-sample echo 6 to 10 dB down at N 256
STENCIL_LIMIT_DB = -40.0

# Seed criteria of Seed Calibration, rad per symbol, and the noiseless seed tolerance
E_FLOOR = 0.016
E_PHASE = 0.004
SEED_TOLERANCE = 0.05


def params(dut):
    return int(dut.NUM_ANT.value), int(dut.LOG2_NMAX.value)


async def start(dut, ant_en=None, tf_shift=1, floor=16):
    num_ant, _ = params(dut)
    # one clock per test: tasks end with the test that started them
    if not CLOCK or CLOCK[-1].done():
        CLOCK.append(cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start()))
    dut.play.value = 0
    dut.load.value = 0
    dut.close.value = 0
    dut.in_ant_en.value = (1 << num_ant) - 1 if ant_en is None else ant_en
    dut.reg_ce_tf_shift.value = tf_shift
    dut.reg_ce_noise_floor.value = floor
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 5)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, 2)


async def play(dut, symbols, reset_at=None, gap_frames=None):
    """Play the symbols, optionally pulsing reset at a cycle; returns outputs."""
    num_ant, _ = params(dut)
    starts, length = write_stim(symbols, num_ant, gap_frames=gap_frames)
    dut.load.value = 1
    await ClockCycles(dut.clk, 1)
    await FallingEdge(dut.clk)
    dut.play.value = 1
    if reset_at is not None:
        await ClockCycles(dut.clk, reset_at)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await ClockCycles(dut.clk, length - reset_at - 4)
    else:
        await ClockCycles(dut.clk, length)
    dut.close.value = 1
    await ClockCycles(dut.clk, 2)
    dut.play.value = 0
    dut.load.value = 0
    dut.close.value = 0
    await ClockCycles(dut.clk, 2)
    return starts, parse_output()


async def run_exact(dut, symbols, ant_en=None, tf_shift=1, floor=16, label="",
                    gap_frames=None):
    """Play, check bit-exact against the model, return model outputs and RTL log."""
    num_ant, log2_nmax = params(dut)
    ant_en = (1 << num_ant) - 1 if ant_en is None else ant_en
    await start(dut, ant_en, tf_shift, floor)
    _, (seen, snr, comb) = await play(dut, symbols, gap_frames=gap_frames)
    outs, _ = run_model(symbols, num_ant, log2_nmax, ant_en, tf_shift, floor)
    errors = compare(symbols, outs, seen, snr, num_ant, dut._log.info)
    assert not errors, f"{label}: {len(errors)} mismatches, first: {errors[0]}"
    check_combiner(symbols, outs, comb, ant_en, dut._log.info)
    return outs, comb


def check_combiner(symbols, outs, comb, ant_en, log):
    """Combiner output of the chain against the combiner model."""
    expected = combine_model(symbols, outs, ant_en)
    rows = []
    for sym, o, idx, yi, yq, g in expected:
        k = sym["kk"][idx]
        for m in range(len(idx)):
            rows.append((int(m == 0), int(m == len(idx) - 1), int(k[m]), int(yi[m]),
                         int(yq[m]), int(g[m])))
    got = []
    for flags, sc, yi, yq, g, _desc in comb:
        k = sc - 0x2000 if sc & 0x1000 else sc
        yi = yi - 0x40000 if yi & 0x20000 else yi
        yq = yq - 0x40000 if yq & 0x20000 else yq
        got.append(((flags >> 1) & 1, flags & 1, k, yi, yq, g))
    assert len(got) == len(rows), f"combiner items {len(got)} != {len(rows)}"
    for m, (a, b) in enumerate(zip(got, rows)):
        assert a == b, f"combiner item {m}: got {a} expected {b}"
    log(f"combiner: {len(rows)} items bit-exact")


@cocotb.test()
async def preamble_every_d(dut):
    """Preamble initialization and pilot updates at D = 6, 12, 24, bit-exact."""
    num_ant, _ = params(dut)
    for d in (6, 12, 24):
        st = Stream(num_ant=num_ant, n=256, d=d, bits=4, k=4, snr_db=30, seed=d,
                    spread=6)
        st.frame_symbols()
        await run_exact(dut, st.symbols, label=f"D={d}")


def tx_data_mask(sym):
    return np.asarray(sym["data_mask"])


@cocotb.test()
async def window_moves(dut):
    """Moves of +-1 between pilot updates, a multi-sample move and one at lock."""
    num_ant, _ = params(dut)
    st = Stream(num_ant=num_ant, n=1024, d=12, bits=8, k=10, snr_db=40, seed=21)
    st.frame_symbols(moves={0: 17})
    st.frame_symbols(moves={2: 1, 3: -1, 4: 1, 6: 3, 7: -2, 9: -1})
    st.symbols[0]["desc"]["move"] = 17
    outs, _ = await run_exact(dut, st.symbols, label="moves")
    rows = evm_report(combine_model(st.symbols, outs, (1 << num_ant) - 1), 1024,
                      dut._log.info, "moves")
    second = [r for r in rows[10:]]
    worst = max(e for _, _, e in second)
    best = min(e for _, _, e in second)
    assert worst < -28.0, f"band-edge EVM {worst:.1f} dB after a window move"
    assert worst - best < 4.0, f"EVM spread {worst - best:.1f} dB across moves"


@cocotb.test()
async def common_phase_drift(dut):
    """Residual carrier offset seen as a common phase drift of 0.03 rad per symbol."""
    num_ant, _ = params(dut)
    st = Stream(num_ant=num_ant, n=512, d=12, bits=6, k=16, snr_db=40, seed=31,
                spread=12)
    st.frame_symbols(cpe=0.03)
    st.frame_symbols(cpe=0.03)
    outs, _ = await run_exact(dut, st.symbols, label="cpe")
    rows = evm_report(combine_model(st.symbols, outs, (1 << num_ant) - 1), 512,
                      dut._log.info, "cpe")
    tail = rows[16:]
    assert max(a for _, a, _ in tail) < -28.0, "EVM under common phase drift"


@cocotb.test()
async def clock_drift_second_order(dut):
    """5 ppm sampling drift at the largest N: second-order trackers close the error."""
    num_ant, log2_nmax = params(dut)
    n = 1 << log2_nmax
    drift = 5e-6 * (n + n // 4)
    st = Stream(num_ant=num_ant, n=n, d=12, bits=10, k=16, snr_db=45, seed=41)
    st.frame_symbols(drift=drift)
    st.frame_symbols(drift=drift)
    outs, _ = await run_exact(dut, st.symbols, label="drift")
    rows = evm_report(combine_model(st.symbols, outs, (1 << num_ant) - 1), n,
                      dut._log.info, f"drift {drift:.4f} sample/symbol")
    frame2 = rows[16:]
    worst = max(e for _, _, e in frame2)
    dut._log.info(f"second frame worst band-edge EVM {worst:.1f} dB")
    assert worst < -35.0, f"band-edge EVM {worst:.1f} dB under clock drift"

    # the same run through a first-order model shows what the rate term removes
    from vzmodel import chest as chest_model
    saved = chest_model.TRACK_KI
    chest_model.TRACK_KI = 40
    try:
        outs1, _ = run_model(st.symbols, num_ant, log2_nmax, (1 << num_ant) - 1, 1, 16)
    finally:
        chest_model.TRACK_KI = saved
    rows1 = evm_report(combine_model(st.symbols, outs1, (1 << num_ant) - 1), n,
                       dut._log.info, "first-order model")
    worst1 = max(e for _, _, e in rows1[16:])
    assert worst1 > worst + 6.0, "first-order tracking should be clearly worse"


@cocotb.test()
async def block_exponent_changes(dut):
    """Block-exponent steps between symbols leave the combined gain scale unchanged."""
    num_ant, _ = params(dut)
    st = Stream(num_ant=num_ant, n=1024, d=24, bits=4, k=10, snr_db=25, seed=51)
    st.frame_symbols(bexp_bump={3: 1, 4: 2, 6: -1, 7: 1, 8: 3}, abort={9: 1})
    outs, _ = await run_exact(dut, st.symbols, label="bexp")
    comb = combine_model(st.symbols, outs, (1 << num_ant) - 1)
    scale = []
    for sym, o, idx, yi, yq, g in comb:
        sinr = np.mean(g) * 2.0 ** (-o["g_exp"])
        scale.append((sym["desc"]["sym"], sym["desc"]["bexp"], 10 * np.log10(sinr)))
    dut._log.info("bexp, mean SINR dB: " + " ".join(f"{j}:{b}:{s:.2f}" for j, b, s in scale))
    ref = np.median([s for _, _, s in scale[2:]])
    for j, b, s in scale[2:]:
        assert abs(s - ref) < 1.0, f"symbol {j}: combined gain {s:.2f} dB vs {ref:.2f} dB"


@cocotb.test()
async def dc_slope_pure_delay(dut):
    """Pure delay plus window backoff at 1024-QAM: no extra error next to subcarrier 0."""
    num_ant, _ = params(dut)
    n = 1024
    rows = []
    for d, delay, backoff in ((12, 3, 8), (24, 0, 8), (6, 5, 16)):
        st = Stream(num_ant=num_ant, n=n, d=d, bits=10, k=12, snr_db=45, seed=100 + d,
                    backoff=backoff)
        rng = np.random.default_rng(200 + d)
        st.delays = np.array([delay])
        st.gains = np.exp(2j * np.pi * rng.random((num_ant, 1)))
        st.frame_symbols(moves={6: 1, 9: -1})
        st.frame_symbols()
        outs, _ = await run_exact(dut, st.symbols, label=f"dc D={d}")
        errs = []
        for sym, o in zip(st.symbols, outs):
            if sym["desc"]["sym"] < 4:
                continue
            mask = sym["data_mask"]
            h = o["h"][:, :, 0] + 1j * o["h"][:, :, 1]
            ht = sym["h_true"].T
            e = np.full(n, np.nan)
            e[mask] = np.mean(np.abs(h[mask] - ht[mask]) ** 2 / np.abs(ht[mask]) ** 2, axis=1)
            errs.append(e)
        err = np.nanmean(np.array(errs), axis=0)
        k = np.arange(-n // 2, n // 2)
        gsp = d // 3
        live = ~np.isnan(err)
        near = 10 * np.log10(err[live & (np.abs(k) < gsp)].max())
        far = 10 * np.log10(err[live & (np.abs(k) >= gsp)].max())
        dut._log.info(f"D={d} delay {delay} backoff {backoff}: worst relative estimate "
                      f"error {near:.1f} dB next to subcarrier 0, {far:.1f} dB elsewhere")
        rows.append((d, near, far))
    for d, near, far in rows:
        assert near <= far + 1.0, \
            f"D={d}: error next to subcarrier 0 {near:.1f} dB above the band's {far:.1f} dB"


def interpolation_errors(sym, out, n, d):
    """Error of every interpolated estimate against the exact channel, and its bound.

    The bound is that of the interpolation arithmetic, applied to the grid
    values the estimate was formed from: the weighted error of the four grid
    values, the table phases, weights and roundings, and the exact-phase
    interpolation of the true channel under the symbol's slope R.
    """
    gsp = d // 3
    log2g = gsp.bit_length() - 1
    ku = 13 * n // 32
    k = np.arange(-n // 2, n // 2)
    sel = np.nonzero(out["kind"] != chest.KIND_GUARD)[0]
    kv = k[sel]
    f = kv & (gsp - 1)
    left = kv - f
    rel = np.array(chest.STENCILS)[chest.stencil_kind(left >> log2g, ku >> log2g)]
    nodes = left[:, None] + rel * gsp
    # exact Lagrange weights; taps beyond the band edge have weight 0
    weight = np.ones(nodes.shape)
    for i in range(4):
        for j in range(4):
            if i != j:
                weight[:, i] *= (kv - nodes[:, j]) / (nodes[:, i] - nodes[:, j])
    inside = np.abs(nodes) <= ku
    nodes = np.where(inside, nodes, 0)
    grid = out["grid_i"] + 1j * out["grid_q"]
    ht = sym["h_true"].T
    slope = ((out["r_itp"] + 2 ** 31) % 2 ** 32 - 2 ** 31) * 2 * np.pi / 2 ** 32
    turn = np.exp(1j * (kv[:, None] - nodes) * slope)[:, :, None]
    h_nodes = ht[nodes + n // 2]
    v_nodes = grid[(nodes + ku) // gsp]
    w = weight[:, :, None]
    ideal = np.sum(w * h_nodes * turn, axis=1)
    grid_err = np.sum(np.abs(w) * np.abs(v_nodes - h_nodes), axis=1)
    arith = np.sum(np.abs(w) * (np.pi / 1024 + 2.0 ** -16) * np.abs(v_nodes), axis=1)
    mag = np.abs(v_nodes).max(axis=1)
    h_exact = ht[kv + n // 2]
    bound = grid_err + arith + 2.0 ** -14 * mag + 2.0 + np.abs(ideal - h_exact)
    h = out["h"][sel, :, 0] + 1j * out["h"][sel, :, 1]
    err = np.abs(h - h_exact)
    return err, bound, np.abs(h_exact), grid_err


@cocotb.test()
async def pure_delay_interpolation(dut):
    """Noiseless pure delay, window m samples early: every estimate within its bound."""
    num_ant, log2_nmax = params(dut)
    nmax = 1 << log2_nmax
    m_max = 32 if nmax == 4096 else 16
    cases = ((256, 0, 8), (nmax, 0, m_max), (nmax, 1, m_max))
    for n, delay, backoff in cases:
        st = Stream(num_ant=num_ant, n=n, d=24, bits=10, k=4, snr_db=300, seed=300 + n,
                    backoff=backoff)
        rng = np.random.default_rng(400 + n + delay)
        st.delays = np.array([delay])
        st.gains = np.exp(2j * np.pi * rng.random((num_ant, 1)))
        st.frame_symbols()
        outs, _ = await run_exact(dut, st.symbols, label=f"delay N={n} m={delay + backoff}")
        worst_rel = worst_ratio = worst_grid = 0.0
        for sym, out in zip(st.symbols[1:], outs[1:]):
            err, bound, mag, grid_err = interpolation_errors(sym, out, n, 24)
            worst_ratio = max(worst_ratio, float((err / bound).max()))
            worst_rel = max(worst_rel, float((err / mag).max()))
            worst_grid = max(worst_grid, float(grid_err.max()))
            bad = np.argwhere(err > bound)
            assert not len(bad), (f"N={n} m={delay + backoff} symbol {sym['desc']['sym']}: "
                                  f"{len(bad)} estimates outside the bound, first error "
                                  f"{err[tuple(bad[0])]:.2f} LSB, bound "
                                  f"{bound[tuple(bad[0])]:.2f} LSB")
        dut._log.info(f"N={n} m={delay + backoff}: worst estimate error "
                      f"{20 * np.log10(worst_rel):.1f} dB of |H|, {worst_ratio:.2f} of its "
                      f"bound, grid values off by up to {worst_grid:.2f} LSB")


@cocotb.test()
async def cubic_stencils_every_g(dut):
    """Two-path channel at every G: estimates within their bound next to 0 and at the edges."""
    num_ant, _ = params(dut)
    n = 256
    ku = 13 * n // 32
    k = np.arange(-n // 2, n // 2)
    rows = []
    for d in (6, 12, 24):
        gsp = d // 3
        st = Stream(num_ant=num_ant, n=n, d=d, bits=10, k=4, snr_db=300, seed=500 + d,
                    backoff=32)
        rng = np.random.default_rng(600 + d)
        main = rng.uniform(0.7, 1.0, (num_ant, 1))
        echo = main * rng.uniform(0.3, 0.5, (num_ant, 1))
        st.delays = np.array([0, 3])
        st.gains = np.hstack([main, echo]) * np.exp(2j * np.pi * rng.random((num_ant, 2)))
        st.frame_symbols()
        outs, _ = await run_exact(dut, st.symbols, label=f"stencils D={d}")
        worst = {"zero": 0.0, "edge": 0.0, "inner": 0.0}
        for sym, out in zip(st.symbols[1:], outs[1:]):
            err, bound, mag, _ = interpolation_errors(sym, out, n, d)
            bad = np.argwhere(err > bound)
            assert not len(bad), (f"D={d} symbol {sym['desc']['sym']}: {len(bad)} estimates "
                                  f"outside the bound, first error {err[tuple(bad[0])]:.2f} "
                                  f"LSB, bound {bound[tuple(bad[0])]:.2f} LSB")
            kv = k[out["kind"] != chest.KIND_GUARD]
            rel = (err / mag).max(axis=1)
            region = {"zero": np.abs(kv) < 2 * gsp, "edge": np.abs(kv) > ku - gsp}
            region["inner"] = ~region["zero"] & ~region["edge"]
            for name, pick in region.items():
                worst[name] = max(worst[name], float(rel[pick].max()))
        dut._log.info(f"D={d}: worst estimate error next to subcarrier 0 "
                      f"{20 * np.log10(worst['zero']):.1f} dB of |H|, at the band edges "
                      f"{20 * np.log10(worst['edge']):.1f} dB, elsewhere "
                      f"{20 * np.log10(worst['inner']):.1f} dB")
        rows.append((d, worst))
    for d, worst in rows:
        for name, value in worst.items():
            assert 20 * np.log10(value) <= STENCIL_LIMIT_DB, \
                f"D={d}: estimate error {name} {20 * np.log10(value):.1f} dB of |H|"


@cocotb.test()
async def snr_accuracy(dut):
    """Reported SNR against the true per-antenna SNR at 10, 20 and 30 dB."""
    num_ant, log2_nmax = params(dut)
    for snr_db, tf in ((10, 1), (20, 0), (30, 3)):
        st = Stream(num_ant=num_ant, n=1024, d=12, bits=4, k=8, snr_db=snr_db,
                    seed=60 + snr_db)
        st.frame_symbols()
        outs, _ = await run_exact(dut, st.symbols, tf_shift=tf, label=f"snr {snr_db}")
        sym1 = st.symbols[1]
        h = sym1["h_true"][:, sym1["used"]]
        true = 10 * np.log10(np.mean(np.abs(h) ** 2) / sym1["sigma"] ** 2)
        rep = [o["snr"] / 256.0 for o in outs]
        dut._log.info(f"SNR {snr_db} dB (true {true:.2f}): preamble {rep[0]:.2f}, "
                      f"data " + " ".join(f"{v:.2f}" for v in rep[1:]))
        assert abs(rep[0] - true) < 1.0, "preamble SNR outside 1 dB"
        assert abs(np.mean(rep[1:]) - true) < 1.0, "mean data SNR outside 1 dB"
        assert max(abs(v - true) for v in rep[1:]) < 2.0, "a data SNR outside 2 dB"


@cocotb.test()
async def disabled_antennas(dut):
    """Disabled antennas get weight zero and leave the combined result clean."""
    num_ant, _ = params(dut)
    ant_en = 0b0101 if num_ant == 4 else 0b01
    st = Stream(num_ant=num_ant, n=512, d=6, bits=6, k=6, snr_db=35, seed=71,
                ant_en=ant_en, spread=12)
    st.frame_symbols()
    outs, comb = await run_exact(dut, st.symbols, ant_en=ant_en, label="ant_en")
    for o in outs[1:]:
        for a in range(num_ant):
            if not (ant_en >> a) & 1:
                assert o["w_man"][a] == 0, "disabled antenna with a weight"
    rows = evm_report(combine_model(st.symbols, outs, ant_en), 512, dut._log.info,
                      "enabled subset")
    live = [a for a in range(num_ant) if (ant_en >> a) & 1]
    for (j, evm, _), sym in zip(rows, st.symbols[1:]):
        mask = tx_data_mask(sym)
        r = sym["r"][mask][:, live, 0] + 1j * sym["r"][mask][:, live, 1]
        h = sym["h_true"][live][:, mask].T
        z = np.sum(np.conj(h) * r, axis=1) / np.sum(np.abs(h) ** 2, axis=1)
        ideal = 10 * np.log10(np.mean(np.abs(z - sym["x"][mask]) ** 2))
        dut._log.info(f"symbol {j}: EVM {evm:.1f} dB, known-channel EVM {ideal:.1f} dB")
        assert evm < ideal + 3.0, f"symbol {j}: EVM {evm:.1f} dB vs {ideal:.1f} dB"


@cocotb.test()
async def reset_mid_symbol(dut):
    """Reset inside a symbol, released one frame before the next symbol starts."""
    num_ant, log2_nmax = params(dut)
    st = Stream(num_ant=num_ant, n=256, d=12, bits=4, k=6, snr_db=30, seed=81, spread=6)
    st.frame_symbols()
    st.frame_symbols()
    symbols = st.symbols
    await start(dut)
    starts, length = write_stim(symbols, num_ant)
    cut = 3
    reset_at = (starts[cut - 1] + starts[cut]) // 2
    release = starts[cut] - reset_at - 4
    dut.load.value = 1
    await ClockCycles(dut.clk, 1)
    await FallingEdge(dut.clk)
    dut.play.value = 1
    await ClockCycles(dut.clk, reset_at)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, release)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await ClockCycles(dut.clk, length - reset_at - release - 4)
    dut.close.value = 1
    await ClockCycles(dut.clk, 2)
    dut.play.value = 0
    seen, snr, _ = parse_output()
    tail = symbols[cut:]
    first_seq = tail[0]["desc"]["seq"]
    seen = [s for s in seen if (s["desc"] & 0xFFFF) >= first_seq]
    snr = [r for r in snr if r[0] >= first_seq]
    outs, _ = run_model(tail, num_ant, log2_nmax, (1 << num_ant) - 1, 1, 16)
    errors = compare(tail, outs, seen, snr, num_ant, dut._log.info)
    assert not errors, f"after reset: {errors[0]}"
    assert outs[0]["snr"] == -32768 and not np.any(outs[0]["h"]), \
        "symbol before any preamble must carry no estimate"


@cocotb.test()
async def config_change(dut):
    """N and D change at preambles; a data symbol of another size gets no estimate."""
    num_ant, _ = params(dut)
    st = Stream(num_ant=num_ant, n=512, d=12, bits=4, k=5, snr_db=35, seed=91, spread=8)
    st.frame_symbols(drift=0.01)
    st.cfg = st.cfg.with_changes(n=256, l=64, d=24)
    st.frame_symbols(drift=0.01)
    st.cfg = st.cfg.with_changes(n=512, l=128, d=6)
    st.frame_symbols(drift=0.01)
    symbols = list(st.symbols)
    seq = symbols[-1]["desc"]["seq"]
    for src in (symbols[8], symbols[-1]):
        extra = dict(src)
        extra["desc"] = dict(src["desc"], seq=seq + 1, move=0)
        seq += 1
        symbols.append(extra)
    outs, _ = await run_exact(dut, symbols, label="config")
    assert outs[-2]["snr"] == -32768 and not np.any(outs[-2]["h"]), \
        "a data symbol of another N must carry no estimate"
    assert np.any(outs[-1]["h"]), "the estimate must survive a foreign symbol"


@cocotb.test()
async def d_change_least_gap(dut):
    """D 24 to D 6 and D 12 at the least symbol gap, bit-exact."""
    # Four frames of silence leave 17 cycles from fft_eos to the next
    # fft_sos. The symbol after a D 24 symbol then starts while the held
    # items still drain and runs ahead of its own threshold for its whole
    # length on four antennas.
    num_ant, _ = params(dut)
    st = Stream(num_ant=num_ant, n=256, d=24, bits=4, k=2, snr_db=35, seed=95, spread=8)
    st.frame_symbols()
    st.cfg = st.cfg.with_changes(d=6)
    st.frame_symbols()
    st.cfg = st.cfg.with_changes(d=24)
    st.frame_symbols()
    st.cfg = st.cfg.with_changes(d=12)
    st.frame_symbols()
    await run_exact(dut, st.symbols, label="least gap", gap_frames=4)


def qam_decisions(symbol, items, num_ant, bits):
    """Per-data-subcarrier MRC of the unit's own H with the FFT input, sliced.

    Returns the count of wrong decisions and the worst per-axis error over the
    half-distance between levels.
    """
    n = symbol["r"].shape[0]
    arr = np.array(items, dtype=np.int64)
    hi = np.array([v - 0x10000 if v & 0x8000 else v for v in arr[:, 6]]).reshape(n, num_ant)
    hq = np.array([v - 0x10000 if v & 0x8000 else v for v in arr[:, 7]]).reshape(n, num_ant)
    h = hi + 1j * hq
    r = symbol["r"][:, :, 0] + 1j * symbol["r"][:, :, 1]
    mask = symbol["data_mask"]
    z = np.sum(np.conj(h[mask]) * r[mask], axis=1) / np.sum(np.abs(h[mask]) ** 2, axis=1)
    levels = tx.pam_levels(bits)
    half = (levels[1] - levels[0]) / 2.0

    def slice_axis(v):
        return levels[np.argmin(np.abs(v[:, None] - levels[None, :]), axis=1)]

    dec = slice_axis(z.real) + 1j * slice_axis(z.imag)
    x = symbol["x"][mask]
    wrong = int(np.count_nonzero(dec != x))
    worst = float(max(np.abs(z.real - x.real).max(), np.abs(z.imag - x.imag).max()) / half)
    return wrong, worst


@cocotb.test()
async def drift_seed_from_lock(dut):
    """5 ppm drift: one tracking-only symbol seeds the slope rate, 1024-QAM right from the first data symbol."""
    num_ant, log2_nmax = params(dut)
    sizes = [256] + ([4096] if log2_nmax >= 12 else [])
    for n in sizes:
        drift = 5e-6 * (n + n // 4)
        st = Stream(num_ant=num_ant, n=n, d=6, bits=10, k=2, snr_db=300, seed=300 + n)
        st.delays = np.array([0, 3])
        rng = np.random.default_rng(400 + n)
        phases = np.exp(2j * np.pi * rng.random((num_ant, 2)))
        st.gains = phases * np.array([0.85, 0.5])[None, :]
        st.frame_symbols(first=2, train=True, drift=drift, drift_preamble=True)
        st.frame_symbols(drift=drift, drift_preamble=True)
        st.frame_symbols(drift=drift, drift_preamble=True)
        symbols = st.symbols
        await start(dut)
        _, (seen, snr, comb) = await play(dut, symbols)
        outs, _ = run_model(symbols, num_ant, log2_nmax, (1 << num_ant) - 1, 1, 16)
        errors = compare(symbols, outs, seen, snr, num_ant, dut._log.info)
        assert not errors, f"N {n}: {len(errors)} mismatches, first: {errors[0]}"
        check_combiner(symbols, outs, comb, (1 << num_ant) - 1, dut._log.info)
        seed = outs[1].get("seed_rate")
        ideal = drift / n * 2.0 ** 32
        dut._log.info(f"N {n}: drift {drift:.4f} sample per symbol, seeded rate {seed} "
                      f"against {ideal:.0f}")
        assert seed is not None, f"N {n}: the preamble after the tracking-only symbol seeded nothing"

        # seen holds the preamble and data symbols, the tracking-only one left nothing
        rows = []
        for sym, got in zip(symbols[1:], seen):
            if sym["desc"]["sym"] == 0:
                continue
            wrong, worst = qam_decisions(sym, got["items"], num_ant, 10)
            rows.append((sym["desc"]["frame"], sym["desc"]["sym"], wrong, worst))
        dut._log.info(f"N {n}: (frame, symbol, wrong decisions, worst error / half-distance) "
                      + " ".join(f"{f}.{j}:{w}:{e:.3f}" for f, j, w, e in rows))
        for f, j, wrong, worst in rows:
            assert wrong == 0, f"N {n}: frame {f} symbol {j}: {wrong} wrong 1024-QAM decisions"

        # the same stream without the tracking-only symbol starts from a zero rate
        outs0, _ = run_model(symbols[1:], num_ant, log2_nmax, (1 << num_ant) - 1, 1, 16)
        first = symbols[2]
        wrong0 = qam_decisions(first, [[0] * 6 + [int(v) & 0xFFFF for v in pair]
                                       for pair in zip(outs0[1]["h"][:, :, 0].reshape(-1),
                                                       outs0[1]["h"][:, :, 1].reshape(-1))],
                               num_ant, 10)
        dut._log.info(f"N {n}: without the tracking-only symbol the first data symbol has "
                      f"{wrong0[0]} wrong decisions (worst {wrong0[1]:.3f})")


@cocotb.test()
async def drift_seed_variants(dut):
    """Seed through a move and an aborted tracking-only symbol, and at stagger phase 0, each
    taken; the first at 5 dB dropped."""
    num_ant, log2_nmax = params(dut)
    ant_en = (1 << num_ant) - 1
    n = 1024
    drift = 5e-6 * (n + n // 4)
    ideal = drift / n * 2.0 ** 32
    # K 4: symbol 3 kept, symbol 4 aborted with a window move, so the seed spans two symbols;
    # K 1: symbol 1 of stagger phase 0 with another block exponent
    variants = ((4, 3, dict(abort={4: 1}, moves={4: 1}), 300.0, "taken"),
                (1, 1, dict(bexp_bump={1: 1}), 300.0, "taken"),
                (4, 3, dict(abort={4: 1}, moves={4: 1}), 5.0, "dropped"))
    for k, first, extra, snr_db, outcome in variants:
        label = f"K {k} at {snr_db:.0f} dB"
        st = Stream(num_ant=num_ant, n=n, d=12, bits=10, k=k, snr_db=snr_db, seed=500 + k)
        st.delays = np.array([0, 2])
        rng = np.random.default_rng(600 + k)
        st.gains = np.exp(2j * np.pi * rng.random((num_ant, 2))) * np.array([0.85, 0.5])[None, :]
        st.frame_symbols(first=first, train=True, drift=drift, drift_preamble=True, **extra)
        st.frame_symbols(drift=drift, drift_preamble=True)
        symbols = st.symbols
        outs, _ = await run_exact(dut, symbols, label=label)
        pre = next(m for m, o in enumerate(outs) if not o.get("train"))
        seed = outs[pre].get("seed_rate")
        rate, phase = rates_after(symbols, pre, num_ant, log2_nmax, ant_en)
        dut._log.info(f"{label}: seed {seed} against {ideal:.0f}, {gate_note(outs[pre])}, "
                      f"rates {rate} {phase}")
        assert seed is not None, f"{label}: the preamble measured no seed"
        if outcome == "dropped":
            assert rate == 0 and phase == 0, f"{label}: rates {rate} {phase} seeded"
            continue
        assert abs(seed - ideal) < SEED_TOLERANCE * ideal, f"{label}: seed {seed}"
        assert outs[pre]["seed_kept"] and rate == seed, f"{label}: the seed was dropped"
        wrong = []
        for sym, o in zip(symbols[pre + 1:], outs[pre + 1:]):
            items = [[0] * 6 + [int(a) & 0xFFFF, int(b) & 0xFFFF]
                     for a, b in zip(o["h"][:, :, 0].reshape(-1), o["h"][:, :, 1].reshape(-1))]
            wrong.append(qam_decisions(sym, items, num_ant, 10))
        dut._log.info(f"{label}: (wrong decisions, worst error / half-distance) per data symbol "
                      + " ".join(f"{w}:{e:.3f}" for w, e in wrong))
        assert all(w == 0 for w, _ in wrong), f"{label}: wrong 1024-QAM decisions"


@cocotb.test()
async def rate_restart_after_gap(dut):
    """Rates learned over a frame survive the next preamble; a sequence gap or
    FLAG_LOCK_FIRST before it restarts them from zero, and a record after the break
    seeds them."""
    num_ant, log2_nmax = params(dut)
    ant_en = (1 << num_ant) - 1
    n = 1024
    drift = 50e-6 * (n + n // 4)
    cpe = 0.01
    ideal = drift / n * 2.0 ** 32
    lock = 1 << chest.FLAG_LOCK_FIRST

    def stream(record):
        st = Stream(num_ant=num_ant, n=n, d=12, bits=10, k=8, snr_db=300, seed=1300)
        st.delays = np.array([0, 3])
        rng = np.random.default_rng(1301)
        st.gains = np.exp(2j * np.pi * rng.random((num_ant, 2))) * np.array([0.85, 0.5])[None, :]
        st.frame_symbols(drift=drift, cpe=cpe, drift_preamble=True)
        if record:
            st.frame_symbols(first=8, train=True, drift=drift, cpe=cpe, drift_preamble=True)
        st.frame_symbols(count=3, drift=drift, cpe=cpe, drift_preamble=True)
        return st.symbols

    def shift_from(symbols, index, step):
        for sym in symbols[index:]:
            sym["desc"]["seq"] = (sym["desc"]["seq"] + step) & 0xFFFF
        return symbols

    def flag(symbols, index):
        symbols[index]["desc"]["flags"] |= lock
        return symbols

    base = stream(False)
    pre = 9
    reference, model = run_model(base, num_ant, log2_nmax, ant_en, 1, 16)
    learned = rates_after(base, pre - 1, num_ant, log2_nmax, ant_en)
    assert base[pre]["desc"]["sym"] == 0 and all(learned), f"rates learned {learned}"
    # label, stimulus, preamble index, expected rates after it
    cases = (("no break", base, pre, "kept"),
             ("gap", shift_from(stream(False), pre, 1), pre, "zero"),
             ("lock flag", flag(stream(False), 6), pre, "zero"),
             ("gap, record", flag(shift_from(stream(True), pre, 3), pre), pre + 1, "seeded"))
    for label, symbols, at, outcome in cases:
        outs, _ = await run_exact(dut, symbols, label=label)
        out = outs[at]
        rate, phase = rates_after(symbols, at, num_ant, log2_nmax, ant_en)
        dut._log.info(f"{label}: rates {rate} {phase} after the preamble, {learned} before, "
                      f"seed {out.get('seed_rate')} {out.get('seed_phase')} against {ideal:.0f}")
        if outcome == "kept":
            assert (rate, phase) == learned, f"{label}: rates {rate} {phase}"
            continue
        if outcome == "zero":
            assert "seed_rate" not in out and rate == 0 and phase == 0, \
                f"{label}: rates {rate} {phase}"
            # the break changes nothing before the preamble and everything after it
            for m in range(pre):
                assert np.array_equal(outs[m]["h"], reference[m]["h"]), \
                    f"{label}: symbol {m} before the preamble changed"
            assert not np.array_equal(outs[pre + 1]["h"], reference[pre + 1]["h"]), \
                f"{label}: the restart leaves the first data symbol unchanged"
            continue
        assert out["seed_kept"] and out["seed_phase_kept"], f"{label}: {gate_note(out)}"
        assert rate == out["seed_rate"] and abs(rate - ideal) < SEED_TOLERANCE * ideal, \
            f"{label}: slope rate {rate}"
        error = abs(phase / 2.0 ** 32 * 2 * np.pi - cpe)
        assert phase == out["seed_phase"] and error <= E_PHASE, \
            f"{label}: common-phase rate {phase}, error {error:.4f} rad per symbol"


def rates_after(symbols, pre, num_ant, log2_nmax, ant_en):
    """Slope and common-phase rates of the model after the seeding preamble."""
    _, model = run_model(symbols[:pre + 1], num_ant, log2_nmax, ant_en, 1, 16)
    return chest._wrap(model.r_rate, 32), chest._wrap(model.p_rate, 32)


def band_edge_error(n, rate, ideal):
    """Band-edge rate error of a slope seed in rad per symbol."""
    return abs(rate - ideal) * 2 * np.pi / 2.0 ** 32 * (13 * n // 32)


def first_preamble(outs):
    return next(m for m, o in enumerate(outs) if not o.get("train"))


def gate_note(out):
    """Gate terms of a seeding preamble for the log."""
    return (f"s {out.get('seed_snr')}, pairs {out.get('seed_pairs')}, significance "
            f"{out.get('seed_significance')}, precision {out.get('seed_precision')}, floor "
            f"{out.get('seed_floor')}, plausible {out.get('seed_plausible')}, points "
            f"{out.get('seed_points')}, common-phase significance "
            f"{out.get('seed_phase_significance')}, precision {out.get('seed_phase_precision')}, "
            f"in range {out.get('seed_in_range')}")


def worse_than_none(n, rate, ideal):
    """Seed error beyond the turn that zero rates leave plus E_FLOOR."""
    return band_edge_error(n, rate, ideal) > band_edge_error(n, 0, ideal) + E_FLOOR


@cocotb.test()
async def seed_gate(dut):
    """S/N gate and plausibility bound: 5 dB without drift, -3 dB and noise alone dropped,
    noiseless 10 and 350 ppm taken, 1.2 samples per symbol dropped by the bound."""
    num_ant, log2_nmax = params(dut)
    n, l = 1024, 128
    # label, drift in samples per symbol, SNR, antennas, expected outcome
    cases = (("5 dB", 0.0, 5.0, 1, "dropped"),
             ("10 ppm", 10e-6 * (n + l), 300.0, num_ant, "taken"),
             ("350 ppm", 350e-6 * (n + l), 300.0, num_ant, "taken"),
             ("1.2 sample", 1.2, 300.0, num_ant, "bound"),
             ("-3 dB", 350e-6 * (n + l), -3.0, num_ant, "floor"),
             ("noise", 350e-6 * (n + l), -60.0, num_ant, "floor"))
    for number, (label, drift, snr_db, antennas, outcome) in enumerate(cases):
        ant_en = (1 << antennas) - 1
        st = Stream(num_ant=num_ant, n=n, d=24, bits=4, k=2, snr_db=snr_db, seed=700 + number,
                    ant_en=ant_en)
        st.cfg = st.cfg.with_changes(l=l)
        st.delays = np.array([0, 5])
        st.gains = np.ones((num_ant, 1)) * np.array([0.85, 0.5])[None, :]
        st.frame_symbols(first=2, train=True, drift=drift, drift_preamble=True)
        st.frame_symbols(drift=drift, drift_preamble=True)
        symbols = st.symbols
        outs, _ = await run_exact(dut, symbols, ant_en=ant_en, label=label)
        pre = first_preamble(outs)
        out = outs[pre]
        seed = out.get("seed_rate")
        ideal = drift / n * 2.0 ** 32
        rate, phase = rates_after(symbols, pre, num_ant, log2_nmax, ant_en)
        dut._log.info(f"{label}: seed {seed} against {ideal:.0f}, {gate_note(out)}, rates after "
                      f"the preamble {rate} {phase}")
        assert seed is not None, f"{label}: the preamble measured no seed"
        if outcome == "taken":
            assert rate == seed and abs(seed - ideal) < SEED_TOLERANCE * ideal, \
                f"{label}: rate {rate} after the preamble, ideal {ideal:.0f}"
            continue
        assert rate == 0 and phase == 0, f"{label}: rates {rate} {phase} were seeded"
        if outcome == "bound":
            assert ideal >= chest.rate_bound(10), f"{label}: the case lies within the bound"
            assert out["seed_gate"] and not out["seed_plausible"], \
                f"{label}: the gate, not the bound, dropped the seed"
        elif outcome == "floor":
            assert out["seed_snr"] is None or out["seed_snr"] < chest.S_FLOOR, \
                f"{label}: s {out['seed_snr']} at or above the floor"
        else:
            error = band_edge_error(n, seed, ideal)
            dut._log.info(f"{label}: dropped, the seed would have been off by {error:.4f} rad "
                          f"per symbol at the band edge")


def seed_frames(num_ant, n, l, d, distance, seed, drift=0.0, cpe=0.0, snr_db=300.0, extra=None,
                pre_l=None, ici=False):
    """Lock frame whose last kept tracking-only symbol is `distance` from the preamble.

    The tracking-only symbols after it are aborted, as those of a lock frame
    whose windows were not stored. One frame follows, at L pre_l if given.
    With ici, every symbol carries the interference of the drift within it.
    """
    k = {1: 2, 2: 4, 3: 4, 4: 8}[distance]
    first = k + 1 - distance
    st = Stream(num_ant=num_ant, n=n, d=d, bits=10, k=k, snr_db=snr_db, seed=seed, ici=ici)
    st.cfg = st.cfg.with_changes(l=l)
    st.delays = np.array([0, 3])
    rng = np.random.default_rng(seed + 1)
    st.gains = np.exp(2j * np.pi * rng.random((num_ant, 2))) * np.array([0.85, 0.5])[None, :]
    options = dict(abort={j: 1 for j in range(first + 1, k + 1)})
    options.update(extra or {})
    st.frame_symbols(first=first, train=True, drift=drift, cpe=cpe, drift_preamble=True,
                     **options)
    if pre_l is not None:
        st.cfg = st.cfg.with_changes(l=pre_l)
    st.frame_symbols(count=2, drift=drift, cpe=cpe, drift_preamble=True)
    return st.symbols


@cocotb.test()
async def seed_range_400ppm(dut):
    """Noiseless 400 ppm at N 256: the slope rate is seeded over d 1, 2 and 4 and at the
    longest prefix, the common-phase rate exactly when the slope change lies within E(256).
    With the interference of the drift within the symbol as its only noise, the seed is
    taken on its significance alone and is no worse than zero rates plus E_FLOOR."""
    num_ant, log2_nmax = params(dut)
    ant_en = (1 << num_ant) - 1
    n, cpe = 256, 0.01
    limit = chest.PHASE_SEED_LIMIT[0]
    for l, distance, ici in ((32, 1, False), (32, 2, False), (32, 4, False), (64, 1, False),
                             (32, 1, True)):
        label = f"L {l} d {distance}" + (" with interference" if ici else "")
        drift = 400e-6 * (n + l)
        ideal = drift / n * 2.0 ** 32
        symbols = seed_frames(num_ant, n, l, 6, distance, 1000 + distance + l, drift=drift,
                              cpe=cpe, ici=ici)
        outs, _ = await run_exact(dut, symbols, label=label)
        pre = first_preamble(outs)
        out = outs[pre]
        rate, phase = rates_after(symbols, pre, num_ant, log2_nmax, ant_en)
        change = ideal * distance
        dut._log.info(f"{label}: rates {rate} {phase} against {ideal:.0f} and "
                      f"{cpe / (2 * np.pi) * 2.0 ** 32:.0f}, slope change {change:.0f} "
                      f"(limit {limit}), measured {out.get('seed_e')}, {gate_note(out)}")
        assert out.get("seed_significant") and out.get("seed_kept"), \
            f"{label}: {gate_note(out)}"
        assert rate == out["seed_rate"], f"{label}: slope rate {rate} against the seed"
        if ici:
            assert not out["seed_precise"], f"{label}: the precision rule passes as well"
            error = band_edge_error(n, rate, ideal)
            assert not worse_than_none(n, rate, ideal), \
                f"{label}: seed {rate} off by {error:.4f} rad per symbol at the band edge"
            continue
        assert abs(rate - ideal) < SEED_TOLERANCE * ideal, f"{label}: slope rate {rate}"
        # near the limit the measured change decides
        if abs(change - limit) > SEED_TOLERANCE * limit:
            phase_seeded = change <= limit
        else:
            phase_seeded = abs(out["seed_e"]) <= limit
        if phase_seeded:
            error = abs(phase / 2.0 ** 32 * 2 * np.pi - cpe)
            assert phase != 0 and error <= E_PHASE, \
                f"{label}: common-phase rate {phase}, error {error:.4f} rad per symbol"
        else:
            assert phase == 0, f"{label}: common-phase rate {phase} seeded beyond E(256)"


@cocotb.test()
async def seed_precision_small_drift(dut):
    """5 ppm at N 256 and 40 dB: a seed too small for its significance is taken on its
    precision and is no worse than zero rates plus E_FLOOR."""
    num_ant, log2_nmax = params(dut)
    ant_en = (1 << num_ant) - 1
    n, l = 256, 64
    drift = 5e-6 * (n + l)
    ideal = drift / n * 2.0 ** 32
    symbols = seed_frames(num_ant, n, l, 6, 1, 1050, drift=drift, snr_db=40.0)
    outs, _ = await run_exact(dut, symbols, label="5 ppm")
    pre = first_preamble(outs)
    out = outs[pre]
    rate, phase = rates_after(symbols, pre, num_ant, log2_nmax, ant_en)
    error = band_edge_error(n, rate, ideal)
    dut._log.info(f"5 ppm: seed {out.get('seed_rate')} against {ideal:.0f}, {gate_note(out)}, "
                  f"rates {rate} {phase}, band-edge error {error:.4f} rad per symbol, zero rates "
                  f"leave {band_edge_error(n, 0, ideal):.4f}")
    assert not out.get("seed_significant"), "5 ppm: the seed passes on its significance"
    assert out.get("seed_precise") and rate == out["seed_rate"], f"5 ppm: rate {rate}"
    assert not worse_than_none(n, rate, ideal), \
        f"5 ppm: seed {rate} off by {error:.4f} rad per symbol at the band edge"


# Slope seeds of the offset cases at N 512: case per antenna count, then
# (label, D, L, K, SNR, offset, channel spread). Every taken seed must lie
# within SEED_OFFSET_TOLERANCE of the drift, below the 25 % that the release
# loop gains carry through K 4 and 5 symbols.
SEED_OFFSET_CASES = {
    4: (("4 antennas 20 dB", 24, 64, 5, 20.0, -282e-6, 8),),
    2: (("2 antennas 29 dB", 24, 80, 4, 29.0, 205e-6, 8),
        ("2 antennas 20 dB D 6", 6, 80, 2, 20.0, 206e-6, 16)),
}
SEED_OFFSET_TOLERANCE = 0.2


@cocotb.test()
async def seed_offsets_n512(dut):
    """N 512 with 1 to 3 short paths, 20 to 29 dB and 205 to 282 ppm with the drift's
    interference: the slope seed of every realization is taken within 20 %."""
    num_ant, log2_nmax = params(dut)
    ant_en = (1 << num_ant) - 1
    n = 512
    cases = SEED_OFFSET_CASES[4 if num_ant >= 4 else 2]
    for label, d, l, k, snr_db, offset, spread in cases:
        for seed in (1301, 1302, 1303):
            name = f"{label} seed {seed}"
            drift = offset * (n + l)
            ideal = drift / n * 2.0 ** 32
            rng = np.random.default_rng(seed)
            st = Stream(num_ant=num_ant, n=n, d=d, bits=4, k=k, snr_db=snr_db, seed=seed,
                        taps=int(rng.integers(1, 4)), spread=spread, ici=True)
            st.cfg = st.cfg.with_changes(l=l)
            st.frame_symbols(first=k, train=True, drift=drift, drift_preamble=True)
            st.frame_symbols(count=2, drift=drift, drift_preamble=True)
            symbols = st.symbols
            outs, _ = await run_exact(dut, symbols, label=name)
            pre = first_preamble(outs)
            out = outs[pre]
            rate, phase = rates_after(symbols, pre, num_ant, log2_nmax, ant_en)
            dut._log.info(f"{name}: rates {rate} {phase} against {ideal:.0f}, lag "
                          f"{out.get('seed_lag')}, {gate_note(out)}")
            assert out.get("seed_kept") and rate == out["seed_rate"], \
                f"{name}: slope seed dropped, {gate_note(out)}"
            assert abs(rate - ideal) < SEED_OFFSET_TOLERANCE * abs(ideal), \
                f"{name}: slope rate {rate} against {ideal:.0f}"


@cocotb.test()
async def seed_l_change(dut):
    """L 256 in the record and L 64 at the preamble: neither rate is seeded."""
    num_ant, log2_nmax = params(dut)
    ant_en = (1 << num_ant) - 1
    n = 1024
    symbols = seed_frames(num_ant, n, 256, 12, 1, 1100, drift=50e-6 * (n + 256), cpe=0.01,
                          pre_l=64)
    outs, _ = await run_exact(dut, symbols, label="L change")
    pre = first_preamble(outs)
    assert symbols[pre]["desc"]["l_code"] != symbols[pre - 1]["desc"]["l_code"]
    rate, phase = rates_after(symbols, pre, num_ant, log2_nmax, ant_en)
    dut._log.info(f"L change: rates {rate} {phase} after the preamble")
    assert "seed_rate" not in outs[pre] and rate == 0 and phase == 0, \
        f"L change: rates {rate} {phase} seeded"


@cocotb.test()
async def seed_sequence_gap(dut):
    """A symbol issued without a window after the record voids it, also when the preamble
    carries the target number, and so does a preamble one number late."""
    num_ant, log2_nmax = params(dut)
    ant_en = (1 << num_ant) - 1
    n = 1024
    drift = 50e-6 * (n + n // 4)
    # a moved symbol between record and preamble, then the preamble itself, go missing
    for label, distance, missing in (("between", 2, 1), ("preamble", 1, 1)):
        symbols = seed_frames(num_ant, n, n // 4, 12, distance, 1200 + distance, drift=drift,
                              cpe=0.01, extra=dict(moves={4: 1}) if distance == 2 else None)
        pre = first_preamble([dict(train=bool((s["desc"]["flags"] >> chest.FLAG_TRAIN) & 1))
                              for s in symbols])
        if label == "between":
            del symbols[pre - missing]
            pre -= missing
            assert symbols[pre]["desc"]["seq"] == symbols[pre - 1]["desc"]["seq"] + 2
        else:
            for sym in symbols[pre:]:
                sym["desc"]["seq"] += missing
        outs, _ = await run_exact(dut, symbols, label=label)
        assert not outs[pre].get("train")
        rate, phase = rates_after(symbols, pre, num_ant, log2_nmax, ant_en)
        dut._log.info(f"gap {label}: rates {rate} {phase} after the preamble")
        assert "seed_rate" not in outs[pre] and rate == 0 and phase == 0, \
            f"gap {label}: rates {rate} {phase} seeded"


# -----------------------------------------------------------------------------
# Common-phase rate seed and the 12-bit move field
# -----------------------------------------------------------------------------

CPE_STEP = 0.03  # common phase per symbol, beyond what a 1024-QAM corner point carries


def lock_stream(num_ant, n, k, seed, drift=0.0, cpe=CPE_STEP, first=2, extra=None, bits=10,
                snr_db=300.0, preamble_move=0, ici=False):
    """Lock frame with tracking-only symbols from `first` on, then one frame."""
    st = Stream(num_ant=num_ant, n=n, d=12, bits=bits, k=k, snr_db=snr_db, seed=seed, ici=ici)
    st.delays = np.array([0, 3])
    rng = np.random.default_rng(seed + 1)
    st.gains = np.exp(2j * np.pi * rng.random((num_ant, 2))) * np.array([0.85, 0.5])[None, :]
    st.frame_symbols(first=first, train=True, drift=drift, cpe=cpe, drift_preamble=True,
                     **(extra or {}))
    st.frame_symbols(drift=drift, cpe=cpe, drift_preamble=True, preamble_move=preamble_move)
    return st.symbols


def decisions(symbols, outs, num_ant, bits=10):
    """Wrong decisions of every data symbol from the model's H (the unit's, when bit-exact)."""
    wrong = []
    for sym, o in zip(symbols, outs):
        if sym["desc"]["sym"] == 0 or o.get("train"):
            continue
        items = [[0] * 6 + [int(a) & 0xFFFF, int(b) & 0xFFFF]
                 for a, b in zip(o["h"][:, :, 0].reshape(-1), o["h"][:, :, 1].reshape(-1))]
        wrong.append(qam_decisions(sym, items, num_ant, bits)[0])
    return wrong


@cocotb.test()
async def common_phase_seed_from_lock(dut):
    """0.03 rad of common phase per symbol and 5 ppm: the tracking-only symbol seeds both
    rates, every 1024-QAM decision right from the first data symbol; unseeded it is not."""
    num_ant, log2_nmax = params(dut)
    ant_en = (1 << num_ant) - 1
    sizes = [1024] + ([4096] if log2_nmax >= 12 else [])
    for n in sizes:
        drift = 5e-6 * (n + n // 4)
        symbols = lock_stream(num_ant, n, 2, 800 + n, drift=drift)
        outs, _ = await run_exact(dut, symbols, label=f"N {n}")
        pre = next(m for m, o in enumerate(outs) if not o.get("train"))
        seed = outs[pre].get("seed_phase")
        ideal = CPE_STEP / (2 * np.pi) * 2.0 ** 32
        _, model = run_model(symbols[:pre + 1], num_ant, log2_nmax, ant_en, 1, 16)
        dut._log.info(f"N {n}: common-phase seed {seed} against {ideal:.0f}, "
                      f"slope seed {outs[pre].get('seed_rate')}")
        assert seed is not None and outs[pre]["seed_phase_kept"], f"N {n}: no common-phase seed"
        assert abs(seed - ideal) < 0.02 * ideal, f"N {n}: common-phase seed {seed}"
        assert chest._wrap(model.p_rate, 32) == seed, f"N {n}: rate {model.p_rate} after the seed"
        wrong = decisions(symbols, outs, num_ant)
        dut._log.info(f"N {n}: wrong 1024-QAM decisions per data symbol {wrong}")
        assert not any(wrong), f"N {n}: wrong decisions {wrong}"

        # without the tracking-only symbol the first data symbol starts from a zero rate
        unseeded, _ = run_model(symbols[pre:], num_ant, log2_nmax, ant_en, 1, 16)
        wrong0 = decisions(symbols[pre:], unseeded, num_ant)
        dut._log.info(f"N {n}: unseeded, wrong decisions per data symbol {wrong0}")
        assert wrong0[0] > 0, f"N {n}: the case does not need the seed"


@cocotb.test()
async def common_phase_seed_no_drift(dut):
    """0.03 rad of common phase per symbol without drift, N 1,024, K 2: the common-phase rate
    is seeded on its own gate noiseless and at 30 dB, the slope rate at 30 dB only on its
    precision and then no worse than zero rates plus E_FLOOR, and at 5 dB neither is; each
    run bit-exact."""
    num_ant, log2_nmax = params(dut)
    ant_en = (1 << num_ant) - 1
    n = 1024
    ideal = CPE_STEP / (2 * np.pi) * 2.0 ** 32
    # label, SNR, expected outcome
    cases = (("noiseless", 300.0, "both"), ("30 dB", 30.0, "phase"), ("5 dB", 5.0, "none"))
    for number, (label, snr_db, outcome) in enumerate(cases):
        symbols = lock_stream(num_ant, n, 2, 1400 + number, snr_db=snr_db)
        outs, _ = await run_exact(dut, symbols, label=label)
        pre = first_preamble(outs)
        out = outs[pre]
        rate, phase = rates_after(symbols, pre, num_ant, log2_nmax, ant_en)
        error = abs(phase - ideal) * 2 * np.pi / 2.0 ** 32
        dut._log.info(f"{label}: rates {rate} {phase} against 0 and {ideal:.0f}, common-phase "
                      f"error {error:.4f} rad per symbol, {gate_note(out)}")
        assert "seed_rate" in out, f"{label}: the preamble measured no seed"
        if outcome == "none":
            assert not out["seed_phase_kept"] and rate == 0 and phase == 0, \
                f"{label}: rates {rate} {phase} seeded"
            continue
        assert out["seed_phase_kept"] and phase == out["seed_phase"], \
            f"{label}: common-phase rate {phase}, {gate_note(out)}"
        bound = E_PHASE if outcome == "both" else E_FLOOR
        assert error <= bound, f"{label}: common-phase error {error:.4f} rad per symbol"
        if outcome == "both":
            # no noise on the odd subcarriers saturates s, so the precision rule takes the
            # slope seed, which must then lie near the true zero rate
            assert out["seed_kept"] and out["seed_precise"] and rate == out["seed_rate"], \
                f"{label}: slope rate {rate}, {gate_note(out)}"
            assert not worse_than_none(n, rate, 0.0), f"{label}: slope rate {rate}"
        elif out["seed_kept"]:
            assert out["seed_precise"] and not out["seed_significant"], \
                f"{label}: slope rate {rate}, {gate_note(out)}"
            assert rate == out["seed_rate"] and not worse_than_none(n, rate, 0.0), \
                f"{label}: slope rate {rate}"
        else:
            assert rate == 0, f"{label}: slope rate {rate} after a dropped seed"


@cocotb.test()
async def common_phase_seed_not_taken(dut):
    """No valid record (distance 3) and an aborted tracking-only symbol seed neither rate,
    a slope change beyond E(N) seeds the slope rate alone although the common-phase gate
    passes, and a 5 dB seed without drift seeds neither; each run bit-exact."""
    num_ant, log2_nmax = params(dut)
    ant_en = (1 << num_ant) - 1
    n = 1024
    drift = 300e-6 * (n + n // 4)
    # label, K, first kept symbol, drift, SNR, stream options, expected outcome
    cases = (("distance 3", 4, 2, 0.0, 300.0, dict(abort={3: 1, 4: 1}), "none"),
             ("aborted", 2, 2, 0.0, 300.0, dict(abort={2: 1}), "none"),
             ("300 ppm d 4", 8, 5, drift, 300.0, dict(abort={6: 1, 7: 1, 8: 1}), "slope"),
             ("5 dB", 2, 2, 0.0, 5.0, {}, "dropped"))
    for number, (label, k, first, step, snr_db, extra, outcome) in enumerate(cases):
        symbols = lock_stream(num_ant, n, k, 900 + number, drift=step, extra=extra,
                              first=first, snr_db=snr_db)
        outs, _ = await run_exact(dut, symbols, label=label)
        pre = first_preamble(outs)
        rate, phase = rates_after(symbols, pre, num_ant, log2_nmax, ant_en)
        ideal = step / n * 2.0 ** 32
        dut._log.info(f"{label}: slope seed {outs[pre].get('seed_rate')} against {ideal:.0f}, "
                      f"{gate_note(outs[pre])}, rates after the preamble {rate} {phase}")
        if outcome == "none":
            assert "seed_rate" not in outs[pre], f"{label}: a record was used"
            assert rate == 0 and phase == 0, f"{label}: rates {rate} {phase} seeded"
        elif outcome == "slope":
            turn = 2 * np.pi * (k + 1 - first) * ideal * (13 * n // 32) / 2.0 ** 32
            assert turn > 1.05 * chest.X_MAX, f"{label}: band-edge turn {turn:.2f} rad"
            assert abs(rate - ideal) < SEED_TOLERANCE * ideal, f"{label}: slope rate {rate}"
            assert phase == 0, f"{label}: common-phase rate {phase} seeded"
            # the common-phase gate passes, so the range test alone drops the seed
            assert outs[pre]["seed_phase_gate"] and not outs[pre]["seed_in_range"], \
                f"{label}: {gate_note(outs[pre])}"
        else:
            assert "seed_rate" in outs[pre], f"{label}: the preamble measured no seed"
            assert rate == 0 and phase == 0, f"{label}: rates {rate} {phase} seeded"


@cocotb.test()
async def move_field_beyond_127(dut):
    """Window moves beyond +-127 in data symbols, at the seeding preamble and in the move sum
    of the seed, with the 12-bit descriptor field; bit-exact, decisions right."""
    num_ant, log2_nmax = params(dut)
    n = 1 << log2_nmax
    ant_en = (1 << num_ant) - 1
    # a moved, aborted tracking-only symbol, then a preamble moved by 300
    symbols = lock_stream(num_ant, n, 4, 950, cpe=0.01, first=3, bits=8,
                          extra=dict(abort={4: 1}, moves={4: -700}), preamble_move=300)
    st = Stream(num_ant=num_ant, n=n, d=12, bits=8, k=8, snr_db=300, seed=951)
    st.delays, st.gains = np.array([0, 3]), np.ones((num_ant, 2)) * np.array([0.8, 0.4])
    st.frame_symbols(moves={2: 128, 3: -129, 4: 2047, 5: -2048, 6: 1000, 7: -1500})
    for sym in st.symbols:
        sym["desc"]["seq"] += len(symbols)
        sym["desc"]["frame"] += 2
    symbols += st.symbols
    outs, _ = await run_exact(dut, symbols, label="moves")
    moves = [s["desc"]["move"] for s in symbols]
    assert max(moves) == 2047 and min(moves) == -2048, moves
    pre = next(m for m, o in enumerate(outs) if not o.get("train"))
    assert outs[pre]["seed_kept"] and outs[pre]["seed_phase_kept"], \
        "the moved preamble took no seed"
    wrong = decisions(symbols[pre:], outs[pre:], num_ant, 8)
    dut._log.info(f"wrong decisions per data symbol {wrong}")
    assert not any(wrong), f"wrong decisions {wrong}"


@cocotb.test()
async def antennas_without_signal(dut):
    """A dead antenna at equal noise and a silent antenna with 20 dB less
    noise beside a live antenna: from the first preamble on both take shift
    15 in the tracker sums and the silent one never sets the reference, so
    the live antenna keeps shift 0; equal antennas keep the shifts of the
    noise alone."""
    num_ant, _ = params(dut)
    for label, setup in (("dead", "dead"), ("silent", "silent")):
        st = Stream(num_ant=num_ant, n=256, d=12, bits=4, k=6, snr_db=20, seed=83)
        st.gains[1:] = 0.0
        st.frame_symbols()
        st.frame_symbols()
        if setup == "silent":
            for sym in st.symbols:
                sym["r"][:, 1:, :] = np.round(sym["r"][:, 1:, :] / 10.0).astype(np.int64)
        outs, _ = await run_exact(dut, st.symbols, label=label)
        shifts = [o["u"] for o in outs]
        dut._log.info(f"{label}: shifts {shifts}")
        assert all(u[0] == 0 and all(v == 15 for v in u[1:]) for u in shifts[1:]), \
            f"{label}: shifts {shifts}"
    st = Stream(num_ant=num_ant, n=256, d=12, bits=4, k=6, snr_db=20, seed=84)
    st.frame_symbols()
    st.frame_symbols()
    outs, _ = await run_exact(dut, st.symbols, label="equal")
    assert all(not any(o["u"]) for o in outs), [o["u"] for o in outs]
