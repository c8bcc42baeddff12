# =============================================================================
# test_obuf.py : output buffer scoreboard, stalls, drops and close-out
# =============================================================================

import random

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from vzmodel.tx import Config, data_count, data_subcarriers

# capacity in two-beat words: largest symbol of the build plus 512 beats
SYM_MAX = {11: 1596, 12: 3190}
N_CODES = {256: 0, 512: 1, 1024: 2, 2048: 3, 4096: 4}
D_CODES = {6: 0, 12: 1, 24: 2}

# TUSER fields
SEQ_LSB, SC_LSB, CSI_LSB, TAG_LSB = 0, 16, 29, 37
DROP, ABORT, SYMMODE, FIRST = 41, 42, 43, 44


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def words_of(beats):
    return (beats + 1) // 2


class Symbol:
    """One symbol of soft-bit beats with its descriptor fields."""

    def __init__(self, rng, n, d, sym, seq, mode=0):
        cfg = Config(n=n, d=d, l=max(8, n // 8))
        self.n, self.d, self.sym, self.seq = n, d, sym, seq & 0xFFFF
        self.tag = seq % 16
        self.cfg = cfg
        self.sc = [int(k) & 0x1FFF for k in data_subcarriers(cfg, sym)]
        count = data_count(cfg, sym)
        assert count == len(self.sc)
        self.data = [rng.getrandbits(63) | (mode << 63) for _ in range(count)]
        self.csi = [rng.getrandbits(8) for _ in range(count)]
        self.mode = mode

    def __len__(self):
        return len(self.data)


class Player:
    """Per-cycle stimulus and control, written for the harness."""

    def __init__(self, length):
        self.stim = [0] * length
        self.rst = [1] * length
        self.srst = [0] * length
        self.ready = [1] * length
        self.sos_cycle = {}

    def place(self, symbol, start, dense=False):
        """Put a symbol's beats from cycle start; returns the cycle after it."""
        if dense:
            slots = [4 * i for i in range(len(symbol))]
            end = start + 4 * len(symbol)
        else:
            k_all = np.arange(-symbol.n // 2, symbol.n // 2)
            index = {int(k) & 0x1FFF: i for i, k in enumerate(k_all)}
            slots = [4 * index[sc] for sc in symbol.sc]
            end = start + 4 * (symbol.n + symbol.cfg.l)
        for i, slot in enumerate(slots):
            word = 1 << 127
            word |= int(i == 0) << 126 | int(i == len(symbol) - 1) << 125
            word |= symbol.sc[i] << 112 | symbol.csi[i] << 104
            word |= symbol.seq << 88 | symbol.tag << 84
            word |= N_CODES[symbol.n] << 81 | D_CODES[symbol.d] << 79 | symbol.sym << 71
            word |= symbol.data[i]
            self.stim[start + slot] = word
        self.sos_cycle[id(symbol)] = start + slots[0]
        return end

    def write(self):
        with open("obuf_stim.hex", "w") as out:
            out.write("\n".join(f"{w:032x}" for w in self.stim) + "\n")
        with open("obuf_ctrl.hex", "w") as out:
            out.write("\n".join(f"{(r << 2) | (s << 1) | t:x}" for r, s, t in
                                zip(self.rst, self.srst, self.ready)) + "\n")


class Capture:
    def __init__(self, path="obuf_out.txt"):
        self.beats, self.drops, self.syms, self.quiet, self.valid = [], [], [], [], set()
        with open(path) as lines:
            for line in lines:
                part = line.split()
                if part[0] == "B":
                    self.beats.append((int(part[1]), int(part[2], 16), int(part[3], 16),
                                       int(part[4])))
                elif part[0] == "D":
                    self.drops.append(int(part[1]))
                elif part[0] == "S":
                    self.syms.append(int(part[1]))
                elif part[0] == "Q":
                    self.quiet.append(int(part[1]))
                elif part[0] == "V":
                    self.valid.add(int(part[1]))

    def packets(self):
        out, cur = [], []
        for beat in self.beats:
            cur.append(beat)
            if beat[3]:
                out.append(cur)
                cur = []
        return out, cur


async def run(dut, player, tail=2000):
    length = len(player.stim)
    player.write()
    dut.cycles.value = length - 1
    dut.go.value = 1
    await RisingEdge(dut.done)
    dut.go.value = 0
    await ClockCycles(dut.clk, 2)
    return Capture()


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.go.value = 0
    dut.cycles.value = 0
    await ClockCycles(dut.clk, 4)


def reset_head(player, cycles=6):
    for c in range(cycles):
        player.rst[c] = 0


def check_packet(packet, symbol, drop_flag):
    """One delivered packet equals one input symbol, beat for beat."""
    assert len(packet) == len(symbol), f"seq {symbol.seq}: {len(packet)} beats, sent {len(symbol)}"
    for i, (_, data, user, last) in enumerate(packet):
        assert data == symbol.data[i], f"seq {symbol.seq} beat {i} data"
        assert field(user, SEQ_LSB, 16) == symbol.seq
        assert field(user, SC_LSB, 13) == symbol.sc[i]
        assert field(user, CSI_LSB, 8) == symbol.csi[i]
        assert field(user, TAG_LSB, 4) == symbol.tag
        assert field(user, DROP, 1) == drop_flag, f"seq {symbol.seq} drop flag"
        assert field(user, ABORT, 1) == 0
        assert field(user, SYMMODE, 1) == symbol.mode
        assert field(user, FIRST, 1) == int(i == 0)
        assert last == int(i == len(symbol) - 1)


def scoreboard(capture, symbols):
    """Delivered packets are the input symbols in order, minus whole drops.

    Returns the list of admitted flags, one per input symbol.
    """
    packets, partial = capture.packets()
    assert not partial, "beats after the last TLAST"
    admitted = []
    pos = 0
    missing = 0
    for symbol in symbols:
        if pos < len(packets) and field(packets[pos][0][2], SEQ_LSB, 16) == symbol.seq:
            check_packet(packets[pos], symbol, int(missing > 0))
            missing = 0
            pos += 1
            admitted.append(True)
        else:
            missing += 1
            admitted.append(False)
    assert pos == len(packets), "delivered packet that matches no input symbol"
    assert len(capture.drops) == admitted.count(False), "drop pulses against missing symbols"
    assert len(capture.syms) == len(packets), "symbol-out pulses against packets"
    return admitted


def check_admission(capture, player, symbols, admitted, words):
    """Each decision agrees with the capacity, within the read-ahead slack."""
    transfers = [b[0] for b in capture.beats]
    written = 0
    for symbol, taken in zip(symbols, admitted):
        decide = player.sos_cycle[id(symbol)] + 2
        done_beats = sum(1 for t in transfers if t <= decide)
        used_max = written - done_beats // 2 + 1
        used_min = used_max - 6
        need = words_of(len(symbol))
        if taken:
            assert used_min + need <= words, f"seq {symbol.seq} admitted without room"
            written += need
        else:
            assert used_max + need > words, f"seq {symbol.seq} dropped with room"


def stall_pattern(rng, length, longest=2048, gap=(1200, 6000), flicker=0.3):
    ready = [1] * length
    c = rng.randint(500, 3000)
    stalls = []
    while c < length:
        size = longest if rng.random() < 0.4 else rng.randint(1, longest)
        for i in range(c, min(length, c + size)):
            ready[i] = 0
        stalls.append(size)
        c += size
        high = rng.randint(*gap)
        for i in range(c, min(length, c + high)):
            if rng.random() < flicker:
                ready[i] = 0
        c += high
    return ready, stalls


@cocotb.test()
async def stalls_of_2048_no_drop(dut):
    """Stalls up to 2,048 cycles with the drain keeping up: no drop, exact data."""
    await start(dut)
    log2 = int(dut.LOG2_NMAX.value)
    nmax = 1 << log2
    rng = random.Random(41)
    sizes = [nmax, nmax, nmax // 2, 256, nmax, 512, nmax, nmax]
    symbols = [Symbol(rng, n, rng.choice([6, 12, 24]), 1 + i % 7, 100 + i,
                      mode=int(i == 3)) for i, n in enumerate(sizes)]
    length = sum(4 * (s.n + s.cfg.l) for s in symbols) + 4000
    player = Player(length)
    reset_head(player)
    c = 10
    for symbol in symbols:
        c = player.place(symbol, c)
    player.ready, stalls = stall_pattern(rng, length)
    assert max(stalls) == 2048
    capture = await run(dut, player)
    admitted = scoreboard(capture, symbols)
    assert all(admitted), "a symbol was dropped while the drain keeps up"


@cocotb.test()
async def stall_before_largest_symbol(dut):
    """Dense largest symbols with a 2,048-cycle stall just before each SOS."""
    await start(dut)
    log2 = int(dut.LOG2_NMAX.value)
    nmax = 1 << log2
    rng = random.Random(7)
    symbols = [Symbol(rng, nmax, 24, 1 + 3 * i, 200 + i) for i in range(4)]
    length = sum(4 * len(s) for s in symbols) + 5000
    player = Player(length)
    reset_head(player)
    c = 10
    for symbol in symbols:
        c = player.place(symbol, c, dense=True)
    for symbol in symbols[1:]:
        sos = player.sos_cycle[id(symbol)]
        for i in range(sos - 2040, sos + 8):
            player.ready[i] = 0
    capture = await run(dut, player)
    admitted = scoreboard(capture, symbols)
    assert all(admitted), "largest symbol dropped after a 2,048-cycle stall"


@cocotb.test()
async def overload_drops_whole_symbols(dut):
    """A slow drain drops whole symbols, flags the next one, never splits one."""
    await start(dut)
    log2 = int(dut.LOG2_NMAX.value)
    words = words_of(SYM_MAX[log2]) + 256 + 8
    rng = random.Random(5)
    symbols = []
    for i in range(40):
        n = rng.choice([256, 256, 512, 1024, 1 << log2])
        symbols.append(Symbol(rng, n, rng.choice([6, 12, 24]), 1 + rng.randrange(9), 300 + i))
    length = sum(4 * len(s) + 40 for s in symbols) + 60000
    player = Player(length)
    reset_head(player)
    c = 10
    for symbol in symbols:
        c = player.place(symbol, c, dense=True) + 40
    for i in range(length):
        player.ready[i] = int(rng.random() < 0.12)
    for i in range(length - 50000, length):
        player.ready[i] = 1
    capture = await run(dut, player)
    admitted = scoreboard(capture, symbols)
    assert admitted.count(False) >= 3 and admitted.count(True) >= 10
    check_admission(capture, player, symbols, admitted, words)


def close_out_case(rng, case, seq):
    """Symbol, player and soft-reset timing for one close-out case."""
    symbol = Symbol(rng, 256, 12, 2, seq)
    fresh = Symbol(rng, 256, 6, 1, seq + 1)
    length = 4 * len(symbol) + 4 * len(fresh) + 3000
    player = Player(length)
    reset_head(player)
    start = 20
    end = player.place(symbol, start, dense=True)
    last_in = end - 4
    if case == "stalled_mid":
        stop = start + 4 * 60
        for i in range(stop, stop + 400):
            player.ready[i] = 0
        srst = stop + 100
    elif case == "idle_open":
        # cut the input after 80 beats: the packet stays open with TVALID low
        for i in range(start + 4 * 80, end):
            player.stim[i] = 0
        srst = start + 4 * 80 + 200
    elif case == "last_stalled":
        # the last two beats share a word, so the last one reaches the port
        # about six cycles after it arrives
        for i in range(last_in + 6, last_in + 300):
            player.ready[i] = 0
        srst = last_in + 40
    else:
        srst = end + 200
    release = srst + 600
    for i in range(srst, release + 8):
        player.srst[i] = 1
    for i in range(release, release + 8):
        player.rst[i] = 0
    after = release + 8
    player.place(fresh, after, dense=True)
    return symbol, fresh, player, srst, after


@cocotb.test()
async def soft_reset_close_out(dut):
    """Soft reset completes the beat, closes the packet with abort, goes quiet."""
    await start(dut)
    rng = random.Random(13)
    for n, case in enumerate(("stalled_mid", "idle_open", "last_stalled", "between")):
        symbol, fresh, player, srst, after = close_out_case(rng, case, 500 + 4 * n)
        capture = await run(dut, player)
        before = [b for b in capture.beats if b[0] <= after]
        later = [b for b in capture.beats if b[0] > after]
        quiet = [q for q in capture.quiet if q <= after]
        assert quiet, f"{case}: never quiet"
        assert all(v < quiet[0] for v in capture.valid if v <= after), (
            f"{case}: TVALID while quiet")
        normal = [b for b in before if not field(b[2], ABORT, 1)]
        aborts = [b for b in before if field(b[2], ABORT, 1)]
        for i, (_, data, user, _) in enumerate(normal):
            assert data == symbol.data[i] and field(user, SEQ_LSB, 16) == symbol.seq
        if case == "stalled_mid":
            assert 55 <= len(normal) < len(symbol)
            assert normal[-1][0] > srst, "the stalled beat was not completed"
        if case in ("stalled_mid", "idle_open"):
            assert len(aborts) == 1, f"{case}: {len(aborts)} close-out beats"
            closing = aborts[0]
            assert closing is before[-1] and closing[3] == 1 and closing[1] == 0
            assert field(closing[2], SEQ_LSB, 16) == symbol.seq
            assert field(closing[2], TAG_LSB, 4) == symbol.tag
            assert field(closing[2], FIRST, 1) == 0
            assert not capture.syms or capture.syms[-1] > after, "aborted symbol counted"
        else:
            assert not aborts, f"{case}: close-out beat without an open packet"
            assert len(normal) == len(symbol) and normal[-1][3] == 1
        if case == "last_stalled":
            assert normal[-1][0] > srst, "the stalled last beat was not completed"
            assert normal[-2][0] < srst
        # the symbol whose SOS lands in the first cycle after reset
        assert [b[1] for b in later] == fresh.data, f"{case}: symbol after reset"
        assert field(later[0][2], FIRST, 1) == 1 and later[-1][3] == 1


def withdrawn_case(rng, case, seq):
    """Symbols, player and request window for one withdrawn soft reset."""
    cut = Symbol(rng, 256, 12, 2, seq)
    later = [Symbol(rng, 256, 6, 3, seq + 1), Symbol(rng, 512, 24, 4, seq + 2)]
    length = 4 * (len(cut) + sum(len(s) for s in later)) + 3000
    player = Player(length)
    reset_head(player)
    start = 20
    end = player.place(cut, start, dense=True)
    last_in = end - 4
    width = 5
    if case == "stalled_mid":
        stop = start + 4 * 60
        for i in range(stop, stop + 400):
            player.ready[i] = 0
        srst = stop + 100
    elif case == "idle_open":
        # the input pauses after 80 beats and the rest of the symbol arrives
        # after the withdrawal
        pause = start + 4 * 80
        srst = pause + 200
        rest = player.stim[pause:end]
        player.stim[pause:end] = [0] * len(rest)
        resume = srst + width + 100
        player.stim[resume:resume + len(rest)] = rest
        end = resume + len(rest)
    elif case == "quiet_long":
        srst = start + 4 * 100
        width = 300
    else:
        # the last beat is presented and stalled when the request comes
        for i in range(last_in + 6, last_in + 300):
            player.ready[i] = 0
        srst = last_in + 40
    for i in range(srst, srst + width):
        player.srst[i] = 1
    c = max(end, srst + width + 400)
    for symbol in later:
        c = player.place(symbol, c, dense=True)
    return cut, later, player, srst, srst + width


@cocotb.test()
async def soft_reset_withdrawn(dut):
    """A request withdrawn before the receive path is reset: the cut symbol
    ends with its close-out beat, the rest of it is never delivered, the unit
    leaves quiet when the request falls, and later symbols are whole."""
    await start(dut)
    rng = random.Random(19)
    for n, case in enumerate(("stalled_mid", "idle_open", "quiet_long", "last_stalled")):
        cut, later, player, srst, withdrawn = withdrawn_case(rng, case, 800 + 4 * n)
        capture = await run(dut, player)
        packets, partial = capture.packets()
        assert not partial, f"{case}: beats after the last TLAST"
        assert packets, f"{case}: nothing delivered"

        # the symbol in flight: whole, or a prefix closed by one abort beat
        first = packets[0]
        assert field(first[0][2], SEQ_LSB, 16) == cut.seq
        if case == "last_stalled":
            check_packet(first, cut, 0)
        else:
            closing = first[-1]
            assert field(closing[2], ABORT, 1) == 1 and closing[1] == 0, (
                f"{case}: open packet not closed by an abort beat")
            assert field(closing[2], SEQ_LSB, 16) == cut.seq
            body = first[:-1]
            assert 0 < len(body) < len(cut)
            assert [b[1] for b in body] == cut.data[:len(body)]
            assert all(field(b[2], ABORT, 1) == 0 for b in body)

        # then the later symbols, whole and in order, and nothing else
        rest = packets[1:]
        assert len(rest) == len(later), (
            f"{case}: {len(rest)} packets after the close-out, expected {len(later)}")
        for packet, symbol in zip(rest, later):
            check_packet(packet, symbol, 0)
        assert len(capture.syms) == len(later) + int(case == "last_stalled")
        assert not capture.drops

        # quiet only while requested, and never with TVALID
        assert all(srst < q <= withdrawn + 1 for q in capture.quiet), (
            f"{case}: quiet outside the request")
        if case == "quiet_long":
            assert capture.quiet, "never quiet"
        assert not set(capture.quiet) & capture.valid


@cocotb.test()
async def reset_mid_traffic(dut):
    """rst_n in mid-symbol drops everything; the first beat after it is taken."""
    await start(dut)
    rng = random.Random(17)
    first = Symbol(rng, 512, 12, 3, 700)
    fresh = Symbol(rng, 256, 24, 2, 701)
    length = 4 * (len(first) + len(fresh)) + 2000
    player = Player(length)
    reset_head(player)
    end = player.place(first, 20, dense=True)
    cut = 20 + 4 * (len(first) // 2) + 1
    for i in range(cut, cut + 5):
        player.rst[i] = 0
    for i in range(cut, end):
        player.stim[i] = 0
    for i in range(length):
        player.ready[i] = int(rng.random() < 0.7)
    after = cut + 5
    player.place(fresh, after, dense=True)
    capture = await run(dut, player)
    assert not any(cut + 1 < v <= after for v in capture.valid), "TVALID in reset"
    later = [b for b in capture.beats if b[0] > after]
    assert [b[1] for b in later] == fresh.data
    assert field(later[0][2], DROP, 1) == 0 and field(later[0][2], SEQ_LSB, 16) == 701


@cocotb.test()
async def beat_count_table(dut):
    """The admission count equals the data subcarrier count of every case."""
    await start(dut)
    log2 = int(dut.LOG2_NMAX.value)
    rng = random.Random(3)
    cases = []
    for n in (256, 512, 1024, 2048, 4096):
        if n > 1 << log2:
            continue
        for d in (6, 12, 24):
            for sym in (1, 2, 3, 4, 5, 6, 100, 254, 255):
                cases.append((n, d, sym))
    player = Player(8 * len(cases) + 100)
    reset_head(player)
    for i, (n, d, sym) in enumerate(cases):
        word = 1 << 127 | 1 << 126 | 1 << 125 | i << 88
        word |= N_CODES[n] << 81 | D_CODES[d] << 79 | sym << 71 | rng.getrandbits(63)
        player.stim[20 + 8 * i] = word
    seen = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.u_obuf.in_sos_a.value):
                seen.append(int(dut.u_obuf.need_beats_a.value))

    task = cocotb.start_soon(watch())
    capture = await run(dut, player)
    task.cancel()
    expect = [data_count(Config(n=n, d=d, l=n // 4), sym) for n, d, sym in cases]
    assert seen == expect
    assert len(capture.beats) == len(cases)


class Delivered:
    """The packets of a capture without the one cut by a close-out beat."""

    def __init__(self, capture, packets):
        self.drops, self.syms = capture.drops, capture.syms
        self._packets = packets

    def packets(self):
        return self._packets, []


def split_cut(capture, cut, drop_flag=0):
    """Checks the one cut packet and returns the other packets."""
    packets, partial = capture.packets()
    assert not partial, "beats after the last TLAST"
    aborted = [i for i, p in enumerate(packets) if field(p[-1][2], ABORT, 1)]
    assert len(aborted) == 1, f"{len(aborted)} packets closed by an abort beat"
    packet = packets[aborted[0]]
    body, closing = packet[:-1], packet[-1]
    assert closing[1] == 0 and closing[3] == 1
    assert field(closing[2], SEQ_LSB, 16) == cut.seq
    assert field(closing[2], TAG_LSB, 4) == cut.tag
    assert field(closing[2], DROP, 1) == 0 and field(closing[2], FIRST, 1) == 0
    assert 0 < len(body) < len(cut), f"cut after {len(body)} of {len(cut)} beats"
    assert [b[1] for b in body] == cut.data[:len(body)]
    assert all(field(b[2], SEQ_LSB, 16) == cut.seq for b in body)
    assert all(field(b[2], DROP, 1) == drop_flag for b in body)
    return Delivered(capture, packets[:aborted[0]] + packets[aborted[0] + 1:])


def hold_case(rng, case, nmax, seq):
    """Symbols, player, request window and the cut symbol of one case."""
    big = [Symbol(rng, nmax, 24, 1 + i, seq + 10 + i) for i in range(2)]
    small = [Symbol(rng, 256, d, 2 + i, seq + i) for i, d in enumerate((12, 6, 24, 12))]
    length = 4 * (2 * len(big[0]) + sum(len(s) for s in small)) + 12000
    player = Player(length)
    reset_head(player)
    start = 20
    width = 5
    if case == "carry":
        # big[0] is held while big[1] is refused, so small[0] carries the drop
        # flag and is cut
        for i in range(length):
            player.ready[i] = 0
        end = player.place(big[0], start, dense=True)
        refused = end + 20
        end = player.place(big[1], refused, dense=True)
        for i in range(refused + 20, length):
            player.ready[i] = 1
        cut_sos = end + 20
        end = player.place(small[0], cut_sos, dense=True)
        for i in range(cut_sos + 40, cut_sos + 400):
            player.ready[i] = 0
        srst = cut_sos + 100
        player.place(small[1], end + 20, dense=True)
        symbols = [big[0], big[1], small[0], small[1]]
        return symbols, small[0], player, srst, srst + width

    cut = small[0]
    end = player.place(cut, start, dense=True)
    stall = start + 40
    if case == "held":
        # two whole symbols wait behind the stalled cut symbol
        end = player.place(small[1], end + 20, dense=True)
        end = player.place(small[2], end + 20, dense=True)
        srst = end + 50
        release = srst + width + 200
        later = [small[1], small[2], small[3]]
    elif case == "during":
        # one symbol arrives inside the request, one across its end
        srst = start + 200
        width = 2500
        player.place(small[1], end + 20, dense=True)
        end = player.place(small[2], srst + width - 300, dense=True)
        release = srst + width + 100
        later = [small[1], small[2], small[3]]
    else:
        # big[0] is held, and big[1] arrives inside the request without room
        end = player.place(big[0], end + 20, dense=True)
        srst = end + 20
        width = 200
        end = player.place(big[1], srst + 50, dense=True)
        release = srst + width + 100
        later = [big[0], big[1], small[3]]
    for i in range(stall, release):
        player.ready[i] = 0
    player.place(small[3], max(end, release) + 100, dense=True)
    return [cut] + later, cut, player, srst, srst + width


@cocotb.test()
async def soft_reset_withdrawn_keeps_held(dut):
    """A withdrawn request loses only the rest of the cut symbol. Symbols held
    whole and those that arrive during the request are delivered, a symbol
    refused for room is flagged and counted, and a drop flag of the cut
    symbol passes to the next symbol delivered."""
    await start(dut)
    log2 = int(dut.LOG2_NMAX.value)
    rng = random.Random(23)
    for n, case in enumerate(("held", "during", "refused", "carry")):
        symbols, cut, player, srst, withdrawn = hold_case(rng, case, 1 << log2, 900 + 20 * n)
        for i in range(srst, withdrawn):
            player.srst[i] = 1
        capture = await run(dut, player)
        flag = int(case == "carry")
        rest = split_cut(capture, cut, drop_flag=flag)
        kept = [s for s in symbols if s is not cut]
        admitted = scoreboard(rest, kept)
        expect = {"held": [True] * 3, "during": [True] * 3,
                  "refused": [True, False, True], "carry": [True, False, True]}[case]
        assert admitted == expect, f"{case}: admitted {admitted}, expected {expect}"
        assert all(srst < q <= withdrawn + 1 for q in capture.quiet), (
            f"{case}: quiet outside the request")
        assert not set(capture.quiet) & capture.valid
