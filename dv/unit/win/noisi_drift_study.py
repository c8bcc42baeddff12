# =============================================================================
# noisi_drift_study.py : window drift at L = B without ISI-free estimates
# =============================================================================
"""Window starts against the true prefix when the sample clock drifts and no
estimate has an ISI-free region, so that no decision moves the schedule. The
correlator is replaced by estimates whose best subblock is the one on the
B/2 grid that ends nearest the true prefix end, as at L = B with any echo.
The table is written to noisi_drift_study.txt in the run folder."""

import cocotb
from cocotb.triggers import ClockCycles

import win_model as wm
from win_model import Cfg, sdiff
from winseq_env import Channel, Env

CFG      = Cfg(n=0, l=1, b=0, d=1, m=1, k=16)     # N 256, L 8, B 8, K 16
PPM      = 400.0
FRAMES   = 7
LOCK_ERR = 5
BACKOFF  = 8
HYST     = 2
AVG      = 4


def grid_estimate(channel, rgn):
    true, c, _, _ = channel.nearest(rgn["sched"])
    delta = sdiff(true, rgn["sched"])
    low = sdiff(rgn["start"], rgn["sched"])
    half = c.B // 2
    prefix_end = delta + c.L
    best = min(range(low, low + c.L + 3 * c.B + 1, half),
               key=lambda o: (abs(o + c.B - prefix_end), o))
    return c.L, c.L, True, best


def signed16(x):
    x &= 0xFFFF
    return x - 0x10000 if x & 0x8000 else x


@cocotb.test()
async def noisi_drift(dut):
    env = Env(dut, "noisi_drift")
    env.est_latency = CFG.N + 40
    await env.start(CFG, backoff=BACKOFF, hyst=HYST, avg=AVG)

    # lock on frame 0 with a timing error
    t0 = env.now() + 400
    channel = Channel(t0, lambda f: CFG, spread=CFG.L, ppm=PPM)
    env.channel = channel
    env.est_fn = lambda rgn: grid_estimate(channel, rgn)
    await env.found(t0 + 3 * CFG.N // 2 + CFG.L + 12, t0 + LOCK_ERR)
    while not env.log_events("lock"):
        await ClockCycles(dut.clk, 16)
    lock = env.log_events("lock")[-1]
    await env.wait_time(t0 + FRAMES * (CFG.K + 1) * (CFG.N + CFG.L))
    await ClockCycles(dut.clk, 40)

    # window start against the true prefix start
    regions = {wm.desc_unpack(r["desc"])["seq"]: r for r in env.log_regions()
               if r["cycle"] >= lock["cycle"]}
    rows = []
    for w in env.windows:
        region = regions.get(wm.desc_unpack(w["desc"])["seq"])
        if w["cycle"] < lock["cycle"] or region is None:
            continue
        true, _, frame, sym = channel.nearest(region["sched"])
        rows.append((frame, sym, signed16(w["i"] - true), sdiff(region["sched"], true)))
    assert rows, "no window issued after the lock"

    lines = ["frame  windows  outside  offsets     schedule error"]
    first = None
    for frame in sorted({r[0] for r in rows}):
        mine = [r for r in rows if r[0] == frame]
        offsets = [r[2] for r in mine]
        outside = [r for r in mine if not 0 <= r[2] <= CFG.L]
        if outside and first is None:
            first = outside[0]
        errors = [r[3] for r in mine]
        lines.append(f"{frame:5d}  {len(mine):7d}  {len(outside):7d}  "
                     f"{min(offsets):3d} to {max(offsets):3d}  {min(errors):3d} to {max(errors):3d}")
    total = sum(1 for r in rows if not 0 <= r[2] <= CFG.L)
    lines.append(f"windows outside the true prefix: {total} of {len(rows)}")
    if first is not None:
        symbols = first[0] * (CFG.K + 1) + first[1]
        lines.append(f"first outside: frame {first[0]}, symbol {first[1]}, "
                     f"{symbols} symbols after the lock frame, offset {first[2]}")
    with open("noisi_drift_study.txt", "w") as out:
        out.write("\n".join(lines) + "\n")
    for line in lines:
        dut._log.info(line)
