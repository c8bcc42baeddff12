# =============================================================================
# test_acq.py : acquisition tests on NumPy streams played as delay-line taps
# =============================================================================

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import acq_ant_model as aam
import acq_model as am
from vzmodel import channel

MASK32 = am.MASK32
CFO_NOISELESS = 0.0005  # subcarrier, one path or every delay below L
TRMS = 12.0             # decay of the 15-path profile in samples
BASE = 8               # reset rows before the first group
CHECK_LATENCY = 14     # last slot of the deciding group to acq_chk_valid
RESULT_LATENCY = 13    # last slot of a group to its threshold decision


def ncode(n):
    return n.bit_length() - 1 - 8


def cfg_word(n, l, b=16):
    return ncode(n) | ((l // 8) << 3) | ({8: 0, 16: 1, 32: 2}[b] << 11)


def desc_word(sym, n, l, b=16):
    # seq 0, frame 0, symbol index at bit 32, N at 44, L at 47, B at 55
    return (sym << 32) | (ncode(n) << 44) | ((l // 8) << 47) | ({8: 0, 16: 1, 32: 2}[b] << 55)


class Scenario:
    """Group stream, tap lags and per-cycle control for one play."""

    def __init__(self, ants, r_i, r_q, t_off=0):
        self.ants = ants
        self.groups = r_i.shape[0]
        self.r_i = np.zeros((self.groups, 4), dtype=np.int64)
        self.r_q = np.zeros((self.groups, 4), dtype=np.int64)
        self.r_i[:, :ants] = r_i[:, :ants]
        self.r_q[:, :ants] = r_q[:, :ants]
        self.t_off = t_off
        self.cycles = BASE + 4 * self.groups + 64
        n = self.cycles
        self.rst_n = np.ones(n, dtype=np.int64)
        self.rst_n[:BASE - 2] = 0
        self.search = np.ones(n, dtype=np.int64)
        self.search_start = np.zeros(n, dtype=np.int64)
        self.rgn_valid = np.zeros(n, dtype=np.int64)
        self.sched = np.zeros(n, dtype=np.int64)
        self.desc = [0] * n
        self.cfg = np.zeros(n, dtype=np.int64)
        self.thresh = np.zeros(n, dtype=np.int64)
        self.plateau = np.zeros(n, dtype=np.int64)
        self.hold = np.zeros(n, dtype=np.int64)
        self.lag = np.zeros(self.groups, dtype=np.int64)

    def cycle_of(self, group, slot=0):
        return BASE + 4 * group + slot

    def time_of(self, group):
        return (self.t_off + group) & MASK32

    def taps(self):
        idx = np.arange(self.groups)
        hi = idx - self.lag // 2
        fi = idx - self.lag
        def pick(x, j):
            out = x[np.maximum(j, 0)]
            out[j < 0] = 0
            return out
        return (self.r_i, self.r_q, pick(self.r_i, hi), pick(self.r_q, hi),
                pick(self.r_i, fi), pick(self.r_q, fi))

    def write(self, path):
        ci, cq, hi, hq, fi, fq = self.taps()
        with open(path, "w") as handle:
            for c in range(self.cycles):
                w = int(self.rst_n[c]) | int(self.search[c]) << 1 | int(self.search_start[c]) << 2
                w |= int(self.rgn_valid[c]) << 3
                g, s = divmod(c - BASE, 4)
                if c >= BASE and g < self.groups and s < self.ants:
                    w |= 1 << 4 | s << 5 | self.time_of(g) << 7
                    for v, off in ((ci[g, s], 39), (cq[g, s], 55), (hi[g, s], 71),
                                   (hq[g, s], 87), (fi[g, s], 103), (fq[g, s], 119)):
                        w |= (int(v) & 0xFFFF) << off
                w |= int(self.cfg[c]) << 135 | int(self.thresh[c]) << 161
                w |= int(self.plateau[c]) << 177 | (int(self.sched[c]) & MASK32) << 189
                w |= int(self.desc[c]) << 221 | int(self.hold[c]) << 313
                handle.write(f"{w:080x}\n")

    def model(self, dc_rule="run"):
        """Expected events from the specification's rules. dc_rule "share"
        applies the former DC share of 1/8 in place of the DC run test, and
        None applies no DC test."""
        ci, cq, hi, hq, fi, fq = self.taps()
        n_cfg = lambda c: 256 << (int(self.cfg[c]) & 7)
        restarts, n_after, invalid = [], [], []
        count = 8
        pending = ("count", None, None)
        n_force = 1024
        search_groups = np.zeros(self.groups, dtype=bool)
        checks = []
        prev_act = None
        resets, starts = [], []
        for c in range(self.cycles):
            if not self.rst_n[c]:
                g = max(0, (c - BASE + 3) // 4)
                if not resets or resets[-1][1] != c - 1:
                    resets.append([c, c])
                    invalid.append(g)
                    checks = [x for x in checks if x[0] < c]
                resets[-1][1] = c
                pending, count, n_force, prev_act = ("count", None, None), 8, 1024, 1024
                continue
            g, s = divmod(c - BASE, 4)
            is_group = c >= BASE and g < self.groups and s == 0
            act = n_cfg(c)
            change = self.search[c] and act != prev_act
            prev_act = act
            # the DC hold in search restarts as a search start does
            request = self.search_start[c] or (self.hold[c] and self.search[c])
            if is_group and pending is not None:
                due = count == 0 if pending[0] == "count" else \
                    ((self.time_of(g) - pending[1]) & MASK32) < 2 ** 31
                if due and not (request or change):
                    restarts.append(g)
                    n_force = act if pending[0] == "count" else pending[2]
                    n_after.append(n_force)
                    pending = None
                elif pending[0] == "count":
                    count -= 1
            if request:
                starts.append(c)
            if request or change:
                pending, count = ("count", None, None), 8
                invalid.append(g + 1 if s > 0 else g)
            elif self.rgn_valid[c] and ((self.desc[c] >> 32) & 0xFF) == 0 and not self.search[c]:
                d_n = 256 << ((self.desc[c] >> 44) & 7)
                d_l = ((self.desc[c] >> 47) & 0xFF) * 8
                d_b = 8 << ((self.desc[c] >> 55) & 3)
                if d_n != n_force:
                    pending = ("time", (int(self.sched[c]) - 2 * d_b + 8) & MASK32, d_n)
                lo = (int(self.sched[c]) + d_n - 1 - d_n // 16) & MASK32
                hi_t = (int(self.sched[c]) + d_n - 1 + d_l + d_n // 16) & MASK32
                checks.append((c + 2, lo, hi_t))
        pr, pi, r, valid = am.tap_sums(ci, cq, hi, hq, fi, fq, restarts, n_after)
        dc_sums = am.tap_dc_sums(ci, cq, hi, hq, fi, fq, restarts, n_after)
        for start in invalid:
            nxt = [x for x in restarts if x >= start]
            stop = nxt[0] if nxt else self.groups
            valid[start:stop] = False
        n_at = np.zeros(self.groups, dtype=np.int64)
        cur = 1024
        marks = dict(zip(restarts, n_after))
        for g in range(self.groups):
            cur = marks.get(g, cur)
            n_at[g] = cur
        result_cycle = np.array([self.cycle_of(g, self.ants - 1) + RESULT_LATENCY
                                 for g in range(self.groups)])
        thresh = int(self.thresh[BASE])
        above, prm, pim = am.metric(pr, pi, r, thresh)
        search = np.array([bool(self.search[min(c, self.cycles - 1)]) for c in result_cycle])
        check_groups = [(int(np.searchsorted(result_cycle, c0)), lo, hi_t) for c0, lo, hi_t in checks]
        l_search = ((int(self.cfg[BASE]) >> 3) & 0xFF) * 8
        times = [self.time_of(g) for g in range(self.groups)]
        kill, skip = set(), set()
        for c0, c1 in resets:
            for g in range(self.groups):
                tap = self.cycle_of(g, self.ants - 1)
                if tap <= c1 and result_cycle[g] >= c0:
                    skip.add(g)
            kill.add(int(np.searchsorted(result_cycle, c1 + 1)))
        for c0 in starts:
            kill.add(int(np.searchsorted(result_cycle, c0 + 1)))
        rm = r >> np.maximum(0, am.bitlen(r) - am.NORM_W)
        self.dc_terms = am.dc_run_values(am.dc_run_terms(pr, pi, r, dc_sums, n_at))
        dc = {"run": self.dc_terms, "share": am.dc_flag(r, dc_sums, n_at), None: None}[dc_rule]
        takes = {}
        found, results = am.run_logic(times, above, valid, prm, pim, rm, int(self.plateau[BASE]),
                                      n_at, l_search, search, check_groups, kill, skip, dc,
                                      takes=takes)
        trace = {self.time_of(g): bool(above[g] and valid[g]) for g in range(self.groups)}
        for event in found + results:
            mask = np.zeros(self.groups, dtype=bool)
            mask[event["window"]] = True
            event["ref"] = am.plateau_reference(prm, pim, rm, mask)
        for r_ in results:
            r_["cycle"] = int(result_cycle[r_["index"]]) + CHECK_LATENCY - RESULT_LATENCY
        # antenna measures: vector, lead and weighted sums, and their cycles;
        # a result after a cycle of DC hold is dropped with its reference
        found, results = aam.apply(
            found, results, self.groups, self.ants, (ci, cq, hi, hq, fi, fq), restarts,
            n_after, valid, times, search, kill, skip, n_at,
            [(g0, lo, hi_t) for g0, lo, hi_t in check_groups], thresh,
            int(self.plateau[BASE]), l_search, 8 << ((int(self.cfg[BASE]) >> 11) & 3),
            result_cycle, starts, self.hold, self.cycles, self.search, takes)
        for f in found:
            f["ref"] = f.get("ref_pair", f["ref"])
        for r_ in results:
            if r_["ok"]:
                r_["ref"] = r_.get("ref_pair", r_["ref"])
        return found, results, trace


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.load.value = 0
    dut.play_len.value = 0
    await ClockCycles(dut.clk, 3)


async def play(dut, scen):
    scen.write("stim.hex")
    await FallingEdge(dut.clk)
    dut.play_len.value = scen.cycles
    dut.load.value = 1
    await FallingEdge(dut.clk)
    dut.load.value = 0
    await RisingEdge(dut.done)
    await ClockCycles(dut.clk, 2)
    found, checks, trace = [], [], {}
    with open("capture.txt") as handle:
        for line in handle:
            f = line.split()
            if f[0] == "F":
                found.append(dict(cycle=int(f[1]), pre=int(f[2], 16), inc=int(f[3], 16)))
            elif f[0] == "C":
                checks.append(dict(cycle=int(f[1]), ok=int(f[2])))
            else:
                trace[int(f[2], 16)] = bool(int(f[3]))
    return found, checks, trace


def mismatches(scen, got, label):
    """Differences of the captured events from the model, as messages, with
    the model's found events and check results."""
    g_found, g_checks, g_trace = got
    e_found, e_checks, e_trace = scen.model()
    out = []
    mism = [t for t, v in e_trace.items() if t in g_trace and g_trace[t] != v]
    if mism:
        out.append(f"{label}: threshold decisions differ at times {mism[:5]}")
    if [(f["cycle"], f["pre"], f["inc"]) for f in g_found] != \
            [(f["cycle"], f["pre"], f["inc"]) for f in e_found]:
        seen = [(f["cycle"], f["pre"], f["inc"]) for f in g_found]
        want = [(f["cycle"], f["pre"], f["inc"]) for f in e_found]
        out.append(f"{label}: found {seen} expected {want}")
    if [(c["cycle"], c["ok"]) for c in g_checks] != [(c["cycle"], int(c["ok"])) for c in e_checks]:
        out.append(f"{label}: checks {g_checks} expected {e_checks}")
    return out, e_found, e_checks


def compare(scen, got, label):
    out, e_found, e_checks = mismatches(scen, got, label)
    assert not out, "\n".join(out)
    return e_found, e_checks


def cfo_error(inc, n, cfo):
    return s32(inc) * n / 2 ** 32 - cfo


def event_near(scen, events, t0, reach):
    """The event whose position is nearest t0 within reach, with its error."""
    errs = [s32(f["pre"] - scen.time_of(t0)) for f in events]
    near = [e for e in errs if abs(e) <= reach]
    if not near:
        return None, errs
    err = min(near, key=abs)
    return events[errs.index(err)], err


def check_found(scen, events, t0, n, cfo, label, worst_pos, worst_cfo, failures):
    """Preamble at t0 found within the position bound and with a coarse CFO
    within 0.05 subcarrier; worst figures kept per N. False when not found."""
    found, err = event_near(scen, events, t0, n // 4)
    if found is None:
        failures.append(f"{label}: preamble at {t0} not found ({err})")
        return False
    cfo_err = cfo_error(found["inc"], n, cfo)
    worst_pos[n] = max(worst_pos.get(n, 0), abs(err))
    worst_cfo[n] = max(worst_cfo.get(n, 0.0), abs(cfo_err))
    if abs(err) > n // 32 + 8:
        failures.append(f"{label}: position error {err}")
    if abs(cfo_err) > 0.05:
        failures.append(f"{label}: CFO error {cfo_err:.4f}")
    return True


def s32(x):
    x &= MASK32
    return x - 2 ** 32 if x >= 2 ** 31 else x


def sizes(dut):
    top = int(dut.LOG2_NMAX.value)
    return [256 << k for k in range(top - 7)]


@cocotb.test()
async def search_sweep(dut):
    """N 256 up to N max, short and long L, 5 to 30 dB, CFO within +-0.9
    subcarrier: bit-exact events, position bound and coarse CFO accuracy."""
    await start(dut)
    ants = int(dut.NUM_ANT.value)
    rng = np.random.default_rng(11)
    worst_pos, worst_cfo, model_cfo = {}, {}, {}
    failures = []
    for n in sizes(dut):
        for l in (max(8, n // 32), n // 4):
            for snr in (5, 30) if n != 1024 else (5, 10, 20, 30):
                cfo = float(rng.uniform(-0.9, 0.9))
                lead = int(rng.integers(n, 2 * n))
                r_i, r_q, t0s = am.make_stream(n, l, 1, 2, lead, rng, snr, cfo, ants, tail=n)
                t_off = int(rng.integers(0, 2 ** 32)) if snr == 30 else 2 ** 32 - lead - n
                scen = Scenario(ants, r_i, r_q, t_off)
                scen.lag[:] = n
                scen.cfg[:] = cfg_word(n, l)
                scen.thresh[:] = int(0.5 * 65536)
                scen.plateau[:] = 16
                got = await play(dut, scen)
                label = f"N={n} L={l} {snr} dB cfo {cfo:+.3f}"
                differ, e_found, _ = mismatches(scen, got, label)
                failures += differ
                for t0 in t0s:
                    if not check_found(scen, got[0], t0, n, cfo, label, worst_pos, worst_cfo,
                                       failures):
                        continue
                    e, _ = event_near(scen, e_found, t0, n // 4)
                    if e is not None:
                        model_cfo[n] = max(model_cfo.get(n, 0.0), abs(cfo_error(e["inc"], n, cfo)))
                if len(got[0]) != len(t0s):
                    failures.append(f"{label}: extra found events {got[0]}")
    for n in sorted(worst_pos):
        dut._log.info("N=%d worst position error %d (bound %d)", n, worst_pos[n], n // 32 + 8)
    for n in sorted(worst_cfo):
        dut._log.info("N=%d worst CFO error %.4f subcarrier (bound 0.05), model %.4f",
                      n, worst_cfo[n], model_cfo.get(n, float("nan")))
    assert not failures, f"{len(failures)} failures:\n" + "\n".join(failures)


@cocotb.test()
async def coarse_cfo_noiseless(dut):
    """Noiseless preambles after data symbols at every N with L = N/4, one
    path or 15 paths below min(128, L), CFO within +-0.9 subcarrier:
    bit-exact events and a coarse CFO error of at most 0.0005 subcarrier."""
    await start(dut)
    ants = int(dut.NUM_ANT.value)
    rng = np.random.default_rng(17)
    worst, model_worst = {}, {}
    failures = []
    for n in sizes(dut):
        l = n // 4
        for kind in ("one path", "15 paths"):
            for _ in range(2):
                paths = None
                if kind == "15 paths":
                    paths = [channel.exponential_pdp(rng, min(128, l), TRMS).impulse()
                             for _ in range(ants)]
                cfo = float(rng.uniform(-0.9, 0.9))
                lead = int(rng.integers(n, 2 * n))
                r_i, r_q, t0s = am.make_stream(n, l, 1, 2, lead, rng, np.inf, cfo, ants,
                                               tail=n, head=1, paths=paths)
                scen = Scenario(ants, r_i, r_q, int(rng.integers(0, 2 ** 32)))
                scen.lag[:] = n
                scen.cfg[:] = cfg_word(n, l)
                scen.thresh[:] = int(0.5 * 65536)
                scen.plateau[:] = 16
                got = await play(dut, scen)
                label = f"N={n} {kind} cfo {cfo:+.4f}"
                differ, e_found, _ = mismatches(scen, got, label)
                failures += differ
                key = (n, kind)
                for t0 in t0s:
                    f, err = event_near(scen, got[0], t0, n // 4)
                    if f is None:
                        failures.append(f"{label}: preamble at {t0} not found ({err})")
                        continue
                    cfo_err = cfo_error(f["inc"], n, cfo)
                    worst[key] = max(worst.get(key, 0.0), abs(cfo_err))
                    if abs(cfo_err) > CFO_NOISELESS:
                        failures.append(f"{label}: CFO error {cfo_err:.6f}")
                    e, _ = event_near(scen, e_found, t0, n // 4)
                    if e is not None:
                        model_worst[key] = max(model_worst.get(key, 0.0),
                                               abs(cfo_error(e["inc"], n, cfo)))
                if len(got[0]) != len(t0s):
                    failures.append(f"{label}: extra found events {got[0]}")
    for key in sorted(worst):
        dut._log.info("N=%d %s: worst CFO error %.6f subcarrier (bound %.4f), model %.6f",
                      key[0], key[1], worst[key], CFO_NOISELESS, model_worst.get(key, float("nan")))
    assert worst, "no preamble measured"
    assert not failures, f"{len(failures)} failures:\n" + "\n".join(failures)


def tracked(dut, rng, n1, n2, l, frames1, frames2, missing=(), snr=20, k_data=1, snrs=None,
            gains=None, dc=None):
    """Search at n1, then tracking with region descriptors; the taps switch
    to n2 at the first n2 preamble region start. snrs and gains give each
    antenna its own noise and channel gain; dc = (antenna, first, last,
    amplitude) adds a constant over those samples."""
    ants = int(dut.NUM_ANT.value)
    cfo = 0.3
    lead = 3 * n1 // 2
    parts_i, parts_q = [], []
    t0s, ns = [], []
    pos = lead
    segs = [(n1, frames1), (n2, frames2)]
    sym_list = []
    for n, count in segs:
        for f in range(count):
            for j in range(k_data + 1):
                sym_list.append((pos, n, j))
                pos += n + l
    total = pos + n2
    clean = np.zeros(total, dtype=complex)
    for p, n, j in sym_list:
        body = am.preamble_body(n) if (j == 0 and p not in missing) else am.data_body(n, rng)
        clean[p:p + l + n] = np.concatenate([body[-l:], body])
    clean *= np.exp(2j * np.pi * cfo * np.arange(total) / n1)
    r_i = np.zeros((total, ants), dtype=np.int64)
    r_q = np.zeros((total, ants), dtype=np.int64)
    for a in range(ants):
        std = 3000 / np.sqrt(10 ** ((snr if snrs is None else snrs[a]) / 10))
        gain = 1.0 if gains is None else gains[a] * np.exp(2j * np.pi * rng.random())
        x = clean * 3000 * gain + rng.normal(0, std / np.sqrt(2), total) + 1j * rng.normal(0, std / np.sqrt(2), total)
        if dc is not None and dc[0] == a:
            x[dc[1]:dc[2]] += dc[3]
        r_i[:, a] = np.clip(np.round(x.real), -32768, 32767)
        r_q[:, a] = np.clip(np.round(x.imag), -32768, 32767)
    scen = Scenario(ants, r_i, r_q, t_off=5000)
    scen.cfg[:] = cfg_word(n1, l)
    scen.thresh[:] = int(0.5 * 65536)
    scen.plateau[:] = 16
    scen.lag[:] = n1
    first_pre = sym_list[0][0]
    # tracking starts after the first preamble's plateau
    track_from = scen.cycle_of(first_pre + n1 + l + 3 * n1 // 8)
    scen.search[track_from:] = 0
    expect = []
    b = 16
    for p, n, j in sym_list[k_data + 1:]:
        rgn_start = p - 2 * b
        c = scen.cycle_of(rgn_start - 32, 1)
        scen.rgn_valid[c] = 1
        scen.sched[c] = scen.time_of(p)
        scen.desc[c] = desc_word(j, n, l, b)
        if j == 0:
            if n != n1:
                scen.lag[rgn_start:] = n
            expect.append(p not in missing)
    return scen, expect


@cocotb.test()
async def n_change_confirmed(dut):
    """While tracking, preambles are confirmed before and after an N change,
    growing and shrinking, with the sums restarted at the new region."""
    await start(dut)
    rng = np.random.default_rng(12)
    nmax = sizes(dut)[-1]
    for n1, n2 in ((512, 1024), (1024, 256), (256, nmax)):
        scen, expect = tracked(dut, rng, n1, n2, 32, 3, 3)
        got = await play(dut, scen)
        _, e_checks = compare(scen, got, f"{n1}->{n2}")
        assert [c["ok"] for c in got[1]] == [int(x) for x in expect], \
            f"{n1}->{n2}: checks {got[1]} expected {expect}"


@cocotb.test()
async def missed_preamble(dut):
    """A preamble replaced by a data symbol is reported missed, the next one
    confirmed."""
    await start(dut)
    rng = np.random.default_rng(13)
    n, l = 512, 64
    lead = 3 * n // 2
    frame = 2 * (n + l)
    missing = (lead + 2 * frame, lead + 4 * frame)
    scen, expect = tracked(dut, rng, n, n, l, 3, 3, missing=missing)
    got = await play(dut, scen)
    compare(scen, got, "missed")
    assert [c["ok"] for c in got[1]] == [int(x) for x in expect]
    assert expect.count(False) == 2 and expect.count(True) >= 2


@cocotb.test()
async def reset_and_search_restart(dut):
    """A reset inside a plateau and a search start inside another: the sums
    restart, nothing is reported from partial sums, later preambles are found."""
    await start(dut)
    ants = int(dut.NUM_ANT.value)
    rng = np.random.default_rng(14)
    n, l = 512, 64
    r_i, r_q, t0s = am.make_stream(n, l, 1, 4, n, rng, 20, -0.4, ants, tail=n)
    scen = Scenario(ants, r_i, r_q, t_off=100)
    scen.lag[:] = n
    scen.cfg[:] = cfg_word(n, l)
    scen.thresh[:] = int(0.5 * 65536)
    scen.plateau[:] = 16
    cut = scen.cycle_of(t0s[0] + n + l // 2, 2)
    scen.rst_n[cut:cut + 3] = 0
    scen.search_start[scen.cycle_of(t0s[2] + n + l // 2, 2)] = 1
    # a change of the active N in search restarts the sums too
    swap = scen.cycle_of(t0s[3] - 400, 2)
    scen.cfg[swap:swap + 40] = cfg_word(1024, l)
    got = await play(dut, scen)
    e_found, _ = compare(scen, got, "restart")
    pres = [s32(f["pre"] - scen.time_of(t0s[1])) for f in got[0]]
    assert any(abs(e) <= n // 32 + 8 for e in pres), pres
    assert not any(abs(s32(f["pre"] - scen.time_of(t0s[0]))) < n // 4 for f in got[0])


@cocotb.test()
async def weak_input(dut):
    """Preambles a few LSBs in amplitude, where R stays below 2^17 and the
    normalization shift is zero: bit-exact decisions, each preamble found
    within the position bound and no other event."""
    await start(dut)
    ants = int(dut.NUM_ANT.value)
    rng = np.random.default_rng(15)
    for n in (256, 512):
        l = n // 4
        lead = int(rng.integers(n, 2 * n))
        r_i, r_q, t0s = am.make_stream(n, l, 1, 2, lead, rng, 20, 0.3, ants, rms=6.0, tail=n)
        scen = Scenario(ants, r_i, r_q, t_off=int(rng.integers(0, 2 ** 32)))
        scen.lag[:] = n
        scen.cfg[:] = cfg_word(n, l)
        scen.thresh[:] = int(0.5 * 65536)
        scen.plateau[:] = 16
        label = f"weak N={n}"
        _, _, r, _ = am.tap_sums(*scen.taps(), [0], [n])
        assert int(r.max()) < 1 << am.NORM_W, f"{label}: R reaches {int(r.max())}"
        got = await play(dut, scen)
        compare(scen, got, label)
        for t0 in t0s:
            errs = [s32(f["pre"] - scen.time_of(t0)) for f in got[0]]
            assert any(abs(e) <= n // 32 + 8 for e in errs), \
                f"{label}: preamble at {t0} not found ({errs})"
        assert len(got[0]) == len(t0s), f"{label}: extra found events {got[0]}"


@cocotb.test()
async def noiseless_silence(dut):
    """Noiseless frames after a silent lead-in and a silent gap, both shorter
    than 2N groups once the metric is valid: a window without energy is below
    the threshold, so only the preambles are found, each within the position
    bound and with the coarse CFO."""
    await start(dut)
    ants = int(dut.NUM_ANT.value)
    rng = np.random.default_rng(16)
    for n in (256, 1024):
        l = n // 4
        cfo = 0.25
        first_i, first_q, first_t0 = am.make_stream(n, l, 2, 1, 3 * n // 2, rng, np.inf, cfo,
                                                    ants)
        gap = 3 * n // 2
        second_i, second_q, second_t0 = am.make_stream(n, l, 2, 1, gap, rng, np.inf, cfo,
                                                       ants, tail=n)
        r_i = np.concatenate([first_i, second_i])
        r_q = np.concatenate([first_q, second_q])
        t0s = first_t0 + [first_i.shape[0] + t for t in second_t0]
        scen = Scenario(ants, r_i, r_q, t_off=int(rng.integers(0, 2 ** 32)))
        scen.lag[:] = n
        scen.cfg[:] = cfg_word(n, l)
        scen.thresh[:] = int(0.5 * 65536)
        scen.plateau[:] = 16
        label = f"noiseless N={n}"
        got = await play(dut, scen)
        compare(scen, got, label)
        for t0 in t0s:
            errs = [s32(f["pre"] - scen.time_of(t0)) for f in got[0]]
            assert any(abs(e) <= n // 32 + 8 for e in errs), \
                f"{label}: preamble at {t0} not found ({errs})"
        assert len(got[0]) == len(t0s), f"{label}: extra found events {got[0]}"
        for f in got[0]:
            cfo_err = s32(f["inc"]) * n / 2 ** 32 - cfo
            assert abs(cfo_err) <= 0.05, f"{label}: CFO error {cfo_err:.4f}"


@cocotb.test()
async def lone_sample_in_silence(dut):
    """Silent input except one sample of one LSB: the groups whose R holds
    only that sample need a nonzero P, so no preamble is found and no
    reference is given."""
    await start(dut)
    ants = int(dut.NUM_ANT.value)
    refs = []
    watch = cocotb.start_soon(watch_references(dut, refs))
    n, l = 256, 64
    r_i = np.zeros((6 * n, ants), dtype=np.int64)
    r_q = np.zeros((6 * n, ants), dtype=np.int64)
    r_i[512, 0] = 1
    scen = Scenario(ants, r_i, r_q, t_off=1000)
    scen.lag[:] = n
    scen.cfg[:] = cfg_word(n, l)
    scen.thresh[:] = int(0.5 * 65536)
    scen.plateau[:] = 16
    got = await play(dut, scen)
    e_found, _ = compare(scen, got, "lone sample")
    watch.cancel()
    assert not got[0] and not e_found, f"lone sample reported as a preamble: {got[0]}"
    assert not refs, f"reference from silence: {refs}"


# -----------------------------------------------------------------------------
# Plateau reference
# -----------------------------------------------------------------------------
async def watch_references(dut, refs, vectors=None):
    """Every acq_ref_valid with its four values, in order, and the shift
    vector with it when vectors is given."""
    ants = int(dut.NUM_ANT.value)
    while True:
        await FallingEdge(dut.clk)
        if int(dut.acq_ref_valid.value):
            refs.append(((int(dut.acq_ref_num.value), s8(int(dut.acq_ref_num_exp.value))),
                         (int(dut.acq_ref_den.value), s8(int(dut.acq_ref_den_exp.value)))))
            if vectors is not None:
                word = int(dut.acq_ref_shift.value)
                vectors.append([(word >> (4 * a)) & 15 for a in range(ants)])


def s8(x):
    return x - 256 if x >= 128 else x


def expected_references(scen, with_vectors=False):
    found, results, _ = scen.model()
    events = sorted([(f["cycle"], f["ref"], f["u"]) for f in found] +
                    [(r["ref_cycle"], r["ref"], r["u"]) for r in results
                     if r["ok"] and r.get("ok_ref", True)],
                    key=lambda e: e[0])
    if with_vectors:
        return [ref for _, ref, _ in events], [u[:scen.ants] for _, _, u in events]
    return [ref for _, ref, _ in events]


@cocotb.test()
async def plateau_reference(dut):
    """Reference pair of every found preamble and every confirmed check
    against the largest a/b of its window; a missed check gives none. The
    value follows (SNR/(1 + SNR))^2."""
    await start(dut)
    ants = int(dut.NUM_ANT.value)
    rng = np.random.default_rng(31)
    refs = []
    cocotb.start_soon(watch_references(dut, refs))
    values = {}
    for n, l, snr in ((512, 64, 5), (1024, 256, 15), (256, 32, 30)):
        r_i, r_q, t0s = am.make_stream(n, l, 1, 2, n, rng, snr, 0.2, ants, tail=n)
        scen = Scenario(ants, r_i, r_q, 2 ** 32 - 2 * n)
        scen.lag[:] = n
        scen.cfg[:] = cfg_word(n, l)
        scen.thresh[:] = int(0.5 * 65536)
        scen.plateau[:] = 16
        refs.clear()
        got = await play(dut, scen)
        compare(scen, got, f"N={n} {snr} dB")
        want = expected_references(scen)
        assert len(want) == len(t0s) and refs == want, f"N={n} {snr} dB: {refs} expected {want}"
        values[snr] = [m_a * 2.0 ** x_a / (m_b * 2.0 ** x_b) for (m_a, x_a), (m_b, x_b) in want]

    n, l = 512, 64
    lead = 3 * n // 2
    missing = (lead + 2 * 2 * (n + l),)
    scen, expect = tracked(dut, rng, n, n, l, 3, 2, missing=missing)
    refs.clear()
    got = await play(dut, scen)
    compare(scen, got, "tracking")
    want = expected_references(scen)
    assert len(want) == 1 + expect.count(True) and refs == want, f"tracking: {refs} expected {want}"
    values[20] = [m_a * 2.0 ** x_a / (m_b * 2.0 ** x_b) for (m_a, x_a), (m_b, x_b) in want]

    for snr, v in values.items():
        g = 10 ** (snr / 10)
        dut._log.info("%d dB: references %s, (SNR/(1 + SNR))^2 %.3f", snr,
                      ", ".join(f"{x:.3f}" for x in v), (g / (1 + g)) ** 2)
        assert all(abs(x - (g / (1 + g)) ** 2) < 0.06 for x in v)


# -----------------------------------------------------------------------------
# DC hold
# -----------------------------------------------------------------------------
def dc_hold_scenario(dut, rng, n, l, frames, lead, snr=20, cfo=0.3):
    ants = int(dut.NUM_ANT.value)
    r_i, r_q, t0s = am.make_stream(n, l, 1, frames, lead, rng, snr, cfo, ants, tail=n)
    scen = Scenario(ants, r_i, r_q, t_off=int(rng.integers(0, 2 ** 32)))
    scen.lag[:] = n
    scen.cfg[:] = cfg_word(n, l)
    scen.thresh[:] = int(0.5 * 65536)
    scen.plateau[:] = 16
    return scen, t0s


def found_preambles(scen, found, t0s, n):
    """Index of the preamble each found event lies on within the position bound."""
    out = []
    for f in found:
        errs = [abs(s32(f["pre"] - scen.time_of(t0))) for t0 in t0s]
        best = int(np.argmin(errs))
        out.append(best if errs[best] <= n // 32 + 8 else None)
    return out


def after_hold(scen, got):
    """acq_found events in a cycle that follows a cycle of DC hold."""
    return [f for f in got[0] if scen.hold[f["cycle"] - 1]]


@cocotb.test()
async def dc_hold_in_search(dut):
    """The DC hold in search: 2N groups from reset over the first preamble, a
    pulse over the second preamble and its plateau, and a pulse that rises
    while the result of the fourth preamble is in flight. Bit-exact events
    and references, no result after a cycle of hold, and the third and fifth
    preambles found within the position bound."""
    await start(dut)
    rng = np.random.default_rng(41)
    refs = []
    watch = cocotb.start_soon(watch_references(dut, refs))
    n, l = 512, 64
    scen, t0s = dc_hold_scenario(dut, rng, n, l, 5, n)
    scen.hold[: scen.cycle_of(2 * n)] = 1
    scen.hold[scen.cycle_of(t0s[1] + 236): scen.cycle_of(t0s[1] + n + l + n // 2 + 100)] = 1

    # the last pulse rises 20 cycles before the fourth preamble's result
    free, _, _ = scen.model()
    fourth = [f for f, index in zip(free, found_preambles(scen, free, t0s, n)) if index == 3]
    assert fourth, f"the model finds no fourth preamble without the hold: {free}"
    rise = fourth[0]["cycle"] - 20
    scen.hold[rise: rise + 4 * 64] = 1

    got = await play(dut, scen)
    e_found, _ = compare(scen, got, "hold in search")
    watch.cancel()
    want = expected_references(scen)
    assert refs == want, f"references {refs} expected {want}"
    assert not after_hold(scen, got), f"results after a cycle of hold: {after_hold(scen, got)}"
    seen = found_preambles(scen, got[0], t0s, n)
    dut._log.info(f"hold in search: found events on preambles {seen}")
    assert seen == [2, 4], f"found events on preambles {seen}, expected 2 and 4"


@cocotb.test()
async def restart_on_plateau(dut):
    """A search start and a DC hold in search whose first valid metric lies a
    quarter into a preamble's plateau: that preamble gives no run, no found
    event and no reference, and the preambles before and after are found
    within the position bound."""
    await start(dut)
    rng = np.random.default_rng(43)
    refs = []
    watch = cocotb.start_soon(watch_references(dut, refs))
    n, l = 256, 64
    scen, t0s = dc_hold_scenario(dut, rng, n, l, 5, n, snr=30, cfo=0.2)

    # The restart point is 8 groups after the event, and the metric is valid
    # once N/2 groups have been added, so the first valid metric lies about
    # N/2 + 8 groups after the event.
    cut = lambda t0: t0 + n // 2 + l // 4 - 8
    scen.search_start[scen.cycle_of(cut(t0s[1]), 2)] = 1
    scen.hold[scen.cycle_of(cut(t0s[3]) - 64): scen.cycle_of(cut(t0s[3]))] = 1

    got = await play(dut, scen)
    compare(scen, got, "restart on a plateau")
    watch.cancel()
    want = expected_references(scen)
    assert refs == want, f"references {refs} expected {want}"
    seen = found_preambles(scen, got[0], t0s, n)
    dut._log.info(f"restart on a plateau: found events on preambles {seen}")
    assert seen == [0, 2, 4], f"found events on preambles {seen}, expected 0, 2 and 4"


@cocotb.test()
async def dc_hold_tracking(dut):
    """The DC hold while tracking leaves the preamble checks as they are,
    and a hold still high when search resumes restarts the sums there: the
    preamble inside it is not found, the next ones are."""
    await start(dut)
    rng = np.random.default_rng(42)
    n, l = 512, 64
    scen, expect = tracked(dut, rng, n, n, l, 3, 4)
    lead = 3 * n // 2
    frame = 2 * (n + l)
    t0s = [lead + f * frame for f in range(7)]
    # a hold over the third preamble's check while tracking
    scen.hold[scen.cycle_of(t0s[2] - 200): scen.cycle_of(t0s[2] + n + l + n // 2)] = 1
    # lock ends between the fourth and fifth preambles, inside a hold that
    # lasts past the fifth preamble's plateau
    resume = scen.cycle_of(t0s[3] + frame - 400)
    scen.search[resume:] = 1
    scen.search_start[resume] = 1
    without, _, _ = scen.model()
    scen.hold[resume - 800: scen.cycle_of(t0s[4] + n + l + n // 2 + 50)] = 1

    got = await play(dut, scen)
    compare(scen, got, "hold while tracking")
    checks = [c["ok"] for c in got[1]]
    assert checks == [int(x) for x in expect[:3]], f"checks {got[1]} expected {expect[:3]}"
    assert not after_hold(scen, got), f"results after a cycle of hold: {after_hold(scen, got)}"
    seen = found_preambles(scen, got[0], t0s, n)
    before = found_preambles(scen, without, t0s, n)
    dut._log.info(f"hold while tracking: checks {checks}, found on preambles {seen}, "
                  f"without the last hold {before}")
    assert 4 in before, f"the fifth preamble is not found even without the hold: {before}"
    assert seen == [0, 5, 6], f"found events on preambles {seen}, expected 0, 5 and 6"


def hold_scenario_at(dut, n, l, t0, hold):
    """One noiseless frame whose first prefix sample is t0 groups after reset."""
    scen, t0s = dc_hold_scenario(dut, np.random.default_rng(43), n, l, 1, t0, snr=np.inf,
                                 cfo=0.2)
    if hold:
        scen.hold[: scen.cycle_of(2 * n)] = 1
    return scen, t0s


def earliest_found(dut, n, l, hold, limit):
    """Earliest t0 at which the model finds the preamble within the bound."""
    def found_at(t0):
        scen, t0s = hold_scenario_at(dut, n, l, t0, hold)
        found, _, _ = scen.model()
        return 0 in found_preambles(scen, found, t0s, n)

    if found_at(0):
        return 0
    low, high = 0, limit
    assert found_at(high), f"N {n}: a preamble {limit} groups after reset is not found"
    while high - low > 1:
        middle = (low + high) // 2
        if found_at(middle):
            high = middle
        else:
            low = middle
    return high


@cocotb.test()
async def dc_hold_acquisition_time(dut):
    """The cost of the 2N hold from reset at every N: the earliest noiseless
    preamble after reset that is found, and its acq_found, with and without
    the hold, found by the model and confirmed on the design at that start
    and one group earlier."""
    await start(dut)
    for n in sizes(dut):
        l = n // 8
        result = {}
        for hold in (False, True):
            first = earliest_found(dut, n, l, hold, 3 * n)
            for t0 in ([first - 1] if first else []) + [first]:
                scen, t0s = hold_scenario_at(dut, n, l, t0, hold)
                got = await play(dut, scen)
                label = f"N {n} {'with' if hold else 'without'} hold, t0 {t0}"
                compare(scen, got, label)
                seen = found_preambles(scen, got[0], t0s, n)
                assert (0 in seen) == (t0 == first), f"{label}: found events {got[0]}"
                if t0 == first:
                    found = [f for f, index in zip(got[0], seen) if index == 0][0]
                    result[hold] = (t0, (found["cycle"] - BASE) / 4)
        added = result[True][1] - result[False][1]
        dut._log.info(f"N {n}: earliest preamble found at {result[False][0]} groups after "
                      f"reset without the hold and {result[True][0]} with it, acq_found "
                      f"{result[False][1]:,.0f} and {result[True][1]:,.0f} groups after reset, "
                      f"{added:,.0f} groups ({added / n:.3f} N) added")
        assert result[True][0] > result[False][0], f"N {n}: the hold costs nothing"
        assert result[True][0] <= 2 * n + 8 + n // 2, \
            f"N {n}: earliest preamble with the hold {result[True][0]} groups after reset"


def search_gear(r_i, r_q, ncode, shift=14):
    """The input stage's DC removal out of lock on every antenna's groups."""
    rate = 19 - min(shift, 6) - ncode
    out_i = np.zeros_like(r_i)
    out_q = np.zeros_like(r_q)
    acc_i = np.zeros(r_i.shape[1], dtype=np.int64)
    acc_q = np.zeros(r_q.shape[1], dtype=np.int64)
    for t in range(r_i.shape[0]):
        y_i = r_i[t] - (acc_i >> 19)
        y_q = r_q[t] - (acc_q >> 19)
        acc_i += y_i << rate
        acc_q += y_q << rate
        out_i[t] = np.clip(y_i, -32768, 32767)
        out_q[t] = np.clip(y_q, -32768, 32767)
    return out_i, out_q


@cocotb.test()
async def sweep_through_search_gear(dut):
    """The search sweep through the search gear: a DC offset of 3 to 5 % of
    full scale on every antenna from reset, removed at k 14 out of lock, and
    the 2N hold from reset. Bit-exact events, every preamble found within
    the position bound, coarse CFO within 0.05 subcarrier, no other event."""
    await start(dut)
    ants = int(dut.NUM_ANT.value)
    rng = np.random.default_rng(44)
    worst_pos, worst_cfo = {}, {}
    failures = []
    for n in sizes(dut):
        for l in (max(8, n // 32), n // 4):
            for snr in (5, 30):
                cfo = float(rng.uniform(-0.9, 0.9))
                lead = 2 * n + int(rng.integers(0, n))
                r_i, r_q, t0s = am.make_stream(n, l, 1, 2, lead, rng, snr, cfo, ants, tail=n)
                size = rng.uniform(0.03, 0.05, ants) * 32768
                angle = rng.uniform(0, 2 * np.pi, ants)
                r_i = np.clip(r_i + np.round(size * np.cos(angle)).astype(np.int64), -32768, 32767)
                r_q = np.clip(r_q + np.round(size * np.sin(angle)).astype(np.int64), -32768, 32767)
                r_i, r_q = search_gear(r_i, r_q, ncode(n))
                scen = Scenario(ants, r_i, r_q, int(rng.integers(0, 2 ** 32)))
                scen.lag[:] = n
                scen.cfg[:] = cfg_word(n, l)
                scen.thresh[:] = int(0.5 * 65536)
                scen.plateau[:] = 16
                scen.hold[: scen.cycle_of(2 * n)] = 1
                got = await play(dut, scen)
                label = f"N={n} L={l} {snr} dB cfo {cfo:+.3f}"
                differ, _, _ = mismatches(scen, got, label)
                failures += differ
                for t0 in t0s:
                    check_found(scen, got[0], t0, n, cfo, label, worst_pos, worst_cfo, failures)
                if len(got[0]) != len(t0s):
                    failures.append(f"{label}: extra found events {got[0]}")
    for n in sorted(worst_pos):
        dut._log.info("search gear N=%d worst position error %d (bound %d), worst CFO error "
                      "%.4f subcarrier (bound 0.05)", n, worst_pos[n], n // 32 + 8,
                      worst_cfo.get(n, float("nan")))
    assert not failures, f"{len(failures)} failures:\n" + "\n".join(failures)


@cocotb.test()
async def dc_pulses_in_search(dut):
    """Noise of 300 LSB rms per component on every antenna and 13 DC pulses of
    5 % of full scale on antenna 0, 3N apart, N/2 - 3N/16 to N/2 + 3N/16
    groups long, through the search gear at the reset threshold, N 256 and
    512. Bit-exact events and no preamble found."""
    await start(dut)
    ants = int(dut.NUM_ANT.value)
    rng = np.random.default_rng(47)
    failures = []
    for n in (256, 512):
        lead = 2 * n
        groups = lead + 13 * 3 * n + 2 * n
        r_i = np.round(rng.normal(0, 300, (groups, ants))).astype(np.int64)
        r_q = np.round(rng.normal(0, 300, (groups, ants))).astype(np.int64)
        angle = rng.uniform(0, 2 * np.pi)
        widths = np.round(np.linspace(5 / 16, 11 / 16, 13) * n).astype(int)
        for j, width in enumerate(widths):
            start_group = lead + 3 * n * j
            r_i[start_group:start_group + width, 0] += round(0.05 * 32768 * np.cos(angle))
            r_q[start_group:start_group + width, 0] += round(0.05 * 32768 * np.sin(angle))
        r_i, r_q = search_gear(r_i, r_q, ncode(n))
        scen = Scenario(ants, r_i, r_q, int(rng.integers(0, 2 ** 32)))
        scen.lag[:] = n
        scen.cfg[:] = cfg_word(n, n // 8)
        scen.thresh[:] = 0x4000
        scen.plateau[:] = 16
        scen.hold[: scen.cycle_of(2 * n)] = 1
        got = await play(dut, scen)
        label = f"N {n}"
        differ, _, _ = mismatches(scen, got, label)
        failures += differ
        if got[0]:
            failures.append(f"{label}: {len(got[0])} of 13 DC pulses found as preambles")
    assert not failures, f"{len(failures)} failures:\n" + "\n".join(failures)


# -----------------------------------------------------------------------------
# DC run test
# -----------------------------------------------------------------------------
FULL_SCALE = 1 << 15


def dc_change_stream(rng, n, ants, rms, level, kind):
    """Noise of rms per antenna, with offset changes on antenna 0 and without.
    Pulses are N/2 + jN/32 groups wide for j = -6 to 6 and 3N apart. Ramps
    and double steps come 6N apart with alternating sign."""
    lead = 3 * n
    count, spacing = (13, 3 * n) if kind == "pulse" else (6, 6 * n)
    total = lead + count * spacing + 3 * n
    sigma = rms / np.sqrt(2)
    noise_i = np.round(rng.normal(0, sigma, (total, ants))).astype(np.int64)
    noise_q = np.round(rng.normal(0, sigma, (total, ants))).astype(np.int64)
    offset = level * FULL_SCALE * np.exp(2j * np.pi * rng.random())
    shape = np.zeros(total, complex)
    for j in range(count):
        begin = lead + spacing * j
        t = np.arange(total - begin)
        scale = 2.0 ** (j % 4 - 3)
        if kind == "pulse":
            shape[begin:begin + n // 2 + (j - 6) * n // 32] += offset
        elif kind == "ramp":
            shape[begin:] += offset * np.minimum(t / (2 * scale * n), 1) * (-1) ** j
        else:
            second = (0.25 + 0.125 * (j % 4)) * n
            shape[begin:] += offset * (0.5 * (t >= 0) + 0.5 * (t >= second)) * (-1) ** j
    dc_i, dc_q = noise_i.copy(), noise_q.copy()
    dc_i[:, 0] += np.round(shape.real).astype(np.int64)
    dc_q[:, 0] += np.round(shape.imag).astype(np.int64)
    return (dc_i, dc_q), (noise_i, noise_q)


def search_scenario(ants, r_i, r_q, n, threshold, t_off, l=None):
    """Search from reset with the 2N hold. Antennas beyond the stream's own
    are played as zero samples."""
    pad = ((0, 0), (0, ants - r_i.shape[1]))
    scen = Scenario(ants, np.pad(r_i, pad), np.pad(r_q, pad), t_off)
    scen.lag[:] = n
    scen.cfg[:] = cfg_word(n, l or n // 8)
    scen.thresh[:] = threshold
    scen.plateau[:] = 16
    scen.hold[: scen.cycle_of(2 * n)] = 1
    return scen


# Runs that the former DC share of 1/8 kept and the run test rejects, where
# the same noise alone has no run of reportable length. The seeds were picked
# on the model for that property, and the test checks it again before the
# play.
SHARE_MISSES = (
    # kind     N     antennas  rms    level  thresholds         seed
    ("pulse",  512,  2,        300.0, 0.02,  (0x2400,),         1006),
    ("pulse",  1024, 2,        600.0, 0.05,  (0x2400,),         1006),
    ("double", 1024, 2,        300.0, 0.02,  (0x22A6, 0x2400),  1003),
    ("ramp",   256,  4,        300.0, 0.05,  (0x2400,),         1035),
)


@cocotb.test()
async def dc_runs_kept_by_share(dut):
    """Pulses, double steps and ramps through the search gear whose runs the
    former share kept: bit-exact events and no preamble found, on streams
    whose noise alone gives no run of reportable length."""
    await start(dut)
    ants = int(dut.NUM_ANT.value)
    failures = []
    played = 0
    for kind, n, case_ants, rms, level, thresholds, seed in SHARE_MISSES:
        if case_ants > ants or n > sizes(dut)[-1]:
            dut._log.info(f"{kind} N {n} {case_ants} antennas: not on this build")
            continue
        rng = np.random.default_rng(seed)
        (dc_i, dc_q), (noise_i, noise_q) = dc_change_stream(rng, n, case_ants, rms, level, kind)
        t_off = int(rng.integers(0, 2 ** 32))
        for threshold in thresholds:
            label = f"{kind} N {n} {case_ants} antennas {100 * level:.0f} % in {rms:.0f} rms " \
                    f"0x{threshold:04X}"
            gear_i, gear_q = search_gear(dc_i, dc_q, ncode(n))
            scen = search_scenario(ants, gear_i, gear_q, n, threshold, t_off)
            twin = search_scenario(ants, *search_gear(noise_i, noise_q, ncode(n)), n,
                                   threshold, t_off)

            # the stimulus itself
            alone, _, _ = twin.model(dc_rule=None)
            kept, _, _ = scen.model(dc_rule="share")
            if alone or not kept:
                failures.append(f"{label}: stimulus off its purpose, {len(alone)} runs on the "
                                f"noise alone and {len(kept)} kept by the share")
                continue
            dut._log.info(f"{label}: runs kept by the share end at groups "
                          f"{[f['index'] for f in kept]}")

            got = await play(dut, scen)
            played += 1
            differ, _, _ = mismatches(scen, got, label)
            failures += differ
            if got[0]:
                failures.append(f"{label}: {len(got[0])} preambles found on DC changes, "
                                f"at cycles {[f['cycle'] for f in got[0]]}")
    assert played, "no case runs on this build"
    assert not failures, f"{len(failures)} failures:\n" + "\n".join(failures)


def periodic_body(rng, n, amplitude):
    """Burst content of period N/2 with a zero sample sum over every half
    window, as a preamble without DC subcarrier."""
    half = amplitude * np.exp(2j * np.pi * rng.random(n // 2)) / np.sqrt(2)
    return half - half.mean()


def arithmetic_stream(rng, n, ants, amplitude):
    """Bursts in silence, 5N/4 apart, with the intent of each: DC alone
    shorter than N/2 (P zero in every group), DC alone a little longer than
    N/2 (a small nonzero P), and periodic bursts whose DC on antenna 0 sets
    the run ratio around 3/16."""
    # The first burst comes after the 2N hold from reset and its restart.
    # A gap of more than N ends every run, and the stream at N 4,096 must
    # fit the harness's 2^19 cycles.
    gap = 5 * n // 4
    parts, marks = [np.zeros((3 * n, ants), complex)], []
    position = 3 * n

    def burst(samples, intent):
        nonlocal position
        parts.append(samples)
        marks.append((position, position + samples.shape[0], intent))
        position += samples.shape[0]
        parts.append(np.zeros((gap, ants), complex))
        position += gap

    level = min(32000.0, 1.6 * amplitude) * np.exp(2j * np.pi * rng.random(ants))
    burst(np.tile(level, (n // 2, 1)), "zero Y")
    burst(np.tile(level, (n // 2 + 2, 1)), "small Y")
    body = periodic_body(rng, n, amplitude)
    power = float(np.mean(np.abs(body) ** 2))
    for ratio in (0.0, 0.05, 0.16, 0.175, 0.1875, 0.2, 0.22, 0.25):
        signal = np.tile(np.tile(body, 3)[:, None], (1, ants))
        dc = np.sqrt(ratio * ants * power / (1 - ratio))
        signal[:, 0] += dc * np.exp(2j * np.pi * rng.random())
        burst(signal, f"ratio {ratio}")
    x = np.concatenate(parts)
    r_i = np.clip(np.round(x.real), -32768, 32767).astype(np.int64)
    r_q = np.clip(np.round(x.imag), -32768, 32767).astype(np.int64)
    return r_i, r_q, marks


@cocotb.test()
async def dc_run_test_arithmetic(dut):
    """The run test's compare over the exponent range: bursts in silence at
    2 LSB to full scale, N 256 to N max, DC_SHIFT on. A zero Ymax (ACQ_THRESH
    0, P zero in every group) leaves the run reported, and runs around the
    ratio 3/16 are decided as the model decides them. Bit-exact events."""
    await start(dut)
    ants = int(dut.NUM_ANT.value)
    rng = np.random.default_rng(53)

    # the divider-free decision against the exact compare
    for xm in (2048, 2049, 3071, 4095):
        for ym in (32768, 32769, 49151, 65535):
            for ex in range(-11, 43):
                for ey in range(-15, 79):
                    assert am.dc_run_decide(xm, ex, ym, ey) == am.dc_run_exact(xm, ex, ym, ey), \
                        f"decision table differs from the compare at xm {xm} ex {ex} ym {ym} ey {ey}"

    failures = []
    exponents = {"ex": [], "ey": [], "d": []}
    both_sides = {}
    top = sizes(dut)[-1]
    for n in sizes(dut):
        amplitudes = (2.0, 3000.0) if n == 256 else (3000.0, 20000.0) if n == top else (3000.0,)
        for amplitude in amplitudes:
            for threshold in (0, 0x4000):
                r_i, r_q, marks = arithmetic_stream(rng, n, ants, amplitude)
                scen = search_scenario(ants, r_i, r_q, n, threshold, int(rng.integers(0, 2 ** 32)),
                                       l=n // 4)
                label = f"N {n} amplitude {amplitude:g} ACQ_THRESH 0x{threshold:04X}"
                e_found, _, _ = scen.model()
                x, y, (xm, ex, ym, ey) = scen.dc_terms
                e_none, _, _ = scen.model(dc_rule=None)
                got = await play(dut, scen)
                differ, _, _ = mismatches(scen, got, label)
                failures += differ

                # what each burst's run gave in the model
                for start_group, stop_group, intent in marks:
                    inside = lambda f: start_group <= f["index"] <= stop_group + n
                    runs = [f for f in e_none if inside(f)]
                    if not runs:
                        continue
                    window = runs[0]["window"]
                    kx = window[int(np.argmax(x[window]))]
                    ky = window[int(np.argmax(y[window]))]
                    reported = any(inside(f) for f in e_found)
                    exponents["ex"].append(int(ex[kx]))
                    exponents["ey"].append(int(ey[ky]))
                    if xm[kx] and ym[ky]:
                        exponents["d"].append(int(2 * ex[kx] + 8 - ey[ky]))
                    if intent == "zero Y" and threshold == 0:
                        if y[window].max() != 0 or not reported:
                            failures.append(f"{label}: {intent} burst, Ymax {y[window].max()}, "
                                            f"reported {reported}")
                    if intent.startswith("ratio") and float(intent.split()[1]) > 0.15 \
                            and amplitude > 100:
                        both_sides.setdefault((n, amplitude, threshold), set()).add(reported)
    dut._log.info(f"exponents reached: ex {min(exponents['ex'])} to {max(exponents['ex'])}, "
                  f"ey {min(exponents['ey'])} to {max(exponents['ey'])}, "
                  f"d {min(exponents['d'])} to {max(exponents['d'])}")
    one_sided = [key for key, seen in both_sides.items() if seen != {True, False}]
    if one_sided:
        failures.append(f"ratio bursts decided one way only in {one_sided}")
    if min(exponents["d"]) > -6 or max(exponents["d"]) < -2:
        failures.append(f"d reached only {min(exponents['d'])} to {max(exponents['d'])}")
    assert not failures, f"{len(failures)} failures:\n" + "\n".join(failures)


@cocotb.test()
async def dc_run_test_preambles(dut):
    """Preambles that the run test must pass, through the search gear with a
    settled offset of 4 % on every antenna, N 256 and 512, 10 and 30 dB: one
    channel on every antenna (flat and multipath), a transmitter carrier 20 dB
    below the signal on a common flat channel, and own multipath channels.
    Every preamble found and bit-exact events, and on the flat channels the
    position bound and no other event."""
    await start(dut)
    ants = int(dut.NUM_ANT.value)
    rng = np.random.default_rng(59)
    failures = []
    worst_pos, worst_cfo = {}, {}
    count = 0
    for n in (256, 512):
        for kind in ("coherent flat", "coherent multipath", "carrier", "own multipath"):
            for snr in (10, 30):
                l = n // 8
                cfo = float(rng.uniform(-0.9, 0.9))
                if kind == "coherent multipath":
                    paths = [channel.exponential_pdp(rng, l, l / 4).impulse()] * ants
                elif kind in ("coherent flat", "carrier"):
                    paths = [np.array([np.exp(2j * np.pi * rng.random())])] * ants
                else:
                    paths = [channel.exponential_pdp(rng, l, l / 4).impulse() for _ in range(ants)]
                lead = 4 * n + int(rng.integers(0, n))
                r_i, r_q, t0s = am.make_stream(n, l, 3, 2, lead, rng, snr, cfo, ants, head=2,
                                               tail=n, paths=paths)
                x = r_i + 1j * r_q
                if kind == "carrier":
                    t = np.arange(x.shape[0])
                    tone = 3000.0 * 10 ** (-20 / 20) * np.exp(2j * np.pi * (rng.random() + cfo * t / n))
                    x = x + (tone * (t >= lead))[:, None] * paths[0][0]
                x = x + 0.04 * FULL_SCALE * np.exp(2j * np.pi * rng.random(ants))
                r_i = np.clip(np.round(x.real), -32768, 32767).astype(np.int64)
                r_q = np.clip(np.round(x.imag), -32768, 32767).astype(np.int64)
                r_i, r_q = search_gear(r_i, r_q, ncode(n))
                scen = search_scenario(ants, r_i, r_q, n, 0x4000, int(rng.integers(0, 2 ** 32)), l)
                label = f"N {n} {kind} {snr} dB cfo {cfo:+.3f}"
                got = await play(dut, scen)
                differ, _, _ = mismatches(scen, got, label)
                failures += differ
                for t0 in t0s:
                    count += 1
                    if "multipath" not in kind:
                        check_found(scen, got[0], t0, n, cfo, label, worst_pos, worst_cfo,
                                    failures)
                    elif event_near(scen, got[0], t0, n // 4)[0] is None:
                        failures.append(f"{label}: preamble at {t0} not found")
                # a multipath plateau can break into several runs
                if len(got[0]) != len(t0s) and "multipath" not in kind:
                    failures.append(f"{label}: {len(got[0])} found events for {len(t0s)} preambles")
    dut._log.info(f"{count} preambles, worst position error {worst_pos}, worst CFO error {worst_cfo}")
    assert not failures, f"{len(failures)} failures:\n" + "\n".join(failures)


# -----------------------------------------------------------------------------
# Antenna measures
# -----------------------------------------------------------------------------
def antenna_stream(rng, n, l, frames, lead, cfo, gains, snrs, k_data=1):
    """Groups of antennas with their own channel gain and noise (dB against
    the unit-gain signal; None for no noise), and the true t0 list."""
    r_i, r_q, t0s = am.make_stream(n, l, k_data, frames, lead, rng, 300.0, cfo, len(gains),
                                   tail=n, paths=[np.array([g * np.exp(2j * np.pi * rng.random())])
                                                  for g in gains])
    for a, snr in enumerate(snrs):
        if snr is None:
            continue
        std = 3000.0 / np.sqrt(10 ** (snr / 10))
        for part in (r_i, r_q):
            noisy = part[:, a] + rng.normal(0, std / np.sqrt(2), part.shape[0])
            part[:, a] = np.clip(np.round(noisy), -32768, 32767)
    return r_i, r_q, t0s


def search_play(ants, r_i, r_q, n, l, t_off, thresh=0.25):
    scen = Scenario(ants, r_i, r_q, t_off)
    scen.lag[:] = n
    scen.cfg[:] = cfg_word(n, l)
    scen.thresh[:] = int(thresh * 65536)
    scen.plateau[:] = 16
    return scen


@cocotb.test()
async def antenna_lead_and_weights(dut):
    """Antennas of unequal S/N: a strong antenna beside one 20 dB noisier
    gives its own position, coarse CFO and reference, the same as with the
    strong antenna alone; a silent antenna with 20 dB less noise is left out
    and never the lead; antennas 6 to 10 dB apart are weighted; equal
    antennas keep the zero vector. Events, references and vectors are those
    of the model."""
    await start(dut)
    ants = int(dut.NUM_ANT.value)
    rng = np.random.default_rng(4107)
    refs, vectors = [], []
    cocotb.start_soon(watch_references(dut, refs, vectors))
    failures = []
    cases = [("strong and 20 dB noisier", [1.0, 1.0, 1.0, 1.0], [24.0, 4.0, 4.0, 4.0], "lead"),
             ("silent and 20 dB quieter", [1.0, 0.0, 0.0, 1.0], [12.0, 32.0, 32.0, 12.0], None),
             ("8 dB apart", [1.0, 1.0, 1.0, 1.0], [22.0, 14.0, 22.0, 14.0], "weighted"),
             ("equal", [1.0] * 4, [15.0] * 4, "zero")]
    for label, gains, snrs, mode in cases:
        for n, l in ((256, 32), (1024, 64)):
            cfo = float(rng.uniform(-0.9, 0.9))
            lead = int(rng.integers(n, 2 * n))
            r_i, r_q, t0s = antenna_stream(rng, n, l, 2, lead, cfo, gains[:ants], snrs[:ants])
            scen = search_play(ants, r_i, r_q, n, l, 2 ** 32 - lead - n)
            refs.clear()
            vectors.clear()
            got = await play(dut, scen)
            name = f"{label} N={n}"
            differ, e_found, _ = mismatches(scen, got, name)
            failures += differ
            want_refs, want_vec = expected_references(scen, with_vectors=True)
            if refs != want_refs or vectors != want_vec:
                failures.append(f"{name}: references {refs} vectors {vectors}, expected "
                                f"{want_refs} {want_vec}")
            modes = [f["mode"] for f in e_found]
            dut._log.info("%s: vectors %s, modes %s", name, vectors, modes)
            if len(e_found) != len(t0s):
                failures.append(f"{name}: {len(e_found)} found events for {len(t0s)} preambles")
            if mode is not None and any(m != ("own" if mode == "lead" else mode) for m in modes):
                failures.append(f"{name}: modes {modes}, expected {mode}")
            if label.startswith("silent"):
                quiet = [a for a in range(ants) if gains[a] == 0.0]
                if any(v[a] != aam.U_FAR for v in vectors for a in quiet):
                    failures.append(f"{name}: a silent antenna is not left out: {vectors}")
            if mode == "lead":
                # the strong antenna alone gives the same position and CFO
                alone_i, alone_q = r_i.copy(), r_q.copy()
                alone_i[:, 1:], alone_q[:, 1:] = 0, 0
                alone = search_play(ants, alone_i, alone_q, n, l, 2 ** 32 - lead - n)
                got_alone = await play(dut, alone)
                pairs = [(f["pre"], f["inc"]) for f in got[0]]
                pairs_alone = [(f["pre"], f["inc"]) for f in got_alone[0]]
                if pairs != pairs_alone:
                    failures.append(f"{name}: position and CFO {pairs}, strong antenna alone "
                                    f"{pairs_alone}")
    assert not failures, f"{len(failures)} failures:\n" + "\n".join(failures)


@cocotb.test()
async def antenna_checks_in_lock(dut):
    """While tracking: the vector of every confirmed check against the model;
    antennas 12 dB noisier than the first, at a class boundary, change the
    vector at most once in eight checks of a static channel; equal antennas at 30 to 40 dB keep the zero vector; a DC step on
    a silent antenna with 20 dB less noise never makes it the lead."""
    await start(dut)
    ants = int(dut.NUM_ANT.value)
    rng = np.random.default_rng(4307)
    refs, vectors = [], []
    cocotb.start_soon(watch_references(dut, refs, vectors))
    failures = []
    n, l = 256, 32
    lead = 3 * n // 2
    frame = 2 * (n + l)
    cases = [("12 dB noisier", dict(snrs=[24.0, 12.0, 12.0, 12.0][:ants]), None),
             ("equal 30 dB", dict(snrs=[30.0] * ants), "zero"),
             ("equal 40 dB", dict(snrs=[40.0] * ants), "zero"),
             ("DC on a silent antenna", dict(snrs=[24.0] + [44.0] * (ants - 1),
                                              gains=[1.0] + [0.0] * (ants - 1),
                                              dc=(1, lead + 3 * frame, lead + 3 * frame + n + l,
                                                  3000.0)), None)]
    for label, extra, mode in cases:
        scen, expect = tracked(dut, rng, n, n, l, 8, 0, **extra)
        refs.clear()
        vectors.clear()
        got = await play(dut, scen)
        differ, _, e_checks = mismatches(scen, got, label)
        failures += differ
        want_refs, want_vec = expected_references(scen, with_vectors=True)
        if refs != want_refs or vectors != want_vec:
            failures.append(f"{label}: references {refs} vectors {vectors}, expected "
                            f"{want_refs} {want_vec}")
        dut._log.info("%s: vectors %s", label, vectors)
        if mode == "zero" and any(any(v) for v in vectors):
            failures.append(f"{label}: vectors {vectors}, expected zero")
        changes = sum(a != b for a, b in zip(vectors, vectors[1:]))
        if label.startswith("12 dB") and changes > 1:
            failures.append(f"{label}: the vector changes on a static channel: {vectors}")
        if label.startswith("DC") and any(v[0] != 0 for v in vectors):
            failures.append(f"{label}: the live antenna is not the lead: {vectors}")
    assert not failures, f"{len(failures)} failures:\n" + "\n".join(failures)
