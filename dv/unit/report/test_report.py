# =============================================================================
# test_report.py : report assembler joins, drops and close-out
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

from vzmodel.layout import DESC_FIELDS, HDL

# descriptor fields
D_SEQ, D_FRAME, D_SYM, D_TAG, D_N, D_L, D_B, D_D, D_M, D_K, D_MOVE, D_FLAG = (
    DESC_FIELDS[name][0] for name in ("seq", "frame", "sym", "tag", "n_code", "l_code",
                                      "b_code", "d_code", "m_code", "k", "move", "flags"))
MOVE_W = DESC_FIELDS["move"][1]
FLAG_FFT_SAT = HDL["FLAG_FFT_SAT"]
FLAG_TRAIN = HDL["FLAG_TRAIN"]
EARLY_DEPTH = {11: 17, 12: 33}
OUT_DEPTH = 8


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


class Half:
    """One window report half and the FFT and SNR events that follow it."""

    def __init__(self, rng, seq, demod=True, sat=False, snr=True):
        self.seq = seq & 0xFFFF
        self.frame = rng.getrandbits(16)
        self.sym = rng.getrandbits(8)
        self.tag = rng.getrandbits(4)
        self.codes = dict(n=rng.randrange(5), l=rng.getrandbits(8), b=rng.randrange(3),
                          d=rng.randrange(3), m=rng.randrange(5))
        self.k = rng.getrandbits(8)
        self.move = rng.getrandbits(MOVE_W)
        # a tracking-only symbol is never demodulated
        self.flags = rng.getrandbits(8) & ~(1 << FLAG_FFT_SAT) & 0xFF
        if demod:
            self.flags &= ~(1 << FLAG_TRAIN)
        self.timing = rng.getrandbits(16)
        self.spread = rng.getrandbits(16)
        self.cfo = rng.getrandbits(32)
        self.demod = demod
        self.sat = sat and demod
        self.snr = rng.getrandbits(16) if (snr and demod) else None

    def desc(self, sat=False):
        word = (self.seq << D_SEQ | self.frame << D_FRAME | self.sym << D_SYM
                | self.tag << D_TAG | self.codes["n"] << D_N | self.codes["l"] << D_L
                | self.codes["b"] << D_B | self.codes["d"] << D_D | self.codes["m"] << D_M
                | self.k << D_K | self.move << D_MOVE | self.flags << D_FLAG)
        if sat:
            word |= 1 << (D_FLAG + FLAG_FFT_SAT)
        return word

    def beats(self):
        """Expected three TDATA words."""
        snr_ok = self.snr is not None
        flags = self.flags | (int(self.sat) << FLAG_FFT_SAT)
        b0 = (self.seq | self.frame << 16 | self.sym << 32 | self.tag << 40
              | flags << 44 | int(snr_ok) << 52 | int(self.demod) << 53)
        b1 = (self.timing | self.spread << 16 | (self.snr if snr_ok else 0) << 32
              | self.move << 48)
        b2 = (self.cfo | self.codes["n"] << 32 | self.codes["l"] << 35
              | self.codes["b"] << 43 | self.codes["d"] << 45 | self.codes["m"] << 47)
        return [b0, b1, b2]


def move_word(move):
    return move & ((1 << MOVE_W) - 1)


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.actions = {}
        self.ready = {}
        self.srst = {}
        self.rst = {}
        self.beats = []
        self.drops = []
        self.quiet = []
        self.valid = []

    def at(self, cycle, action):
        self.actions.setdefault(cycle, []).append(action)

    def half(self, cycle, half):
        self.at(cycle, ("rpt", half))

    def fft(self, cycle, half):
        self.at(cycle, ("fft", half))

    def snr(self, cycle, half, seq=None):
        self.at(cycle, ("snr", half, half.seq if seq is None else seq))

    async def run(self, cycles):
        dut = self.dut
        for cycle in range(cycles):
            await FallingEdge(dut.clk)
            # TREADY set here meets the TVALID seen here at the next rising edge
            ready = self.ready.get(cycle, 1)
            if int(dut.rp_tvalid.value):
                self.valid.append(cycle)
                if ready:
                    self.beats.append((cycle, int(dut.rp_tdata.value),
                                       int(dut.rp_tuser.value), int(dut.rp_tlast.value)))
            if int(dut.rp_drop.value):
                self.drops.append(cycle)
            if int(dut.rp_quiet.value):
                self.quiet.append(cycle)
            dut.win_rpt_valid.value = 0
            dut.fft_valid.value = 0
            dut.fft_sos.value = 0
            dut.ce_snr_valid.value = 0
            dut.rp_tready.value = ready
            dut.reg_srst_req.value = self.srst.get(cycle, 0)
            dut.rst_n.value = self.rst.get(cycle, 1)
            for action in self.actions.get(cycle, []):
                if action[0] == "rpt":
                    half = action[1]
                    dut.win_rpt_valid.value = 1
                    dut.win_rpt_desc.value = half.desc()
                    dut.win_rpt_timing.value = half.timing
                    dut.win_rpt_spread.value = half.spread
                    dut.win_rpt_demod.value = int(half.demod)
                    dut.in_nco_inc.value = half.cfo
                elif action[0] == "fft":
                    half = action[1]
                    dut.fft_valid.value = 1
                    dut.fft_sos.value = 1
                    dut.fft_desc.value = half.desc(sat=half.sat)
                else:
                    dut.ce_snr_valid.value = 1
                    dut.ce_snr_seq.value = action[2]
                    dut.ce_snr.value = action[1].snr if action[1].snr is not None else 0

    def packets(self):
        out, cur = [], []
        for beat in self.beats:
            cur.append(beat)
            if beat[3]:
                out.append(cur)
                cur = []
        return out, cur


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.reg_srst_req.value = 0
    dut.in_nco_inc.value = 0
    dut.win_rpt_valid.value = 0
    dut.win_rpt_desc.value = 0
    dut.win_rpt_timing.value = 0
    dut.win_rpt_spread.value = 0
    dut.win_rpt_demod.value = 0
    dut.fft_valid.value = 0
    dut.fft_sos.value = 0
    dut.fft_desc.value = 0
    dut.ce_snr_valid.value = 0
    dut.ce_snr_seq.value = 0
    dut.ce_snr.value = 0
    dut.rp_tready.value = 1
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    return Bench(dut)


def check_reports(bench, halves):
    packets, partial = bench.packets()
    assert not partial
    assert len(packets) == len(halves), f"{len(packets)} reports for {len(halves)} halves"
    for packet, half in zip(packets, halves):
        assert [b[1] for b in packet] == half.beats(), f"seq {half.seq}"
        assert [b[3] for b in packet] == [0, 0, 1]
        assert all(b[2] == 0 for b in packet)


def schedule_stream(bench, rng, halves, first=10, spacing=70, latency=1500):
    """Halves every spacing cycles; FFT start and SNR follow in order."""
    for i, half in enumerate(halves):
        c = first + i * spacing
        bench.half(c, half)
        if half.demod:
            # the FFT output starts about a symbol before the SNR is ready
            bench.fft(c + latency - spacing - rng.randrange(spacing // 2), half)
            if half.snr is not None:
                bench.snr(c + latency + rng.randrange(20), half)
    return first + len(halves) * spacing + latency + 200


@cocotb.test()
async def join_in_order(dut):
    """SNR and saturation join their early half by seq, long after it."""
    bench = await start(dut)
    log2 = int(dut.LOG2_NMAX.value)
    rng = random.Random(2)
    halves = [Half(rng, 65530 + i, demod=rng.random() < 0.8, sat=rng.random() < 0.3)
              for i in range(60)]
    # as many symbols in flight as the FIFO formula allows
    spacing = 64
    latency = (EARLY_DEPTH[log2] - 2) * spacing
    end = schedule_stream(bench, rng, halves, spacing=spacing, latency=latency)
    for c in range(0, end, 7):
        bench.ready[c] = 0
    await bench.run(end)
    check_reports(bench, halves)
    assert not bench.drops
    assert sum(h.snr is None for h in halves) > 5 and sum(h.sat for h in halves) > 5


@cocotb.test()
async def reports_without_snr(dut):
    """Undemodulated symbols report at once; a lost SNR leaves its symbol without."""
    bench = await start(dut)
    rng = random.Random(4)
    halves = [Half(rng, 10 + i, demod=i % 3 != 0) for i in range(24)]
    for i in (4, 11, 17):
        halves[i].snr = None
    end = schedule_stream(bench, rng, halves, spacing=50, latency=400)
    # an SNR for a seq that has already left is discarded
    bench.snr(end - 100, halves[0], seq=5)
    await bench.run(end)
    check_reports(bench, halves)
    assert not bench.drops


@cocotb.test()
async def burst_behind_waiting_snr(dut):
    """Halves queued behind one that waits for its SNR all leave, in order,
    with TREADY high; SNRs and flags of queued halves arrive during the burst."""
    bench = await start(dut)
    log2 = int(dut.LOG2_NMAX.value)
    rng = random.Random(20)
    depth = EARLY_DEPTH[log2]
    first = Half(rng, 700, sat=True)
    halves = [first]
    for i in range(1, depth):
        halves.append(Half(rng, 700 + i, demod=i in (10, 13), sat=i == 13))
    for i, half in enumerate(halves):
        bench.half(10 + 4 * i, half)
    arrival = 10 + 4 * depth + 100
    bench.fft(arrival - 30, first)
    bench.snr(arrival, first)
    # the later SNRs come while their halves wait for room in the output FIFO
    for k, i in enumerate((10, 13)):
        bench.fft(arrival + 3 + 4 * k, halves[i])
        bench.snr(arrival + 5 + 4 * k, halves[i])
    await bench.run(arrival + 3 * depth + 200)
    check_reports(bench, halves)
    assert not bench.drops, f"{len(bench.drops)} reports dropped with TREADY high"


@cocotb.test()
async def stall_keeps_snr_and_flags(dut):
    """While the port is stalled, every held half keeps the SNR and the flag
    that arrive for it, and every report leaves once TREADY rises."""
    bench = await start(dut)
    log2 = int(dut.LOG2_NMAX.value)
    rng = random.Random(22)
    count = OUT_DEPTH + EARLY_DEPTH[log2]
    halves = [Half(rng, 900 + i, demod=i % 4 != 1, sat=i % 3 == 0) for i in range(count)]
    halves[6].snr = None
    spacing = 20
    end = schedule_stream(bench, rng, halves, spacing=spacing, latency=8 * spacing)
    stall_end = 10 + count * spacing + 8 * spacing + 100
    for c in range(0, stall_end):
        bench.ready[c] = 0
    await bench.run(max(end, stall_end + 3 * count + 100))
    check_reports(bench, halves)
    assert not bench.drops, f"{len(bench.drops)} reports dropped within the capacity"


@cocotb.test()
async def early_snr_not_kept(dut):
    """An SNR given with its half is not kept; the half leaves without SNR
    even when it reaches the head while the output FIFO is full."""
    bench = await start(dut)
    rng = random.Random(24)
    fill = [Half(rng, 400 + i, demod=False) for i in range(OUT_DEPTH)]
    early = Half(rng, 400 + OUT_DEPTH)
    late = Half(rng, 401 + OUT_DEPTH, demod=False)
    for i, half in enumerate(fill):
        bench.half(10 + 3 * i, half)
    bench.half(60, early)
    bench.snr(60, early)
    bench.half(70, late)
    for c in range(0, 200):
        bench.ready[c] = 0
    await bench.run(300)
    early.snr = None
    check_reports(bench, fill + [early, late])
    assert not bench.drops


@cocotb.test()
async def stall_drops_beyond_capacity(dut):
    """With TREADY low, the output and early-half FIFOs keep the first
    OUT_DEPTH + EARLY_DEPTH reports and every later half is dropped once."""
    bench = await start(dut)
    log2 = int(dut.LOG2_NMAX.value)
    rng = random.Random(6)
    keep = OUT_DEPTH + EARLY_DEPTH[log2]
    extra = 12
    halves = [Half(rng, 200 + i, demod=i % 5 == 0, sat=i % 2 == 0) for i in range(keep + extra)]
    spacing = 6
    end = schedule_stream(bench, rng, halves, spacing=spacing, latency=5 * spacing)
    stall_end = 10 + len(halves) * spacing + 200
    for c in range(0, stall_end):
        bench.ready[c] = 0
    await bench.run(max(end, stall_end + 3 * keep + 100))
    packets, partial = bench.packets()
    assert not partial
    kept = [h for h in halves if any(p[0][1] & 0xFFFF == h.seq for p in packets)]
    assert kept == halves[:keep], f"{len(kept)} reports kept, expected the first {keep}"
    check_reports(bench, kept)
    assert len(bench.drops) == extra, f"{len(bench.drops)} drop pulses, expected {extra}"


@cocotb.test()
async def soft_reset_close_out(dut):
    """Soft reset completes the beat, closes with abort, goes quiet; reset after."""
    bench = await start(dut)
    rng = random.Random(8)
    first = Half(rng, 40, demod=False)
    fresh = Half(rng, 41, demod=False)
    bench.half(10, first)
    # beat 0 leaves at once, beat 1 waits with TREADY low
    for c in range(14, 120):
        bench.ready[c] = 0
    for c in range(40, 196):
        bench.srst[c] = 1
    for c in range(190, 196):
        bench.rst[c] = 0
    bench.half(196, fresh)
    await bench.run(260)
    before = [b for b in bench.beats if b[0] < 190]
    after = [b for b in bench.beats if b[0] >= 196]
    assert [b[1] for b in before[:2]] == first.beats()[:2]
    assert before[1][0] >= 120, "the stalled beat was not completed"
    assert len(before) == 3
    closing = before[2]
    assert closing[1] == 0 and closing[2] == 1 and closing[3] == 1
    assert bench.quiet and bench.quiet[0] > closing[0]
    assert not [v for v in bench.valid if bench.quiet[0] <= v < 196]
    assert [b[1] for b in after] == fresh.beats()


@cocotb.test()
async def soft_reset_without_open_packet(dut):
    """With no packet open the port goes quiet without a close-out beat."""
    bench = await start(dut)
    rng = random.Random(9)
    half = Half(rng, 50, demod=False)
    bench.half(10, half)
    for c in range(60, 120):
        bench.srst[c] = 1
    for c in range(110, 116):
        bench.rst[c] = 0
    # an early half arriving while the request is pending is lost with the reset
    bench.half(70, Half(rng, 51, demod=False))
    await bench.run(160)
    packets, partial = bench.packets()
    assert not partial and len(packets) == 1
    assert [b[1] for b in packets[0]] == half.beats()
    assert bench.quiet and not [v for v in bench.valid if v > 60]


@cocotb.test()
async def soft_reset_withdrawn(dut):
    """A request withdrawn before the receive path is reset: the open report
    is closed by its abort beat and never delivered, the port leaves quiet
    when the request falls, and every report held or joined meanwhile
    follows, except those refused by a full early-half FIFO, which are counted."""
    bench = await start(dut)
    log2 = int(dut.LOG2_NMAX.value)
    rng = random.Random(16)
    seq = 300
    cases = ("stalled_mid", "held_reports", "quiet_long", "snr_after", "late_flags",
             "out_full")
    for case in cases:
        bench.beats, bench.quiet, bench.valid, bench.drops = [], [], [], []
        bench.actions, bench.ready, bench.srst = {}, {}, {}
        base = 10
        cut = Half(rng, seq, demod=False)
        bench.half(base, cut)
        held = []
        refused = 0
        srst, width = base + 30, 5
        if case == "stalled_mid":
            for c in range(base + 4, base + 110):
                bench.ready[c] = 0
        elif case == "held_reports":
            held = [Half(rng, seq + 1 + i, demod=False) for i in range(3)]
            for i, half in enumerate(held):
                bench.half(base + 5 + 3 * i, half)
            for c in range(base + 4, base + 110):
                bench.ready[c] = 0
        elif case == "quiet_long":
            for c in range(base + 4, base + 60):
                bench.ready[c] = 0
            width = 200
            held = [Half(rng, seq + 9, demod=False)]
            bench.half(srst + 50, held[0])
        elif case == "snr_after":
            # a demodulated half waits for its SNR, which arrives after the
            # withdrawal
            held = [Half(rng, seq + 1)]
            bench.half(base + 8, held[0])
            bench.fft(base + 20, held[0])
            for c in range(base + 4, base + 60):
                bench.ready[c] = 0
            bench.snr(srst + width + 150, held[0])
        elif case == "late_flags":
            # twelve demodulated halves whose FFT starts and SNRs arrive after
            # the withdrawal, each SNR shortly after its FFT start
            held = [Half(rng, seq + 1 + i, sat=True) for i in range(12)]
            for i, half in enumerate(held):
                bench.half(base + 2 + i, half)
            for c in range(base + 4, base + 60):
                bench.ready[c] = 0
            for i, half in enumerate(held):
                bench.fft(srst + width + 60 + 8 * i, half)
                bench.snr(srst + width + 64 + 8 * i, half)
        else:
            # the cut report and the halves after it fill the output and
            # early-half FIFOs while the port is stalled through the request
            room = OUT_DEPTH - 1 + EARLY_DEPTH[log2]
            extra = [Half(rng, seq + 1 + i, demod=False) for i in range(room + 5)]
            width = 3 * len(extra) + 20
            for i, half in enumerate(extra):
                bench.half(srst + 2 + 3 * i, half)
            for c in range(base + 4, srst + width + 40):
                bench.ready[c] = 0
            held = extra[:room]
            refused = len(extra) - len(held)
        for c in range(srst, srst + width):
            bench.srst[c] = 1
        later = [Half(rng, seq + 60, demod=False), Half(rng, seq + 61, sat=True),
                 Half(rng, seq + 62, demod=False), Half(rng, seq + 63, sat=True)]
        first = srst + width + 200
        end = schedule_stream(bench, rng, later, first=first, spacing=60, latency=300)
        await bench.run(end)

        packets, partial = bench.packets()
        assert not partial, f"{case}: beats after the last TLAST"
        assert packets, f"{case}: nothing delivered"
        closing = packets[0][-1]
        assert [b[1] for b in packets[0][:-1]] == cut.beats()[:len(packets[0]) - 1]
        assert 0 < len(packets[0]) - 1 < 3
        assert closing[1] == 0 and closing[2] == 1 and closing[3] == 1, (
            f"{case}: open report not closed by an abort beat")
        check_reports_from(packets[1:], held + later, case)
        assert len(bench.drops) == refused, (
            f"{case}: {len(bench.drops)} drop pulses, expected {refused}")
        assert all(srst < q <= srst + width + 1 for q in bench.quiet), (
            f"{case}: quiet outside the request")
        if case == "quiet_long":
            assert bench.quiet, "never quiet"
        assert not set(bench.quiet) & set(bench.valid)
        seq += 80


def check_reports_from(packets, halves, case):
    assert len(packets) == len(halves), (
        f"{case}: {len(packets)} reports after the close-out, expected {len(halves)}")
    for packet, half in zip(packets, halves):
        assert [b[1] for b in packet] == half.beats(), f"{case}: seq {half.seq}"
        assert [b[3] for b in packet] == [0, 0, 1]
        assert all(b[2] == 0 for b in packet)


@cocotb.test()
async def reset_mid_traffic(dut):
    """rst_n in mid-report clears it; a half in the first cycle after is reported."""
    bench = await start(dut)
    rng = random.Random(12)
    first = Half(rng, 60)
    fresh = Half(rng, 61, demod=False)
    bench.half(10, first)
    bench.fft(30, first)
    for c in range(15, 40):
        bench.ready[c] = 0
    for c in range(40, 44):
        bench.rst[c] = 0
    bench.snr(41, first)
    bench.half(44, fresh)
    await bench.run(120)
    assert not [v for v in bench.valid if 41 <= v < 44]
    after = [b for b in bench.beats if b[0] >= 44]
    assert [b[1] for b in after] == fresh.beats()


@cocotb.test()
async def move_field_twelve_bits(dut):
    """Moves of the whole 12-bit range reach beat 1 bits 59:48 exactly, 63:60 zero."""
    bench = await start(dut)
    rng = random.Random(14)
    moves = [0, 1, -1, 120, -120, 127, -128, 128, -129, 255, -256, 1023, -1024, 2047, -2048]
    halves = []
    for i, move in enumerate(moves):
        half = Half(rng, 300 + i, demod=i % 2 == 0)
        half.move = move_word(move)
        halves.append(half)
    end = schedule_stream(bench, rng, halves, spacing=60, latency=600)
    await bench.run(end)
    check_reports(bench, halves)
    packets, _ = bench.packets()
    for packet, move in zip(packets, moves):
        beat1 = packet[1][1]
        seen = field(beat1, 48, MOVE_W)
        seen -= (seen >> (MOVE_W - 1)) << MOVE_W
        assert seen == move, f"move {move} reported as {seen}"
        assert field(beat1, 48 + MOVE_W, 64 - 48 - MOVE_W) == 0, f"move {move}: bits 63:60 set"
