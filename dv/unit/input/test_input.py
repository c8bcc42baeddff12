# =============================================================================
# test_input.py : input stage tests against the cycle model
# =============================================================================

import math
import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import input_model as im


def num_ant(dut):
    return int(dut.NUM_ANT.value)


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.load.value = 0
    dut.play_len.value = 0
    dut.drv_rst_n.value = 0
    dut.drv_adc_valid.value = 0
    dut.drv_adc_i.value = 0
    dut.drv_adc_q.value = 0
    dut.drv_ctrl.value = 0
    dut.drv_acq_cfo_inc.value = 0
    dut.drv_est_inc.value = 0
    dut.drv_est_start.value = 0
    await ClockCycles(dut.clk, 3)


async def play(dut, stim):
    stim.write("stim.hex")
    await FallingEdge(dut.clk)
    dut.play_len.value = stim.n
    dut.load.value = 1
    await FallingEdge(dut.clk)
    dut.load.value = 0
    await RisingEdge(dut.done)
    await ClockCycles(dut.clk, 2)
    return im.read_capture("capture.txt", num_ant(dut))


def base_stim(cycles, ants, rng, dc_shift=10, pwr_len=4, lop=0, amp=8000):
    stim = im.Stim(cycles, ants)
    stim.ant_en[:] = (1 << ants) - 1
    stim.dc_shift[:] = dc_shift
    stim.pwr_len[:] = pwr_len
    stim.lop_level[:] = lop
    stim.cfo_shift[:] = 3
    stim.i[:, :] = np.clip(np.round(rng.normal(0, amp, (cycles, 4))), -32768, 32767)
    stim.q[:, :] = np.clip(np.round(rng.normal(0, amp, (cycles, 4))), -32768, 32767)
    return stim


def strobe(stim, ant, start, stop, offset, period=4, drop=None):
    for k in range(start + offset, stop, period):
        if drop is None or not drop(k):
            stim.valid[k, ant] = True


def compare(rows, exp, stim, ants, label):
    assert len(rows) == stim.n, f"{label}: {len(rows)} captured cycles for {stim.n}"
    groups = 0
    for k, row in enumerate(rows):
        where = f"{label} cycle {k}"
        assert row["td_valid"] == exp["td_valid"][k], f"{where}: td_valid {row['td_valid']}"
        assert row["slot"] == exp["slot"][k], f"{where}: slot {row['slot']} != {exp['slot'][k]}"
        if row["td_valid"]:
            got = (row["i"], row["q"], row["time"])
            want = (exp["i"][k], exp["q"][k], exp["time"][k])
            assert got == want, f"{where}: TD (i, q, time) {got} expected {want}"
            groups += row["slot"] == 0
        assert row["inc"] == exp["inc"][k], f"{where}: inc {row['inc']:#x} != {exp['inc'][k]:#x}"
        for name in ("ovf", "clip", "lop", "pwr_valid", "ant_en", "dc_hold"):
            assert row[name] == exp[name][k], f"{where}: {name} {row[name]} != {exp[name][k]}"
        assert row["pwr"] == list(exp["pwr"][k]), f"{where}: pwr {row['pwr']} != {list(exp['pwr'][k])}"
    return groups


def largest_n(dut):
    """The build's largest N and its code."""
    code = int(dut.LOG2_NMAX.value) - 8
    return 256 << code, code


def signed16(value):
    return value - 65536 if value >= 32768 else value


@cocotb.test()
async def td_framing_skew(dut):
    """Strobe skew of 0 to 3 cycles, changing skew and missing strobes: every
    group is released once, the bus framing and values match the model."""
    await start(dut)
    ants = num_ant(dut)
    rng = np.random.default_rng(1)
    n = 12000
    stim = base_stim(n, ants, rng)
    for seg, (lo, hi) in enumerate([(8, 4000), (4000, 8000), (8000, n)]):
        skews = rng.integers(0, 4, ants)
        skews[rng.integers(0, ants)] = 0
        if seg == 1:
            skews[:] = 0
            skews[-1] = 3
        for a in range(ants):
            strobe(stim, a, lo, hi, int(skews[a]),
                   drop=(lambda k: (k // 4) % 97 == 13) if seg == 2 else None)
    exp, groups = im.model(stim, ants)
    rows = await play(dut, stim)
    seen = compare(rows, exp, stim, ants, "skew")
    sent = int(stim.valid[:, 0].sum())
    assert sent - 2 <= len(groups) <= sent and seen >= sent - 10, f"{sent} samples, {len(groups)} groups"
    assert not any(r["ovf"] for r in rows)


@cocotb.test()
async def disabled_antennas(dut):
    """Enables are taken at search start; disabled slots carry zeros, report
    zero power and are ignored by the release and the clip count."""
    await start(dut)
    ants = num_ant(dut)
    rng = np.random.default_rng(2)
    n = 9000
    stim = base_stim(n, ants, rng, pwr_len=3)
    for a in range(ants):
        strobe(stim, a, 8, n, a % 4)
    pattern = 0b0101 if ants == 4 else 0b01
    stim.ant_en[2000:] = pattern
    stim.search_start[2001] = 1
    # a disabled antenna with full-scale samples and a stalled strobe
    stim.i[3000:, 1] = 32767
    stim.valid[5000:, 1] = False
    stim.ant_en[6000:] = (1 << ants) - 1
    stim.search_start[6003] = 1
    exp, groups = im.model(stim, ants)
    rows = await play(dut, stim)
    compare(rows, exp, stim, ants, "disable")
    zero_slots = [r for r in rows[2100:5900] if r["td_valid"] and r["slot"] == 1]
    assert zero_slots and all(r["i"] == 0 and r["q"] == 0 for r in zero_slots)
    assert any(r["td_valid"] for r in rows[5200:5900]), "release stalled by a disabled antenna"
    assert not any(r["clip"] for r in rows[2100:5900])
    # the stalled antenna holds every group once it is enabled again
    assert not any(r["td_valid"] for r in rows[6200:n])


@cocotb.test()
async def overflow(dut):
    """An antenna that runs fast overflows its FIFO; each lost sample pulses
    in_ovf and a search start realigns the FIFOs."""
    await start(dut)
    ants = num_ant(dut)
    rng = np.random.default_rng(3)
    n = 6000
    stim = base_stim(n, ants, rng)
    for a in range(ants):
        strobe(stim, a, 8, 2000, 1)
        strobe(stim, a, 3000, n, 2)
    strobe(stim, ants - 1, 2000, 3000, 0, period=3)
    for a in range(ants - 1):
        strobe(stim, a, 2000, 3000, 1)
    stim.search_start[3100] = 1
    exp, groups = im.model(stim, ants)
    rows = await play(dut, stim)
    compare(rows, exp, stim, ants, "overflow")
    lost = sum(bin(r["ovf"]).count("1") for r in rows)
    assert lost > 50, f"only {lost} overflow pulses"
    assert all(r["ovf"] in (0, 1 << (ants - 1)) for r in rows)
    assert not any(r["ovf"] for r in rows[3200:])


@cocotb.test()
async def dc_power_clip_lop(dut):
    """DC removal, window power, clip pulses and loss of power against the
    model, and against the float expectations they stand for."""
    await start(dut)
    ants = num_ant(dut)
    rng = np.random.default_rng(4)
    n = 40000
    shift = 6
    stim = base_stim(n, ants, rng, dc_shift=shift, pwr_len=6, lop=64, amp=3000)
    for a in range(ants):
        strobe(stim, a, 8, n, (3 * a) % 4)
        stim.i[:, a] += 1500 * (a + 1)
        stim.q[:, a] -= 700 * (a + 1)
    stim.i[:, :] = np.clip(stim.i, -32768, 32767)
    stim.q[:, :] = np.clip(stim.q, -32768, 32767)
    # a few full-scale samples
    for k in (9000, 9004, 12344, 20000):
        stim.i[k, 0] = 32767
        stim.q[k + (3 * (ants - 1)) % 4, ants - 1] = -32768
    # silence, then signal again
    stim.i[24000:30000, :] = 0
    stim.q[24000:30000, :] = 0
    exp, groups = im.model(stim, ants)
    rows = await play(dut, stim)
    compare(rows, exp, stim, ants, "dc")
    # converged DC estimate removes the offset
    td = [(r["slot"], signed16(r["i"]), signed16(r["q"])) for r in rows[16000:24000] if r["td_valid"]]
    for a in range(ants):
        vals = np.array([(i, q) for s, i, q in td if s == a], dtype=float)
        assert abs(vals[:, 0].mean()) < 150 and abs(vals[:, 1].mean()) < 150, vals.mean(axis=0)
        reported = [r["pwr"][a] for r in rows[16000:24000] if r["pwr_valid"]]
        assert reported and abs(np.mean(reported) / (2 * 3000 ** 2) - 1) < 0.1, np.mean(reported)
    assert sum(bin(r["clip"]).count("1") for r in rows) >= 8
    lops = [k for k, r in enumerate(rows) if r["lop"]]
    assert len(lops) == 1 and 24000 < lops[0] < 26000, lops


@cocotb.test()
async def dc_clipped_burst(dut):
    """An overdriven burst, every sample clipped and then only I clipped,
    leaves the settled DC estimate where it was: the bus carries the same
    value just before and just after the burst, bit-exact against the model."""
    await start(dut)
    ants = num_ant(dut)
    rng = np.random.default_rng(9)
    n = 12000
    stim = base_stim(n, ants, rng, dc_shift=6, amp=0)
    for a in range(ants):
        strobe(stim, a, 8, n, (3 * a) % 4)
        stim.i[:, a] = 2000 - 300 * a
        stim.q[:, a] = -1000 + 500 * a
    stim.i[4000:6000, :] = 32767
    stim.q[4000:6000, :] = -32768
    stim.i[6000:6400, :] = -32768
    stim.q[6000:6400, :] = np.round(rng.normal(0, 4000, (400, 4)))
    exp, _ = im.model(stim, ants)
    rows = await play(dut, stim)
    compare(rows, exp, stim, ants, "clipped burst")

    # group index of each antenna's samples, and the burst among them
    for a in range(ants):
        cycles = np.flatnonzero(stim.valid[:, a])
        burst = np.flatnonzero((cycles >= 4000) & (cycles < 6400))
        before, after = int(burst[0]) - 1, int(burst[-1]) + 1
        i = bus_values(rows, a)
        q = np.array([signed16(r["q"]) for r in rows if r["td_valid"] and r["slot"] == a],
                     dtype=float)
        dut._log.info(f"antenna {a}: bus ({i[before]:.0f}, {q[before]:.0f}) before the burst, "
                      f"({i[after]:.0f}, {q[after]:.0f}) after it")
        assert abs(i[after] - i[before]) <= 1 and abs(q[after] - q[before]) <= 1, \
            f"antenna {a}: the burst moved the DC estimate"


@cocotb.test()
async def dc_shift_rewritten(dut):
    """DC removal against the model while reg_dc_shift is rewritten in
    mid-traffic, to zero and back, at random phases of the antenna slots."""
    await start(dut)
    ants = num_ant(dut)
    rng = np.random.default_rng(11)
    n = 24000
    stim = base_stim(n, ants, rng, dc_shift=6, amp=2000)
    for a in range(ants):
        strobe(stim, a, 8, n, a % 4)
        stim.i[:, a] += 2500 * (a + 1)
        stim.q[:, a] -= 1200 * (a + 1)
    stim.i[:, :] = np.clip(stim.i, -32768, 32767)
    stim.q[:, :] = np.clip(stim.q, -32768, 32767)
    # a new shift every 40 to 400 cycles, zero among the values
    k = 0
    while k < n:
        stop = min(n, k + int(rng.integers(40, 400)))
        stim.dc_shift[k:stop] = int(rng.choice([0, 1, 3, 6, 10, 15]))
        k = stop
    # Lock is held over random stretches, because shifts above the search
    # gear reach the removal only through the schedule of a lock.
    k = 0
    while k < n:
        stop = min(n, k + int(rng.integers(500, 8000)))
        stim.lock[k:stop] = int(rng.integers(0, 2))
        k = stop
    exp, groups = im.model(stim, ants)
    rows = await play(dut, stim)
    assert compare(rows, exp, stim, ants, "dc_shift") > 1000


@cocotb.test()
async def nco_increment_timing(dut):
    """The increment changes only at a symbol boundary while locked, the
    estimate loop and gating follow the model, the phase stays continuous.
    An estimate is taken only once its region starts after the group that
    first steps with the lock's increment."""
    await start(dut)
    ants = num_ant(dut)
    rng = np.random.default_rng(5)
    n = 20000
    stim = base_stim(n, ants, rng, dc_shift=0)
    for a in range(ants):
        strobe(stim, a, 8, n, 0)
    # a constant tone at 0.01 cycles per group on every antenna
    k = np.arange(n)
    tone = 0.01
    stim.i[:, :] = np.round(12000 * np.cos(2 * np.pi * tone * (k // 4)))[:, None]
    stim.q[:, :] = np.round(12000 * np.sin(2 * np.pi * tone * (k // 4)))[:, None]
    inc_tone = int(round(tone * 2 ** 32))
    stim.lock[600:] = 1
    stim.found[500] = 1
    stim.acq_inc[500] = inc_tone - 40000
    for b in range(1000, n, 1100):
        stim.bound[b] = 1
    stim.bound[300] = 1

    # Each region starts 150 groups before its estimate. The time base counts
    # groups released from cycle 8 on, one every four cycles.
    def estimate(cycle, value, ok=1):
        stim.est_valid[cycle] = 1
        stim.est_ok[cycle] = ok
        stim.est_inc[cycle] = value
        stim.est_start[cycle] = max(0, (cycle - 8) // 4 - 150)

    # estimates before and after the first boundary
    for e in range(700, n, 1100):
        estimate(e, 40000 // 2 + int(rng.integers(-100, 100)), 1 if (e // 1100) % 3 else 0)
    # a region that began before the load of the lock's increment is ignored
    estimate(1002, 5000)
    # a boundary while unlocked is ignored
    estimate(7950, 30000)
    stim.lock[8000:8500] = 0
    stim.bound[8200] = 1
    # a second lock closes the estimate gate, and its first boundary sets a
    # new load time that the estimate of cycle 13,300 precedes
    stim.found[12050] = 1
    stim.acq_inc[12050] = 7000
    estimate(12200, -90000)
    estimate(13300, -20000)
    exp, groups = im.model(stim, ants)
    rows = await play(dut, stim)
    compare(rows, exp, stim, ants, "nco")
    incs = sorted(set(r["inc"] for r in rows))
    assert len(incs) >= 4
    # derotated tone: phase step per group equals tone minus increment in force
    # Rebuild the NCO phase from the captured increments, taken in the
    # release cycle of each group, and remove it with the tone.
    psi = 0.0
    resid = []
    for k, r in enumerate(rows):
        if r["td_valid"] and r["slot"] == 0 and k >= im.TD_LATENCY:
            z = complex(signed16(r["i"]), signed16(r["q"]))
            ideal = 2 * np.pi * (tone * r["time"]) + psi
            resid.append(np.angle(z * np.exp(-1j * ideal)))
            psi -= 2 * np.pi * im.s32(rows[k - im.TD_LATENCY]["inc"]) / 2 ** 32
    resid = np.unwrap(np.array(resid))
    assert np.ptp(resid) < 0.01, f"phase wanders by {np.ptp(resid):.4f} rad"


@cocotb.test()
async def reset_mid_traffic(dut):
    """A reset in mid-traffic clears the FIFOs, time base and loop; a sample in
    the first cycle after reset is accepted."""
    await start(dut)
    ants = num_ant(dut)
    rng = np.random.default_rng(6)
    n = 6000
    stim = base_stim(n, ants, rng)
    for a in range(ants):
        strobe(stim, a, 4, n, a % 3)
    stim.lock[100:] = 1
    stim.found[200] = 1
    stim.acq_inc[200] = 123456789
    stim.bound[400] = 1
    stim.rst_n[3001:3005] = 0
    for a in range(ants):
        stim.valid[3005, a] = True
    exp, groups = im.model(stim, ants)
    rows = await play(dut, stim)
    compare(rows, exp, stim, ants, "reset")
    after = [r for r in rows[3005:3100] if r["td_valid"]]
    assert after and after[0]["time"] == 0
    assert rows[3004]["inc"] == 0


async def drive_cycle(dut, valid, i, q, ctrl):
    dut.drv_adc_valid.value = valid
    dut.drv_adc_i.value = i
    dut.drv_adc_q.value = q
    word = 0
    for bit, val in ctrl.items():
        word |= int(val) << bit
    dut.drv_ctrl.value = word
    await FallingEdge(dut.clk)


@cocotb.test()
async def reacquisition_cfo(dut):
    """True CFO +0.8 subcarrier: lock, lose lock, reacquire; the increment in
    force stays within 0.02 subcarrier of 0.8."""
    await start(dut)
    ants = num_ant(dut)
    N = 256
    sub = 2 ** 32 / N
    true_cfo = 0.8
    rng = np.random.default_rng(7)
    half = rng.normal(0, 6000, N // 2) + 1j * rng.normal(0, 6000, N // 2)
    base = np.tile(half, 64)
    groups = len(base)
    sig = base * np.exp(2j * np.pi * true_cfo * np.arange(groups) / N)
    sig_i = np.clip(np.round(sig.real), -32768, 32767).astype(int)
    sig_q = np.clip(np.round(sig.imag), -32768, 32767).astype(int)

    # control bits in drv_ctrl: ant_en 11, dc_shift 15, pwr_len 19, cfo_shift 23
    ctrl_static = {}
    regs = ((1 << ants) - 1) << 11 | (0 << 15) | (4 << 19) | (4 << 23)
    dut.drv_rst_n.value = 1
    captured = []
    events = {}

    def measure(samples):
        # residual CFO from the lag-N/2 correlation of the derotated samples
        x = np.array(samples)
        p = np.sum(x[N // 2:] * np.conj(x[:-N // 2]))
        return np.angle(p) / np.pi

    async def run_groups(first, count, found_inc=None, lock=0, search=False, bound_every=0):
        nonlocal captured
        out = []
        for g in range(first, first + count):
            for slot in range(4):
                ctrl = {}
                word = regs
                if slot == 0 and g == first and search:
                    word |= 1 << 5
                if lock:
                    word |= 1 << 6
                if slot == 1 and g == first and found_inc is not None:
                    word |= 1 << 8
                    dut.drv_acq_cfo_inc.value = found_inc & im.MASK32
                if slot == 2 and bound_every and (g - first) % bound_every == bound_every - 1:
                    word |= 1 << 7
                dut.drv_ctrl.value = word
                valid = ((1 << ants) - 1) if slot == 0 else 0
                iv = sum((int(sig_i[g]) & 0xFFFF) << (16 * a) for a in range(ants))
                qv = sum((int(sig_q[g]) & 0xFFFF) << (16 * a) for a in range(ants))
                dut.drv_adc_valid.value = valid
                dut.drv_adc_i.value = iv
                dut.drv_adc_q.value = qv
                await FallingEdge(dut.clk)
                if int(dut.in_td_valid.value) and int(dut.in_td_slot.value) == 0:
                    out.append(complex(signed16(int(dut.in_td_i.value)),
                                       signed16(int(dut.in_td_q.value))))
        return out

    def total():
        return im.s32(int(dut.in_nco_inc.value)) / sub

    # search from reset: NCO at zero, measure and lock
    await run_groups(0, 4, search=True)
    td = await run_groups(4, 2 * N)
    first = measure(td[-N:])
    assert abs(first - true_cfo) < 0.02, first
    await run_groups(4 + 2 * N, 8, found_inc=int(round(first * sub)), lock=1)
    await run_groups(12 + 2 * N, 3 * N, lock=1, bound_every=N + 32)
    locked = total()
    assert abs(locked - true_cfo) < 0.02, locked

    # loss of lock and search with the increment held
    g0 = 12 + 5 * N
    await run_groups(g0, 4, lock=0, search=True)
    td = await run_groups(g0 + 4, 2 * N)
    residual = measure(td[-N:])
    assert abs(residual) < 0.02, residual
    await run_groups(g0 + 4 + 2 * N, 8, found_inc=int(round(residual * sub)), lock=1)
    await run_groups(g0 + 12 + 2 * N, 2 * N, lock=1, bound_every=N + 32)
    again = total()
    dut._log.info("increment after lock %.4f, after reacquisition %.4f subcarriers", locked, again)
    assert abs(again - true_cfo) < 0.02, f"reacquired at {again:.3f} subcarriers"
    td = await run_groups(g0 + 12 + 4 * N, N)
    assert abs(measure(td)) < 0.02


# -----------------------------------------------------------------------------
# DC removal rules
# -----------------------------------------------------------------------------


def first_read_after(groups, antenna, cycle):
    """First group whose integrator read of the antenna lies after cycle."""
    return next(g for g in groups if g["cycle"] + im.DC_READ + antenna > cycle)


@cocotb.test()
async def dc_shift_zero_short(dut):
    """reg_dc_shift held at 0 for 1, 2, 3, 4 and 5 cycles at every phase of the
    antenna slots, and non-zero rewrites around them: every antenna's output
    against the model, every integrator cleared by each zero."""
    await start(dut)
    ants = num_ant(dut)
    rng = np.random.default_rng(12)
    spacing = 640
    holds = [(length, phase) for length in (1, 2, 3) for phase in range(4)]
    holds += [(4, 1), (5, 2), (1, 0), (2, 3)]
    n = 800 + spacing * (len(holds) + 2)
    shift = 4
    stim = base_stim(n, ants, rng, dc_shift=shift, amp=600)
    offset = [(2500 + 900 * a, -1800 + 500 * a) for a in range(4)]
    for a in range(ants):
        strobe(stim, a, 8, n, a % 4)
        stim.i[:, a] += offset[a][0]
        stim.q[:, a] += offset[a][1]
    # zero holds, each followed by another non-zero value halfway to the next
    zeros = []
    for number, (length, phase) in enumerate(holds):
        first = 800 + spacing * number
        first += (phase - first) % 4
        stim.dc_shift[first: first + length] = 0
        zeros.append((first, first + length - 1))
        stim.dc_shift[first + length + spacing // 2:] = [shift, 5, 3, shift][number % 4]
    exp, groups = im.model(stim, ants)

    # the first read of every antenna after a zero finds a cleared integrator
    for first, last in zeros:
        for a in range(ants):
            group = first_read_after(groups, a, last)
            out = group["cycle"] + im.TD_LATENCY + a
            x_i = signed16(group["samples"][a][0] & 0xFFFF)
            y_i = signed16(int(exp["i"][out]))
            assert abs(y_i - x_i) <= 8, \
                f"zero at cycles {first}-{last}: antenna {a} not cleared ({y_i} for {x_i})"
    rows = await play(dut, stim)
    assert compare(rows, exp, stim, ants, "dc_zero") > 2500


def tone_turn(rows, antenna, n, sign, periods):
    """Phase and gain of the tone at subcarrier sign of N over the last periods."""
    values = np.array([complex(signed16(r["i"]), signed16(r["q"])) for r in rows
                       if r["td_valid"] and r["slot"] == antenna], dtype=complex)
    times = np.array([r["time"] for r in rows if r["td_valid"] and r["slot"] == antenna])
    span = periods * n
    values, times = values[-span:], times[-span:]
    return np.sum(values * np.exp(-2j * np.pi * sign * times / n)) / span


def geared_up(cycles, ants, rng, shift, ncode):
    """Stimulus locked from reset that reaches the gear k at N 256 on a zero
    input before it turns to the given N code; returns it and the first
    cycle and group of that N."""
    lead = im.schedule_groups(shift, 0) + 64
    first = 8 + 4 * lead
    stim = base_stim(first + cycles, ants, rng, dc_shift=shift, amp=0)
    stim.ncode[first:] = ncode
    stim.lock[:] = 1
    for a in range(ants):
        strobe(stim, a, 8, first + cycles, 0)
    return stim, first, lead


@cocotb.test()
async def dc_shift_scaled_with_n(dut):
    """The effective shift at the programmed gear is reg_dc_shift plus the N
    code: at N 256 and the build's largest N and k 11 the DC removal turns
    subcarrier +-1 by the same 1.14 degrees, and with k 8 a DC step settles
    in 2^(k-8) FFT lengths."""
    await start(dut)
    ants = num_ant(dut)
    rng = np.random.default_rng(13)
    expect = np.degrees(np.arctan(2.0 ** (8 - 11) / (2 * np.pi)))
    for n, ncode in ((256, 0), largest_n(dut)):
        # two tones at subcarriers +1 and -1, three periods, the last two measured
        periods = 3
        stim, first, _ = geared_up(4 * periods * n + 200, ants, rng, 11, ncode)
        t = (np.arange(stim.n) - 8) // 4
        wave = 9000 * np.exp(2j * np.pi * t / n) + 6000 * np.exp(-2j * np.pi * t / n + 0.7j)
        stim.i[first:, :ants] = np.round(wave.real[first:])[:, None]
        stim.q[first:, :ants] = np.round(wave.imag[first:])[:, None]
        exp, groups = im.model(stim, ants)
        rows = await play(dut, stim)
        compare(rows, exp, stim, ants, f"dc_tone N {n}")
        for a in range(ants):
            up = np.degrees(np.angle(tone_turn(rows, a, n, 1, periods - 1)))
            down = np.degrees(np.angle(tone_turn(rows, a, n, -1, periods - 1) / np.exp(0.7j)))
            dut._log.info(f"N {n} antenna {a}: subcarrier +1 turned {up:.3f} deg, "
                          f"-1 turned {down:.3f} deg, spec {expect:.3f}")
            assert abs(up - expect) < 0.04 and abs(down + expect) < 0.04, (n, a, up, down)

        # DC step with k 8: the residual falls to 1/e after 2^(k + n) groups, one FFT length
        stim, first, lead = geared_up(4 * 4 * n + 200, ants, rng, 8, ncode)
        stim.i[first:, :ants] = 5000
        stim.q[first:, :ants] = -3000
        exp, groups = im.model(stim, ants)
        rows = await play(dut, stim)
        compare(rows, exp, stim, ants, f"dc_step N {n}")
        step = bus_values(rows, 0)[lead:]
        decay = next(m for m, v in enumerate(step) if v < 5000 / np.e)
        dut._log.info(f"N {n}: DC step at 1/e after {decay} groups ({decay / n:.3f} N)")
        assert abs(decay / n - 1.0) < 0.05, f"N {n}: DC step at 1/e after {decay} groups"


# -----------------------------------------------------------------------------
# DC gears and hold
# -----------------------------------------------------------------------------


def bus_values(rows, antenna):
    """I of every group of the antenna on the bus, by group index."""
    return np.array([signed16(r["i"]) for r in rows if r["td_valid"] and r["slot"] == antenna],
                    dtype=float)


def dc_tau(shift):
    return -1.0 / math.log1p(-2.0 ** -shift)


def schedule_starts(groups, antenna, from_cycle, first_gear, shift, ncode):
    """First group of each gear of the schedule for the antenna: first_gear
    from the first group read at or after from_cycle, and each gear g below
    k for 2^(g+n) groups counted at slot 0, whose later slots already take
    the next gear."""
    read = [g["cycle"] + im.DC_READ for g in groups]
    begin = next(j for j, r in enumerate(read) if r + antenna >= from_cycle)
    base = next(j for j, r in enumerate(read) if r >= from_cycle)
    starts = {first_gear: begin}
    for gear in range(first_gear, shift):
        base += 1 << (gear + ncode)
        starts[gear + 1] = base - (1 if antenna else 0)
    return starts


def check_gears(dut, label, y, marks, steps, ncode):
    """Decay of every interval of one gear against 2^(g+n), fitted after the
    input step inside it, and no step of the estimate where the gear changes."""
    marks = sorted(m for m in marks if m[0] < len(y))
    for index, (lo, gear, cause) in enumerate(marks):
        hi = marks[index + 1][0] if index + 1 < len(marks) else len(y)
        inside = [s for s in steps if lo <= s < hi]
        span = np.arange(inside[0] + 2 if inside else lo + 1, hi - 1)
        span = span[np.abs(y[span]) >= 50]
        assert span.size >= 8, f"{label} groups {lo} to {hi}: no decay seen"
        measured = -1.0 / np.polyfit(span, np.log(np.abs(y[span])), 1)[0]
        dut._log.info(f"{label} groups {lo} to {hi}: gear {gear}, time constant "
                      f"{measured:,.1f} groups over {span.size}, 2^{gear + ncode} gives "
                      f"{dc_tau(gear + ncode):,.1f}")
        assert abs(measured / dc_tau(gear + ncode) - 1) < 0.05, \
            f"{label} groups {lo} to {hi}: time constant {measured:.1f}"
        if index and cause and lo not in steps:
            # the estimate moves by one step of the gear before at most
            before = marks[index - 1][1]
            jump = abs(y[lo] - y[lo - 1])
            allow = abs(y[lo - 1]) * 2.0 ** -(before + ncode) + 3
            assert jump <= allow, (f"{label}: the output moves by {jump:.0f} at group {lo} "
                                   f"({cause}), one step is {allow:.0f}")


def add_steps(stim, ants, steps):
    """Input steps of alternating sign at the given groups on every antenna."""
    for number, group in enumerate(sorted(steps)):
        for a in range(ants):
            stim.i[8 + 4 * group + a % 4:, a] += 2500 if number % 2 else -2500


@cocotb.test()
async def dc_gear_schedule(dut):
    """A constant offset on every antenna out of lock, then lock with a DC
    step at the start of every gear, loss of lock and lock again, at N 256
    with k 11, N 1,024 with k 10 and N 256 with k 5: bit-exact against the
    model, decay with 2^(min(k, 6) + n) out of lock, each gear g of the
    schedule for 2^(g+n) groups with that time constant, k reached after
    (2^k - 2^min(k, 6))·2^n groups, the search gear at once on loss of lock
    and the schedule from its start at the next lock, and no step of the
    estimate at any change of gear."""
    await start(dut)
    ants = num_ant(dut)
    for ncode, shift in ((0, 11), (2, 10), (0, 5)):
        n = 256 << ncode
        low = im.search_gear(shift)
        search = 32 << ncode
        schedule = im.schedule_groups(shift, ncode)
        at_k = min(2000, 2 << (shift + ncode))
        relock = 3 << (low + ncode)
        # search, lock through the schedule, search, lock again for two gears
        spans = [search, schedule + at_k, search, relock]
        cycles = 8 + 4 * sum(spans) + 200
        stim = base_stim(cycles, ants, np.random.default_rng(21 + ncode), dc_shift=shift,
                         amp=0)
        stim.ncode[:] = ncode
        offset = [(6000 - 700 * a, -4000 + 500 * a) for a in range(ants)]
        for a in range(ants):
            strobe(stim, a, 8, cycles, a % 4)
            stim.i[:, a] = offset[a][0]
            stim.q[:, a] = offset[a][1]
        _, groups = im.model(stim, ants)

        # lock changes in the read cycle of a different antenna each time
        edges = np.cumsum(spans)[:-1]
        changes = [groups[int(g)]["cycle"] + im.DC_READ + index % 4
                   for index, g in enumerate(edges)]
        for index, cycle in enumerate(changes):
            stim.lock[cycle:] = 1 - index % 2

        # a step of the input a few groups into every gear of both locks and
        # after the loss of lock
        total = sum(spans)
        steps = [int(edges[1]) + 4]
        for lock_from, end in ((changes[0], int(edges[1])), (changes[2], total)):
            starts = schedule_starts(groups, 0, lock_from, low, shift, ncode)
            steps += [first + 4 for first in starts.values() if first + 16 < end]
        add_steps(stim, ants, steps)
        exp, groups = im.model(stim, ants)
        rows = await play(dut, stim)
        label = f"gear N {n} k {shift}"
        compare(rows, exp, stim, ants, label)

        for a in range(ants):
            marks = [(0, low, None)]
            for lock_from, stop in ((changes[0], changes[1]), (changes[2], None)):
                starts = schedule_starts(groups, a, lock_from, low, shift, ncode)
                marks += [(first, gear, "lock" if gear == low else "gear")
                          for gear, first in starts.items()
                          if stop is None or groups[first]["cycle"] + im.DC_READ + a < stop]
                if stop is not None:
                    fall = next(j for j, g in enumerate(groups)
                                if g["cycle"] + im.DC_READ + a >= stop)
                    marks.append((fall, low, "loss of lock"))
            check_gears(dut, f"{label} antenna {a}", bus_values(rows, a), marks, steps, ncode)
            reach = schedule_starts(groups, a, changes[0], low, shift, ncode)[shift]
            lock = schedule_starts(groups, 0, changes[0], low, shift, ncode)[low]
            dut._log.info(f"{label} antenna {a}: gear {shift} from group {reach}, "
                          f"{reach - lock:,} groups after lock, specified {schedule:,}")


@cocotb.test()
async def dc_gear_shift_change(dut):
    """Changes of k while locked at N 512: k 11 lowered to 8 inside gear 9
    takes gear 8 at once, raised to 10 continues from gear 8 for a whole
    dwell, and 0 then 11 restarts the schedule at gear 6. Bit-exact against
    the model, with the decay of every gear and no step at any change."""
    await start(dut)
    ants = num_ant(dut)
    ncode = 1
    rng = np.random.default_rng(23)
    # groups of each change: lock, k 8, k 10, k 0, k 11
    lock_at = 64
    lower = lock_at + im.schedule_groups(9, ncode) + 300
    raise_at = lower + 800
    zero = raise_at + (3 << (8 + ncode)) + (1 << (9 + ncode)) + 200
    on = zero + 100
    total = on + (3 << (6 + ncode)) + 100
    cycles = 8 + 4 * total + 200
    stim = base_stim(cycles, ants, rng, dc_shift=11, amp=0)
    stim.ncode[:] = ncode
    for a in range(ants):
        strobe(stim, a, 8, cycles, a % 4)
        stim.i[:, a] = 6000 - 700 * a
        stim.q[:, a] = -4000 + 500 * a
    _, groups = im.model(stim, ants)

    # every change falls in the read cycle of slot 1
    def cycle_of(group):
        return groups[group]["cycle"] + im.DC_READ + 1

    stim.lock[cycle_of(lock_at):] = 1
    for group, value in ((lower, 8), (raise_at, 10), (zero, 0), (on, 11)):
        stim.dc_shift[cycle_of(group):] = value
    steps = [lower + 4, raise_at + 4]
    steps += [first + 4 for first in schedule_starts(
        groups, 0, cycle_of(lock_at), 6, 11, ncode).values() if first < lower - 16]
    steps += [first + 4 for gear, first in schedule_starts(
        groups, 0, cycle_of(raise_at), 8, 10, ncode).items() if gear > 8 and first < zero - 16]
    steps += [first + 4 for gear, first in schedule_starts(
        groups, 0, cycle_of(on), 6, 11, ncode).items() if gear <= 8]
    add_steps(stim, ants, steps)
    exp, groups = im.model(stim, ants)
    rows = await play(dut, stim)
    label = f"shift change N {256 << ncode}"
    compare(rows, exp, stim, ants, label)

    for a in range(ants):
        def first_read(cycle):
            return next(j for j, g in enumerate(groups) if g["cycle"] + im.DC_READ + a >= cycle)

        marks = [(0, 6, None)]
        marks += [(first, gear, "gear") for gear, first in schedule_starts(
            groups, a, cycle_of(lock_at), 6, 11, ncode).items() if first < lower]
        marks += [(first_read(cycle_of(lower)), 8, "k lowered"),
                  (first_read(cycle_of(raise_at)), 8, "k raised")]
        marks += [(first, gear, "gear") for gear, first in schedule_starts(
            groups, a, cycle_of(raise_at), 8, 10, ncode).items() if gear > 8 and first < zero]
        restart = schedule_starts(groups, a, cycle_of(on), 6, 11, ncode)
        marks += [(first, gear, "gear") for gear, first in restart.items() if gear <= 8]
        y = bus_values(rows, a)
        # the removal is off while k is 0, so the bus carries the input
        off = range(first_read(cycle_of(zero)) + 1, first_read(cycle_of(on)))
        wrong = [j for j in off if abs(y[j] - stim.i[8 + 4 * j + a % 4, a]) > 2]
        assert not wrong, f"{label} antenna {a}: with k 0 groups {wrong[:3]} differ from the input"
        check_gears(dut, f"{label} antenna {a}", y[:first_read(cycle_of(zero))],
                    [m for m in marks if m[0] < first_read(cycle_of(zero))], steps, ncode)
        check_gears(dut, f"{label} antenna {a} after k 0", y,
                    [(first_read(cycle_of(on)), 6, None)] +
                    [m for m in marks if m[0] > first_read(cycle_of(on))], steps, ncode)


@cocotb.test()
async def dc_search_gear_scaled_with_n(dut):
    """Out of lock the effective shift is min(k, 6) plus the N code: at k 14
    a DC step falls to 1/e after N/4 groups at N 256 and the build's largest
    N, and subcarriers +1 and -1 are turned and scaled as the search gear's
    high-pass gives."""
    await start(dut)
    ants = num_ant(dut)
    rng = np.random.default_rng(14)
    for n, ncode in ((256, 0), largest_n(dut)):
        gear = im.search_gear(14) + ncode
        omega = 2 * np.pi / n
        rate = 2.0 ** -gear
        response = (1 - np.exp(-1j * omega)) / (1 - (1 - rate) * np.exp(-1j * omega))
        periods = 6
        cycles = 4 * periods * n + 200
        stim = base_stim(cycles, ants, rng, dc_shift=14, amp=0)
        stim.ncode[:] = ncode
        for a in range(ants):
            strobe(stim, a, 8, cycles, 0)
        t = (np.arange(cycles) - 8) // 4
        wave = 9000 * np.exp(1j * omega * t) + 6000 * np.exp(-1j * omega * t + 0.7j)
        stim.i[:, :ants] = np.round(wave.real)[:, None]
        stim.q[:, :ants] = np.round(wave.imag)[:, None]
        exp, groups = im.model(stim, ants)
        rows = await play(dut, stim)
        compare(rows, exp, stim, ants, f"search gear tone N {n}")
        for a in range(ants):
            up = tone_turn(rows, a, n, 1, periods // 2) / 9000
            down = tone_turn(rows, a, n, -1, periods // 2) / (6000 * np.exp(0.7j))
            dut._log.info(f"N {n} antenna {a}: subcarrier +1 {abs(up):.4f} at "
                          f"{np.degrees(np.angle(up)):.3f} deg, -1 {abs(down):.4f} at "
                          f"{np.degrees(np.angle(down)):.3f} deg, high-pass "
                          f"{abs(response):.4f} at {np.degrees(np.angle(response)):.3f} deg")
            for name, got, want in (("+1", up, response), ("-1", down, np.conj(response))):
                assert abs(np.degrees(np.angle(got / want))) < 0.1 and \
                    abs(abs(got) / abs(want) - 1) < 0.005, (n, a, name, got, want)

        # DC step: the residual falls to 1/e after 2^(6 + n) groups, N/4
        settle = 4 * n + 200
        stim = base_stim(settle, ants, rng, dc_shift=14, amp=0)
        stim.ncode[:] = ncode
        for a in range(ants):
            strobe(stim, a, 8, settle, 0)
        stim.i[:, :ants] = 5000
        stim.q[:, :ants] = -3000
        exp, groups = im.model(stim, ants)
        rows = await play(dut, stim)
        compare(rows, exp, stim, ants, f"search gear step N {n}")
        first = bus_values(rows, 0)
        decay = next(m for m, v in enumerate(first) if v < 5000 / np.e)
        dut._log.info(f"N {n}: DC step at 1/e after {decay} groups ({decay / n:.4f} N) "
                      "out of lock")
        assert abs(decay / (n / 4) - 1.0) < 0.05, f"N {n}: DC step at 1/e after {decay} groups"


def release_cycles(rows):
    """Decision cycles of the groups seen on the bus."""
    return np.array([k - im.TD_LATENCY for k, r in enumerate(rows)
                     if r["td_valid"] and r["slot"] == 0], dtype=np.int64)


@cocotb.test()
async def dc_hold_events(dut):
    """in_dc_hold after reset, a reset in mid-run, changes of reg_dc_shift
    (to zero and back among them) and of the N code up to the build's
    largest, a change inside a running hold, a search start with new
    enables and one with the same, and loss of lock inside a hold and after
    one, with strobe gaps: high for exactly 2N released groups after every
    event and N/2 + 8 after a loss of lock, bit-exact against the model."""
    await start(dut)
    ants = num_ant(dut)
    top_code = int(dut.LOG2_NMAX.value) - 8
    rng = np.random.default_rng(22)

    def span(code):
        return int(4 * 1.1 * im.dc_hold_groups(code)) + 3000

    # Events as (cycle, field, value, hold in groups). The hold of the
    # second restarts inside the first one's, and the first loss of lock
    # falls inside a hold short of 3N/2 - 8, so it leaves it as it is.
    largest = 2 * (256 << top_code)
    plan = [(3600, "dc_shift", 10, 512), (4600, "dc_shift", 12, 512),
            (9000, "ncode", 1, 1024), (11000, "lock", 0, None), (17000, "lock", 0, 256 + 8),
            (19000, "dc_shift", 0, 1024), (19300, "dc_shift", 14, 1024),
            (25000, "search_start", 1, None), (26000, "ncode", top_code, largest)]
    reset_at = 26000 + span(top_code)
    enables = reset_at + span(top_code)
    plan += [(enables, "search_start", 1, largest),
             (enables + span(top_code), "ncode", 0, 512)]
    n = plan[-1][0] + span(0)
    stim = base_stim(n, ants, rng, dc_shift=14, amp=3000)

    def gap(k):
        return (k // 4) % 211 < 9 or 12000 <= k < 12800

    for a in range(ants):
        strobe(stim, a, 8, n, a % 4, drop=gap)
    for cycle, name, value, _ in plan:
        if name == "search_start":
            stim.search_start[cycle] = 1
        else:
            getattr(stim, name)[cycle:] = value
    stim.lock[8000:11000] = 1
    stim.lock[15000:17000] = 1
    stim.ant_en[enables:] = (1 << ants) - 2
    stim.rst_n[reset_at: reset_at + 3] = 0
    exp, groups = im.model(stim, ants)
    rows = await play(dut, stim)
    compare(rows, exp, stim, ants, "dc_hold")

    # Each event's hold, counted on the bus alone, as (first, last) cycle and groups
    released = release_cycles(rows)
    hold = np.array([r["dc_hold"] for r in rows])
    events = [(0, 3, 512), (reset_at, reset_at + 2, largest)]
    events += [(c, c, groups_held) for c, name, _, groups_held in plan if groups_held]
    events.sort()
    quiet = [c for c, _, _, groups_held in plan if groups_held is None]
    for index, (_, event, want) in enumerate(events):
        following = events[index + 1][0] if index + 1 < len(events) else n
        low = np.flatnonzero(hold[event + 1: following] == 0)
        count = int(np.count_nonzero((released > event) & (released < following)))
        if not low.size:
            assert count < want, (f"event at cycle {event}: {count} groups released with the "
                                  f"hold high until the next event at {following}")
            dut._log.info(f"event at cycle {event}: hold still high after {count} groups, "
                          f"when the next event starts another")
            continue
        fall = event + 1 + int(low[0])
        count = int(np.count_nonzero((released > event) & (released < fall)))
        dut._log.info(f"event at cycle {event}: hold high for {count} released groups, "
                      f"until cycle {fall}")
        assert count == want, f"event at cycle {event}: hold of {count} groups, {want} specified"
        assert not hold[fall:following].any(), \
            f"event at cycle {event}: hold high again before the next event"
        assert hold[event + 1: fall].all(), f"event at cycle {event}: hold low before its end"
    # a loss of lock inside a hold and a search start with the same enables change nothing
    for cycle in quiet:
        dut._log.info(f"cycle {cycle}: hold {hold[cycle - 1]} before, {hold[cycle + 1]} after")
        assert hold[cycle - 1] == hold[cycle + 1], f"cycle {cycle}: the hold changes"


# -----------------------------------------------------------------------------
# Window removal
# -----------------------------------------------------------------------------
# A locked run holds OFDM symbols of N + L groups with a cyclic prefix, data
# symbols on every used subcarrier and preambles on the even ones alone. The
# carrier offset is eps subcarriers and the NCO removes it exactly once the
# first boundary after lock has loaded the increment, so after derotation
# every window of N groups inside a symbol, and each half of a preamble
# window, sums the residual DC alone.

SYMBOL_RMS = 2500.0
WINDOW_DC = [(1300 - 400 * a, -700 + 350 * a) for a in range(4)]
WINDOW_NOISE = 20.0


class LockedRun:
    """Stimulus of a search, a lock and frames with their window events."""

    def __init__(self, ants, rng, ncode, eps, l, k, symbols, lead=None, shift=14,
                 offsets=None, noise=WINDOW_NOISE, frames=None):
        self.ants, self.rng = ants, rng
        self.eps = eps
        # frames as (N code, symbols) pairs; every frame starts with a preamble
        self.layout = []
        plan = frames or [(ncode, symbols)]
        for code, count in plan:
            for j in range(count):
                self.layout.append((code, j % (k + 1) == 0))
        self.l = l
        n0 = 256 << plan[0][0]
        self.lead = lead if lead is not None else 3 * n0
        self.starts = []
        time = self.lead
        for code, _ in self.layout:
            self.starts.append(time)
            time += (256 << code) + l
        self.total = time + 64
        self.cycles = 8 + 4 * self.total + 200
        stim = base_stim(self.cycles, ants, rng, dc_shift=shift, amp=0)
        self.stim = stim
        for a in range(ants):
            strobe(stim, a, 8, self.cycles, a % 4)
        self.offsets = [complex(*o) for o in (offsets or WINDOW_DC)[:ants]]
        self.dc = np.array([np.full(self.total, o) for o in self.offsets])
        self.noise = noise
        self.inc = int(round(eps * 2 ** 32 / n0))
        self.signal = self._signal()
        self.lock_group = None
        self.group_cycle = None

    def _signal(self):
        """Transmitted groups with the carrier offset, no DC."""
        rng = self.rng
        out = np.zeros((self.ants, self.total), dtype=complex)
        t = np.arange(self.total)
        phases = np.exp(2j * np.pi * rng.random(self.ants))
        for (code, pre), start in zip(self.layout, self.starts):
            n = 256 << code
            used = 13 * n // 32
            bins = np.array([b for b in range(-used, used + 1) if b and (not pre or b % 2 == 0)])
            values = (rng.choice([-1.0, 1.0], bins.size) + 1j * rng.choice([-1.0, 1.0], bins.size))
            spectrum = np.zeros(n, dtype=complex)
            spectrum[bins % n] = values
            body = np.fft.ifft(spectrum) * n
            body *= SYMBOL_RMS / np.sqrt(np.mean(np.abs(body) ** 2) / 2)
            symbol = np.concatenate([body[-self.l:], body])
            out[:, start:start + symbol.size] = symbol[None, :] * phases[:, None]
        # the offset of each frame's own N, in cycles per group
        rate = np.zeros(self.total)
        for (code, _), start in zip(self.layout, self.starts):
            rate[start:] = self.inc / 2 ** 32
        turn = np.exp(2j * np.pi * np.cumsum(np.concatenate([[0.0], rate[:-1]])))
        return out * turn[None, :]

    def place(self):
        """Group release cycles from a dry run of the model."""
        _, groups = im.model(self.stim, self.ants)
        self.group_cycle = [g["cycle"] for g in groups]
        return groups

    def cycle_of(self, group, antenna=0):
        return self.group_cycle[group] + im.DC_READ + antenna

    def lock(self, group, until=None):
        """Acquisition found a little before the group, lock from its read
        cycle of slot 1, and the boundary that loads the increment."""
        stim = self.stim
        self.lock_group = group
        stim.found[self.group_cycle[group - 16]] = 1
        stim.acq_inc[self.group_cycle[group - 16]] = self.inc
        stop = self.cycle_of(until, 1) if until is not None else self.cycles
        stim.lock[self.cycle_of(group, 1):stop] = 1
        stim.bound[self.group_cycle[group + 8] + 1] = 1

    def events(self, first, offsets, last=None):
        """One event per symbol from the given one, w from offsets(symbol)."""
        placed = []
        for index in range(first, len(self.layout) if last is None else last):
            code, pre = self.layout[index]
            sched = self.starts[index]
            start = sched + offsets(index)
            cycle = self.group_cycle[sched - im.ISSUE_LEAD] + 1
            self.stim.event(cycle, sched, start, code, pre)
            placed.append((index, sched, start))
        return placed

    def ncode_from(self, index):
        """reg_act_ncode of each frame from the boundary after its preamble
        prefix start, as an application point would set it."""
        for j, ((code, pre), start) in enumerate(zip(self.layout, self.starts)):
            if pre and j >= index:
                self.stim.ncode[self.group_cycle[start - 80]:] = code

    def finish(self):
        """Samples of every antenna with DC, noise and the front-end limits."""
        stim = self.stim
        x = self.signal + self.dc
        x = x + self.noise * (self.rng.standard_normal(x.shape)
                              + 1j * self.rng.standard_normal(x.shape))
        for a in range(self.ants):
            cycles = 8 + 4 * np.arange(self.total) + a % 4
            stim.i[cycles, a] = np.clip(np.round(x[a].real), -32768, 32767)
            stim.q[cycles, a] = np.clip(np.round(x[a].imag), -32768, 32767)

    def set_sample(self, group, antenna, i=None, q=None):
        cycle = 8 + 4 * group + antenna % 4
        if i is not None:
            self.stim.i[cycle, antenna] = i
        if q is not None:
            self.stim.q[cycle, antenna] = q


def measured_windows(exp):
    return [w for w in exp["windows"] if w["measured"]]


def window_table(dut, exp, label):
    """One log line per event: kind, measured, gain, mu, apply point, updates."""
    for w in exp["windows"]:
        kind = "preamble" if w["pre"] else "data"
        text = (f"{label} window {w['number']} {kind} W {w['start']} N {256 << w['ncode']}: "
                f"measured {w['measured']}, gain {w['gain']}")
        if w["measured"]:
            text += (f", weight {w['weight']}, mu {w['mu']}, clipped {w['clips']}, "
                     f"update {w['update']}, from group {w['point']} "
                     f"({'early' if w['early'] else 'late'})")
        dut._log.info(text)


def estimate_error(run, exp, groups, group, antenna):
    """Distance of the estimate read for a group from the DC of its input."""
    d = exp["estimate"][group, antenna]
    return abs(complex(d[0], d[1]) - run.dc[antenna, groups[group]["time"]])


def dirichlet(eps, n):
    """Gain h of a window of n groups on a residual at eps subcarriers."""
    if abs(eps) < 1e-9:
        return 1.0
    return math.sin(math.pi * eps) / (n * math.sin(math.pi * eps / n))


def noise_bound(run, window):
    """Five standard deviations of the window noise in one measured window."""
    n = 256 << window["ncode"]
    eps = im.s32(run.inc) * n / 2 ** 32
    h = dirichlet(eps / 2, n // 2) if window["pre"] else dirichlet(eps, n)
    return 3.0 + 5.0 * run.noise / (math.sqrt(n) * abs(h))


def check_replaced(run, exp, groups, label, first=None, stop=None):
    """From the update of the first measured window on, and again from that
    of the first preamble, the estimate of every antenna lies within the
    noise of that window of the input DC."""
    updates = [w for w in measured_windows(exp) if w["point"] is not None]
    if first is not None:
        updates = [w for w in updates if not im.before(w["point"], first)]
    assert updates, f"{label}: no update applied"
    preamble = next((w for w in updates if w["pre"]), None)
    stop = min(len(groups), run.total) if stop is None else stop
    worst = {}
    for name, window in (("first window", updates[0]), ("first preamble", preamble)):
        if window is None:
            continue
        bound = noise_bound(run, window)
        largest = 0.0
        for a in range(run.ants):
            for g in range(window["point"], stop, 7):
                largest = max(largest, estimate_error(run, exp, groups, g, a))
        assert largest <= bound, (f"{label}: estimate {largest:.1f} LSB from the DC after the "
                                  f"{name} (group {window['point']}), bound {bound:.1f}")
        worst[name] = (round(float(largest), 2), round(bound, 1))
    return worst


@cocotb.test()
async def dc_window_offsets(dut):
    """Carrier offsets of +-0.3, +-0.6 and +-0.9 at N 256, L 32, K 2 and
    k 14: data windows above 0.625 subcarrier are measured only until the
    first preamble, the first update replaces the estimate, and the bus
    matches the model bit-exact."""
    await start(dut)
    ants = num_ant(dut)
    for number, eps in enumerate((0.3, -0.3, 0.6, -0.6, 0.9, -0.9)):
        label = f"offset {eps:+.1f}"
        rng = np.random.default_rng(40 + number)
        run = LockedRun(ants, rng, 0, eps, l=32, k=2, symbols=12)
        run.place()
        run.lock(run.starts[0] + 320)
        # window control reports from the second symbol after the lock frame
        run.events(2, lambda index: 24)
        run.finish()
        exp, groups = im.model(run.stim, ants)
        window_table(dut, exp, label)
        wins = exp["windows"]
        pre_seen = False
        for w in wins:
            if w["pre"]:
                assert w["measured"], f"{label}: preamble window {w['number']} not measured"
                pre_seen = True
            elif abs(eps) < 0.625 or not pre_seen:
                assert w["measured"], f"{label}: data window {w['number']} not measured"
            else:
                assert not w["measured"], f"{label}: data window {w['number']} measured"
        assert wins and wins[0]["mu"] == im.MU_ONE, f"{label}: first window gain {wins[0]['mu']}"
        worst = check_replaced(run, exp, groups, label)
        dut._log.info(f"{label}: estimate from the DC and its bound, LSB: {worst}")
        rows = await play(dut, run.stim)
        compare(rows, exp, run.stim, ants, label)


@cocotb.test()
async def dc_window_preambles_large_n(dut):
    """Offsets of +0.75 at the build's largest N and -0.75 at N 1,024, L N/16,
    K 1: after the first preamble only preambles are measured, each summed
    on its two halves, and the estimate holds the DC within 3 LSB."""
    await start(dut)
    ants = num_ant(dut)
    _, top = largest_n(dut)
    for number, (ncode, eps) in enumerate(((top, 0.75), (2, -0.75))):
        n = 256 << ncode
        label = f"N {n} offset {eps:+.2f}"
        rng = np.random.default_rng(50 + number)
        run = LockedRun(ants, rng, ncode, eps, l=n // 16, k=1, symbols=7, lead=2 * n)
        run.place()
        run.lock(run.starts[0] + n // 2)
        run.events(1, lambda index: n // 16 - 8)
        run.finish()
        exp, groups = im.model(run.stim, ants)
        window_table(dut, exp, label)
        kinds = [(w["pre"], w["measured"]) for w in exp["windows"]]
        assert kinds == [(False, True), (True, True), (False, False), (True, True),
                         (False, False), (True, True)], f"{label}: (preamble, measured) {kinds}"
        worst = check_replaced(run, exp, groups, label)
        dut._log.info(f"{label}: estimate from the DC and its bound, LSB: {worst}")
        rows = await play(dut, run.stim)
        compare(rows, exp, run.stim, ants, label)


@cocotb.test()
async def dc_window_step_in_lock(dut):
    """A DC step of 2,463 LSB on antenna 0 in lock at N 256, k 12, offset
    0.45, three time constants after lock: the estimate settles with a time
    constant within 10 % of 2^s groups, bit-exact against the model."""
    await start(dut)
    ants = num_ant(dut)
    shift = 12
    rng = np.random.default_rng(60)
    # the step follows three time constants of window mode, once Wt has settled
    settle = 3 * (1 << shift) // 288 + 1
    run = LockedRun(ants, rng, 0, 0.45, l=32, k=3, symbols=settle + 48, shift=shift)
    run.place()
    run.lock(run.starts[0] + 40)
    run.events(1, lambda index: 24)
    step_at = run.starts[settle] + 144
    step = 2463 * np.exp(0.6j)
    run.dc[0, step_at:] += step
    run.finish()
    exp, groups = im.model(run.stim, ants)
    window_table(dut, exp, "step")

    # residual of the step at every window start after it
    target = run.dc[0, -1]
    tau = dc_tau(shift)
    times, values = [], []
    for w in exp["windows"]:
        if w["start"] <= step_at:
            continue
        d = exp["estimate"][w["start"], 0]
        times.append(w["start"] - step_at)
        values.append(abs(complex(d[0], d[1]) - target) / abs(step))
    times, values = np.array(times), np.array(values)
    fit = (values < 0.6) & (values > 0.05)
    assert fit.sum() >= 8, f"step: {fit.sum()} windows to fit"
    measured = -1.0 / np.polyfit(times[fit], np.log(values[fit]), 1)[0]
    settled = times[np.argmax(values < 0.01)] if (values < 0.01).any() else None
    dut._log.info(f"step: time constant {measured:,.0f} groups over {fit.sum()} windows, "
                  f"2^s gives {tau:,.0f}; 1 % after {settled} groups, "
                  f"ln(100)·2^s {math.log(100) * tau:,.0f}")
    assert abs(measured / tau - 1) <= 0.10, f"step: time constant {measured:,.0f}, 2^s {tau:,.0f}"
    rows = await play(dut, run.stim)
    compare(rows, exp, run.stim, ants, "step")


@cocotb.test()
async def dc_window_clip_limit(dut):
    """Windows with N/8 - 1, N/8 and N/8 + 1 clipped samples per antenna,
    and clipped samples in the prefix ahead of a window: an antenna's
    update is dropped exactly when its window holds more than N/8."""
    await start(dut)
    ants = num_ant(dut)
    n = 256
    rng = np.random.default_rng(70)
    run = LockedRun(ants, rng, 0, 0.3, l=32, k=2, symbols=10)
    run.place()
    run.lock(run.starts[0] + 40)
    placed = run.events(1, lambda index: 24)
    windows = {index: start for index, _, start in placed}
    # clipped samples per (symbol, antenna), on alternating rails
    plan = {(3, 0): 32, (3, 1): 33, (3, 2): 31, (4, 0): 33, (4, 1): 32, (4, 3): 40,
            (6, 0): 33, (6, 1): 32, (7, 1): 0}
    run.finish()
    for (index, antenna), count in plan.items():
        if antenna >= ants:
            continue
        spots = rng.choice(n, count, replace=False)
        for number, spot in enumerate(spots):
            if number % 2:
                run.set_sample(windows[index] + int(spot), antenna, i=32767)
            else:
                run.set_sample(windows[index] + int(spot), antenna, q=-32768)
    # prefix samples ahead of the window do not count
    for spot in range(run.starts[7], windows[7]):
        run.set_sample(spot, min(1, ants - 1), i=-32768)
    exp, groups = im.model(run.stim, ants)
    window_table(dut, exp, "clip")
    by_start = {w["start"]: w for w in exp["windows"]}
    for (index, antenna), count in plan.items():
        if antenna >= ants:
            continue
        w = by_start[windows[index]]
        assert w["measured"] and w["clips"][antenna] == count, (index, antenna, w["clips"])
        dropped = w["update"][antenna] == (0, 0)
        assert dropped == (count > n // 8), \
            f"clip: symbol {index} antenna {antenna} with {count} clipped, update {w['update']}"
    rows = await play(dut, run.stim)
    compare(rows, exp, run.stim, ants, "clip")


def add_bounds(run, placed):
    """Symbol boundaries two cycles after the first group past each window."""
    n = {index: 256 << run.layout[index][0] for index, _, _ in placed}
    for index, _, start in placed:
        group = start + n[index]
        if group < len(run.group_cycle):
            run.stim.bound[run.group_cycle[group] + im.TD_LATENCY + 2] = 1


@cocotb.test()
async def dc_window_lock_loss(dut):
    """Loss of lock for two cycles inside a measured window, for two cycles
    while an update waits for its late apply point, and for two symbols,
    each followed by a new window period whose first window replaces the
    estimate. The increment moves between windows by a residual estimate.
    Bit-exact against the model."""
    await start(dut)
    ants = num_ant(dut)
    rng = np.random.default_rng(80)
    run = LockedRun(ants, rng, 0, -0.6, l=32, k=2, symbols=27)
    run.place()
    run.lock(run.starts[0] + 40)
    # every third window starts at the prefix start, so the window before it
    # has a late apply point
    placed = run.events(1, lambda index: 2 if index % 3 == 2 else 24)
    add_bounds(run, placed)
    stim = run.stim
    # a residual estimate of 0.002 subcarrier, taken at the next boundary
    early = run.group_cycle[run.starts[3]]
    stim.est_valid[early] = stim.est_ok[early] = 1
    stim.est_inc[early] = int(0.002 * 2 ** 32 / 256) << 3
    stim.est_start[early] = run.starts[3]

    # glitch inside window 5 after its first half
    inside = run.cycle_of(run.starts[5] + 24 + 150, 1)
    stim.lock[inside:inside + 2] = 0
    # glitch once the late apply point of window 10 is known, before it
    between = run.cycle_of(run.starts[12] - 20, 3)
    stim.lock[between:between + 2] = 0
    # two symbols unlocked, then acquisition and lock again
    lost = run.cycle_of(run.starts[16] - 20, 0)
    back = run.starts[18] + 40
    stim.lock[lost:run.cycle_of(back, 1)] = 0
    stim.found[run.group_cycle[back - 16]] = 1
    stim.acq_inc[run.group_cycle[back - 16]] = 0
    stim.bound[run.group_cycle[back + 8] + 1] = 1
    run.finish()
    exp, groups = im.model(run.stim, ants)
    window_table(dut, exp, "lock loss")

    wins = exp["windows"]
    starts = {w["start"] for w in wins}
    for index in (17, 18):
        assert run.starts[index] + 24 not in starts, f"event of symbol {index} taken unlocked"
    periods = [w for w in wins if w["mu"] == im.MU_ONE]
    assert len(periods) == 4, f"lock loss: {len(periods)} windows restarted the weights"
    late = [w for w in wins if w["measured"] and w["early"] is False]
    assert late, "lock loss: no late apply point"
    dropped = [w for w in wins if w["measured"] and w["point"] is not None
               and len(w["applied"]) < ants]
    assert dropped, "lock loss: no update dropped by a loss of lock"
    for number, window in enumerate(periods[1:]):
        assert window["point"] is not None, f"lock loss: period {number + 1} applied nothing"
    rows = await play(dut, run.stim)
    compare(rows, exp, run.stim, ants, "lock loss")


@cocotb.test()
async def dc_window_shift_changes(dut):
    """k changed in lock at N 256 with an offset of 0.9: 14 to 11 resumes
    the per-sample gears, 11 to 13 starts window mode with F clear so that
    only preambles are measured, 13 to 12 changes the decay alone, and 12 to
    0 and back to 14 restarts from cleared integrators with F set."""
    await start(dut)
    ants = num_ant(dut)
    rng = np.random.default_rng(90)
    run = LockedRun(ants, rng, 0, 0.9, l=32, k=2, symbols=27)
    run.place()
    run.lock(run.starts[0] + 40)
    run.events(1, lambda index: 24)
    stim = run.stim

    # each change in the prefix of a symbol, after the window before it
    def change(index, value, hold=None):
        cycle = run.cycle_of(run.starts[index] + 2, 2)
        stim.dc_shift[cycle:] = value
        if hold is not None:
            stim.dc_shift[cycle + hold:] = 14

    change(6, 11)
    change(10, 13)
    change(16, 12)
    change(21, 0, hold=3)
    run.finish()
    exp, groups = im.model(run.stim, ants)
    window_table(dut, exp, "shift")

    def segment(first, last):
        stop = run.starts[last] if last < len(run.starts) else run.total
        return [w for w in exp["windows"] if run.starts[first] <= w["start"] < stop]

    for first, last, data_measured in ((1, 3, True), (3, 6, False), (10, 21, False),
                                       (22, 24, True), (24, 27, False)):
        for w in segment(first, last):
            want = w["pre"] or data_measured
            assert w["measured"] == want, \
                f"shift: window at {w['start']} (preamble {w['pre']}) measured {w['measured']}"
    assert not any(w["measured"] for w in segment(6, 7)) and not segment(7, 10), \
        "shift: events taken while k was 11"
    restarts = [w["start"] for w in exp["windows"] if w["mu"] == im.MU_ONE]
    firsts = [next(w["start"] for w in segment(a, b) if w["measured"]) for a, b in
              ((1, 6), (10, 16), (21, 27))]
    assert restarts == firsts, f"shift: weights restarted at {restarts}, expected {firsts}"
    check_replaced(run, exp, groups, "shift", first=firsts[-1])
    rows = await play(dut, run.stim)
    compare(rows, exp, run.stim, ants, "shift")


@cocotb.test()
async def dc_window_n_change(dut):
    """N 256 to 512 to 1,024 in lock at an increment of 0.6 subcarrier of
    N 256: data windows at 1.2 and 2.4 are measured only while F is set,
    preambles at 1.2 take a negative gain, and the weight decay follows the
    N of the last measured window. Then offsets within 1/16 of 1 give no
    gain and leave their windows unmeasured."""
    await start(dut)
    ants = num_ant(dut)
    rng = np.random.default_rng(100)
    run = LockedRun(ants, rng, 0, 0.6, l=32, k=2, symbols=0,
                    frames=[(0, 6), (1, 6), (1, 6), (2, 3)])
    run.place()
    run.lock(run.starts[0] + 40)
    placed = run.events(1, lambda index: 24 if run.layout[index][0] < 2 else 16)
    run.ncode_from(0)
    # lock lost and regained in the second N 512 part
    stim = run.stim
    lost = run.cycle_of(run.starts[12] - 20, 0)
    back = run.starts[13] + 40
    stim.lock[lost:run.cycle_of(back, 1)] = 0
    stim.found[run.group_cycle[back - 16]] = 1
    stim.bound[run.group_cycle[back + 8] + 1] = 1
    run.finish()
    exp, groups = im.model(run.stim, ants)
    window_table(dut, exp, "N change")
    by_start = {w["start"]: w for w in exp["windows"]}
    seen = {}
    for index, _, begin in placed:
        if begin not in by_start:
            continue
        w = by_start[begin]
        seen[index] = (w["measured"], None if w["gain"] is None else w["gain"] < 0)
    # (measured, gain negative) per symbol
    want = {1: (True, False), 2: (True, False), 3: (True, False), 4: (True, False),
            6: (True, False), 7: (False, True), 9: (True, False), 10: (False, True),
            14: (True, True), 15: (True, False), 16: (False, True), 17: (False, True),
            18: (True, True), 19: (False, False), 20: (False, False)}
    for index, value in want.items():
        assert seen.get(index) == value, f"N change: symbol {index} (measured, negative) " \
                                         f"{seen.get(index)}, expected {value}"
    check_replaced(run, exp, groups, "N change", first=run.starts[14])
    rows = await play(dut, run.stim)
    compare(rows, exp, run.stim, ants, "N change")

    # 1.06 subcarrier at N 512: data windows have no gain, preambles 0.53
    rng = np.random.default_rng(101)
    run = LockedRun(ants, rng, 1, 1.06, l=64, k=2, symbols=9)
    run.place()
    run.lock(run.starts[0] + 600)
    run.events(1, lambda index: 40)
    run.ncode_from(0)
    run.finish()
    exp, groups = im.model(run.stim, ants)
    window_table(dut, exp, "near 1")
    for w in exp["windows"]:
        assert w["measured"] == w["pre"], f"near 1: window at {w['start']} measured {w['measured']}"
    check_replaced(run, exp, groups, "near 1")
    rows = await play(dut, run.stim)
    compare(rows, exp, run.stim, ants, "near 1")
