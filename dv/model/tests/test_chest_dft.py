# =============================================================================
# test_chest_dft.py : bit-exact estimate sets against the float chain
# =============================================================================

import numpy as np
import pytest

from vzmodel import chest_dft, dft_float, rx_float, tx

# (N, G): every M from 32 to 2,048
SIZES = [(256, 8), (512, 8), (1024, 8), (1024, 4), (2048, 4), (4096, 4), (4096, 2)]
FLOAT_DB = -35.0


def channel(rng, n, ants, spread, offset, single=False):
    """Paths at integer delays 0 to spread, response in natural order."""
    if single:
        delays = np.array([0])
    else:
        rest = rng.choice(np.arange(1, spread + 1), size=min(5, spread), replace=False)
        delays = np.sort(np.concatenate([[0], rest]))
    taps = rng.normal(size=(ants, delays.size)) + 1j * rng.normal(size=(ants, delays.size))
    k = tx.subcarriers(n)
    return taps @ np.exp(-2j * np.pi * np.outer(delays + offset, k) / n)


def capture(h, n, spacing, peak):
    """16-bit grid values at their grid index, largest magnitude at peak."""
    size = n // spacing
    index, point = chest_dft.grid_points(size)
    values = h[:, point * spacing + n // 2] * peak / np.abs(h).max()
    out = np.zeros((h.shape[0], size), dtype=complex)
    out[:, index] = np.round(values.real) + 1j * np.round(values.imag)
    return out


def float_set(n, spacing, captured, r_ref, offset, spread, pre, post):
    """Float chain of the same steps, in the slope-removed frame."""
    index, point = chest_dft.grid_points(n // spacing)
    order = np.argsort(point)
    grid_k = point[order] * spacing
    values = captured[:, index][:, order]
    slope = chest_dft.signed32(r_ref) * 2 * np.pi / 2 ** 32
    dc = rx_float.interpolate_grid(np.array([0]), grid_k, values, slope)[:, 0]
    out = dft_float.dft_set(n, spacing, grid_k, values, slope, dc, offset, spread, pre, post)
    return out * np.exp(-1j * slope * tx.subcarriers(n))[None, :]


def slope_word(n, delay):
    return int(round(-delay * 2 ** 32 / n)) & chest_dft.M32


def rms_db(error, reference, n):
    used = tx.used_mask(n)
    return 10 * np.log10(np.mean(np.abs(error[:, used]) ** 2)
                         / np.mean(np.abs(reference[:, used]) ** 2))


# -----------------------------------------------------------------------------
# Against the float chain
# -----------------------------------------------------------------------------


@pytest.mark.parametrize("n,spacing", SIZES)
def test_set_within_float_criterion(n, spacing):
    rng = np.random.default_rng(n + spacing)
    size = n // spacing
    pre, post = 4, 8
    spread = min(40, size - pre - post - 1)
    for ants, offset, bexp_ref in ((4, 8, 0), (2, 32, -3), (1, 0, 5)):
        h = channel(rng, n, ants, spread, offset)
        captured = capture(h, n, spacing, 2 ** 13)
        # slope of a delay past the first path, as a preamble's R0 gives
        r_ref = slope_word(n, offset + rng.uniform(0, spread / 3))
        out = chest_dft.compute_set(n, spacing, captured, r_ref, bexp_ref, offset, spread,
                                    pre, post)
        assert out["refused"] is None
        ref = float_set(n, spacing, captured, r_ref, offset, spread, pre, post)
        est = out["q"] * 2.0 ** (out["e_set"] - bexp_ref)
        assert rms_db(est - ref, est, n) < FLOAT_DB
        assert -32 <= out["e_set"] < 32


@pytest.mark.parametrize("n,spacing", SIZES)
@pytest.mark.parametrize("offset", (0, 8, 32))
def test_single_path_against_channel(n, spacing, offset):
    """One path on an integer delay with its own slope leaves a flat grid."""
    rng = np.random.default_rng(offset)
    h = channel(rng, n, 4, 0, offset, single=True)
    captured = capture(h, n, spacing, 2 ** 14)
    r_ref = slope_word(n, offset)
    margin = 4 if n // spacing == 32 else 8
    out = chest_dft.compute_set(n, spacing, captured, r_ref, 0, offset, 2 * margin, margin,
                                margin)
    truth = (h[:, n // 2:n // 2 + 1] * 2 ** 14 / np.abs(h).max()) * np.ones((1, n))
    assert rms_db(out["q"] * 2.0 ** out["e_set"] - truth, truth, n) < FLOAT_DB


# -----------------------------------------------------------------------------
# Steps
# -----------------------------------------------------------------------------


@pytest.mark.parametrize("size", (32, 256, 2048))
def test_fill_of_a_flat_grid(size):
    index, _ = chest_dft.grid_points(size)
    ui = np.zeros((2, size), dtype=np.int64)
    uq = np.zeros((2, size), dtype=np.int64)
    ui[:, index], uq[:, index] = 1234, -20000
    chest_dft.fill(ui, uq, size)
    assert np.all(ui == 1234) and np.all(uq == -20000)


def test_guard_line_and_dc():
    size = 256
    high = 13 * size // 32
    ui = np.zeros((1, size), dtype=np.int64)
    uq = np.zeros((1, size), dtype=np.int64)
    ui[0, high], ui[0, size - high] = -4800, 4800
    ui[0, [1, 2, size - 1, size - 2]] = [100, 200, 300, 400]
    chest_dft.fill(ui, uq, size)
    gap = 3 * size // 16
    line = -4800 + 9600 * np.arange(gap + 1) / gap
    assert np.abs(ui[0, high:size - high + 1] - line).max() <= 0.5
    # stencil 5 at k = 0: (-u(-2G) + 4u(-G) + 4u(G) - u(2G))/6
    assert ui[0, 0] == round((-400 + 4 * 300 + 4 * 100 - 200) / 6)


def test_window_rounds_the_slope_delay():
    n = 1024
    for delay, expect in ((10.0, 10), (10.4, 10), (10.6, 11), (-3.3, -3)):
        first, last = chest_dft.window(n, slope_word(n, delay), 8, 20, 3, 5)
        assert first == 8 - expect - 3 and last == 8 - expect + 20 + 5


@pytest.mark.parametrize("n,spacing", [(256, 8), (1024, 4), (4096, 2)])
def test_refusals(n, spacing):
    size = n // spacing
    rng = np.random.default_rng(size)
    captured = capture(channel(rng, n, 2, 4, 8), n, spacing, 2 ** 13)
    r_ref = slope_word(n, 9)
    args = (n, spacing, captured, r_ref, 0, 8)
    assert chest_dft.compute_set(*args, size - 9, 4, 4)["refused"] is None
    assert chest_dft.compute_set(*args, size - 8, 4, 4)["refused"] == "window"
    assert chest_dft.compute_set(*args, 4, 4, 4, noisi=True)["refused"] == "noisi"


def test_saturated_set_refused():
    """One grid point alone gives taps of equal size that add up in one forward bin."""
    n, spacing = 256, 8
    captured = np.zeros((2, 32), dtype=complex)
    captured[:, 7] = 30000
    out = chest_dft.compute_set(n, spacing, captured, 0, 0, 0, 20, 0, 0)
    assert out["refused"] == "saturation"
    assert chest_dft.compute_set(n, spacing, captured, 0, 0, 0, 10, 0, 0)["refused"] is None


# -----------------------------------------------------------------------------
# Read path
# -----------------------------------------------------------------------------


def test_read_restores_slope_phase_and_scale():
    n, spacing = 1024, 4
    rng = np.random.default_rng(3)
    h = channel(rng, n, 2, 12, 8)
    captured = capture(h, n, spacing, 2 ** 13)
    r_ref = slope_word(n, 12)
    out = chest_dft.compute_set(n, spacing, captured, r_ref, 2, 8, 12, 8, 16)
    k = tx.subcarriers(n)
    r_pred, p_pred, phi, p_set, bexp = slope_word(n, 13), 0x2000_0000, 0x0100_0000, 0x0080_0000, 1
    hi, hq = chest_dft.read(out["q"], k[None, :], r_pred, p_pred, phi, p_set, out["e_set"], bexp)
    turn = 2 * np.pi * ((k * r_pred + p_pred + phi - p_set) % 2 ** 32) / 2 ** 32
    expect = out["q"] * 2.0 ** (out["e_set"] - bexp) * np.exp(1j * turn)[None, :]
    # table phase step of pi/1024 and two roundings
    bound = np.abs(expect) * np.pi / 1024 + 1.5
    assert np.all(np.abs(hi + 1j * hq - expect) <= bound)


def test_edge_band_items():
    k = tx.subcarriers(1024)
    use = chest_dft.use_dft(k, 1024, 16)
    assert use[np.abs(k) == 416 - 16].all() and not use[np.abs(k) == 416 - 15].any()
    assert not chest_dft.use_dft(k, 1024, 416)[k != 0].any()


# -----------------------------------------------------------------------------
# Snapshots, swap, voids and selection
# -----------------------------------------------------------------------------


class Link:
    """Symbols of successive frames with their start cycles and a flat grid."""

    def __init__(self, num_ant=4):
        self.path = chest_dft.DftPath(num_ant)
        self.num_ant = num_ant
        self.now = 0
        self.seq = 0
        self.results = []

    def frame(self, n=1024, d_code=1, k=8, l=256, interp=1, spread=20, woff=248, flags=0,
              regs=(8, 16, 16), p_post=0, p_rate=0):
        n_code = n.bit_length() - 9
        spacing = 2 << d_code
        ku = 13 * n // 32
        rows = np.arange(-ku, ku + 1, spacing).size
        flat = np.full((rows, self.num_ant), 8000)
        out = {"grid_i": flat, "grid_q": 0 * flat, "r_zero": 0, "r_pred": 0, "p_pred": 0}
        found = []
        for j in range(k + 1):
            desc = dict(sym=j, n_code=n_code, d_code=d_code, k=k, l=l, flags=flags, seq=self.seq,
                        tag=1, bexp=0, interp=interp, spread=spread, woff=woff)
            result = self.path.symbol(desc, self.now, p_post, p_rate, out, regs)
            assert not result["ambiguous"] and not result["busy_data"]
            engine = self.path.engine
            result["started"] = engine is not None and engine["start"] == self.now
            found.append(result)
            self.now += 4 * (n + l)
            self.seq += 1
        self.results.append(found)
        return found


@pytest.mark.parametrize("k", range(1, 10))
def test_snapshot_schedule(k):
    link = Link()
    found = link.frame(k=k)
    started = [j for j, result in enumerate(found) if result["started"]]
    assert started == [0] + [j for j in (4, 8) if j <= k - 3]


def test_set_used_from_the_next_symbol_start():
    link = Link()
    first = link.frame(k=9)
    second = link.frame(k=9)
    # the preamble's set takes about 11k cycles, 2.1 symbol periods at L 256
    assert [r["flag"] for r in first] == [False, False, False, True] + [True] * 6
    assert "publish" in first[3]["events"]
    assert all(r["flag"] for r in second[1:])
    assert link.path.counts == {"publish": 4, "refuse": 0, "skip": 0, "abandon": 0}


def test_busy_preamble_skipped_every_other_frame():
    """Large build, N 1,024, D 6, L 64, K 1: a set outlasts a frame."""
    link = Link()
    for _ in range(8):
        link.frame(d_code=0, k=1, l=64)
    # the last set is still in the engine
    assert link.path.counts["skip"] == 4
    assert link.path.counts["publish"] == 3
    assert link.path.counts["abandon"] == 0
    starts = [r[0]["started"] for r in link.results]
    assert starts == [True, False] * 4


def test_mode_change_voids_and_abandons():
    link = Link()
    link.frame(k=1)
    # the preamble's set outlasts a frame of K 1, so it is in the engine at the change
    cubic = link.frame(k=9, interp=0)
    assert not any(r["flag"] for r in cubic)
    assert link.path.front is None and link.path.engine is None
    assert link.path.counts["abandon"] == 1
    back = link.frame(k=9)
    assert [r["flag"] for r in back[:4]] == [False] * 3 + [True]


def test_size_change_abandons_set_in_flight():
    link = Link()
    link.frame(k=1)
    link.frame(n=2048, k=1)
    assert link.path.counts["abandon"] == 1
    assert link.path.front is None


def test_sequence_break_clears_phase_scale():
    link = Link()
    link.frame(k=9, p_post=1000, p_rate=10)
    link.frame(k=9, p_post=2000, p_rate=20)
    # the first symbol after reset breaks the sequence, so the first preamble adds nothing
    assert link.path.phi == 2020
    link.seq += 5
    found = link.frame(k=9, p_post=4000, p_rate=40)
    assert link.path.phi == 0
    assert not any(r["flag"] for r in found[:3])


def test_previous_set_serves_the_next_frame():
    link = Link()
    link.frame(k=9, p_post=1000, p_rate=10)
    found = link.frame(k=9, p_post=500, p_rate=5)
    # data symbols 1 to 3 read the data snapshot of the frame before, on the lock scale
    assert all(r["flag"] for r in found[1:4])
    assert found[1]["front"]["p_set"] == 0
    assert link.path.phi == 505


def test_refused_window_keeps_front():
    link = Link()
    link.frame(k=9)
    found = link.frame(k=9, spread=250)
    assert "refuse" in found[0]["events"] and "refuse" in found[4]["events"]
    assert all(r["flag"] for r in found[1:])
    noisi = link.frame(k=9, flags=1 << chest_dft.FLAG_NOISI)
    assert all(r["flag"] for r in noisi[1:])
    assert link.path.counts["refuse"] == 4


# -----------------------------------------------------------------------------
# With the estimator
# -----------------------------------------------------------------------------


@pytest.mark.parametrize("d_code", (0, 1, 2))
@pytest.mark.parametrize("offset", (0, 8, 32))
def test_estimator_single_path(d_code, offset):
    """A path on an integer delay through the estimator: DFT items against the channel."""
    from vzmodel import chest

    cfg = tx.Config(n=1024, l=256, d=tx.D_VALUES[d_code], k=9)
    n = cfg.n
    k = tx.subcarriers(n)
    gains = np.array([0.9, 0.5j, -0.7, 0.3 + 0.4j])
    h = 8000 * gains[:, None] * np.exp(-2j * np.pi * k * offset / n)[None, :]
    estimator = chest.Chest(4)
    path = chest_dft.DftPath(4)
    edge = 16
    items = (np.abs(k) >= 1) & chest_dft.use_dft(k, n, edge)
    used = 0
    for seq in range(2 * (cfg.k + 1)):
        j = seq % (cfg.k + 1)
        mask = tx.preamble_mask(n) if j == 0 else tx.used_mask(n)
        y = h * (chest.Chest.reference(n) * mask)[None, :]
        r = np.stack([np.round(y.real).T, np.round(y.imag).T], axis=2).astype(np.int64)
        desc = dict(seq=seq, sym=j, n_code=cfg.n_code, l_code=cfg.l_code, d_code=d_code,
                    move=0, bexp=0, flags=0, k=cfg.k)
        p_post, p_rate = estimator.p_post, estimator.p_rate
        out = estimator.symbol(desc, r, 0xF, 1, 16)
        result = path.symbol(dict(desc, l=cfg.l, tag=0, interp=1, spread=0,
                                  woff=cfg.l - offset),
                             seq * 4 * (n + cfg.l), p_post, p_rate, out, (8, 16, edge))
        if not result["flag"]:
            continue
        front = result["front"]
        hi, hq = chest_dft.read(front["q"][:, items], k[items][None, :], out["r_pred"],
                                out["p_pred"], path.phi, front["p_set"], front["e_set"], 0)
        error = hi + 1j * hq - h[:, items]
        assert np.mean(np.abs(error) ** 2) < 10 ** (FLOAT_DB / 10) * np.mean(np.abs(h) ** 2)
        used += 1
    assert used >= cfg.k + 3
