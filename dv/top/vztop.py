# =============================================================================
# vztop.py : stimulus, capture, register access and scoreboard of the top
# =============================================================================

import os
import pathlib
from dataclasses import dataclass, field

import numpy as np

from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

from vzmodel.layout import read_includes

ROOT = pathlib.Path(__file__).resolve().parents[2]

# -----------------------------------------------------------------------------
# Include files
# -----------------------------------------------------------------------------
HDL = read_includes(("vz_ports.vh", "vz_defs.vh", "vz_desc.vh", "vz_stream.vh",
                     "vz_events.vh", "vz_regmap.vh"))


def field_of(word, lsb, width):
    return (int(word) >> lsb) & ((1 << width) - 1)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def decode_desc(word):
    h = HDL
    return dict(
        seq=field_of(word, h["DESC_SEQ_LSB"], h["SEQ_W"]),
        frame=field_of(word, h["DESC_FRAME_LSB"], h["FRAME_W"]),
        sym=field_of(word, h["DESC_SYM_LSB"], h["SYMIDX_W"]),
        tag=field_of(word, h["DESC_TAG_LSB"], h["TAG_W"]),
        n_code=field_of(word, h["DESC_N_LSB"], h["NCODE_W"]),
        l_code=field_of(word, h["DESC_L_LSB"], h["LCODE_W"]),
        b_code=field_of(word, h["DESC_B_LSB"], h["BCODE_W"]),
        d_code=field_of(word, h["DESC_D_LSB"], h["DCODE_W"]),
        m_code=field_of(word, h["DESC_M_LSB"], h["MCODE_W"]),
        k=field_of(word, h["DESC_K_LSB"], h["KDATA_W"]),
        move=signed(field_of(word, h["DESC_MOVE_LSB"], h["DESC_MOVE_W"]), h["DESC_MOVE_W"]),
        flags=field_of(word, h["DESC_FLAG_LSB"], h["DESC_FLAG_W"]),
        bexp=signed(field_of(word, h["DESC_BEXP_LSB"], h["DESC_BEXP_W"]), h["DESC_BEXP_W"]),
    )


def decode_sb_user(word):
    h = HDL
    return dict(
        seq=field_of(word, h["SBU_SEQ_LSB"], h["SBU_SC_LSB"] - h["SBU_SEQ_LSB"]),
        subcarrier=signed(field_of(word, h["SBU_SC_LSB"], h["SC_W"]), h["SC_W"]),
        csi=field_of(word, h["SBU_CSI_LSB"], h["CSI_W"]),
        tag=field_of(word, h["SBU_TAG_LSB"], h["TAG_W"]),
        drop=field_of(word, h["SBU_DROP_BIT"], 1),
        abort=field_of(word, h["SBU_ABORT_BIT"], 1),
        symbol_mode=field_of(word, h["SBU_SYMMODE_BIT"], 1),
        first=field_of(word, h["SBU_FIRST_BIT"], 1),
    )


# -----------------------------------------------------------------------------
# Player files
# -----------------------------------------------------------------------------


def write_player(strobes, directory=".", chunk=262144):
    """Chunked hex files of per-cycle words; returns the cycle count."""
    valid, data_i, data_q = strobes.valid, strobes.i, strobes.q
    cycles, num_ant = valid.shape
    digits = (num_ant * 33 + 3) // 4
    nibbles = np.zeros((cycles, digits), dtype=np.uint8)

    def put(value, first_digit, width_digits):
        value = value.astype(np.int64) & ((1 << (4 * width_digits)) - 1)
        for d in range(width_digits):
            nibbles[:, first_digit + width_digits - 1 - d] = (value >> (4 * d)) & 0xF

    # digits are most significant first: valid, Q of antennas high to low, I
    top = digits - 8 * num_ant
    valid_word = (valid.astype(np.int64) << np.arange(num_ant)).sum(axis=1)
    put(valid_word, 0, top)
    for a in range(num_ant):
        put(data_q[:, a], top + 4 * (num_ant - 1 - a), 4)
        put(data_i[:, a], top + 4 * num_ant + 4 * (num_ant - 1 - a), 4)
    table = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)
    text = np.concatenate([table[nibbles], np.full((cycles, 1), ord("\n"), np.uint8)], axis=1)
    directory = pathlib.Path(directory)
    for old in directory.glob("player_*.hex"):
        old.unlink()
    for index, first in enumerate(range(0, max(cycles, 1), chunk)):
        (directory / f"player_{index}.hex").write_bytes(text[first: first + chunk].tobytes())
    return cycles


# -----------------------------------------------------------------------------
# Captured transfers
# -----------------------------------------------------------------------------


@dataclass
class Beat:
    cycle: int
    data: int
    user: int
    last: int


def read_capture(path, epoch):
    beats = []
    path = pathlib.Path(path)
    if not path.exists():
        return beats
    for line in path.read_text().splitlines():
        parts = line.split()
        if len(parts) != 5 or int(parts[0]) != epoch:
            continue
        beats.append(Beat(int(parts[1]), int(parts[2], 16), int(parts[3], 16), int(parts[4])))
    return beats


@dataclass
class OutSymbol:
    beats: list = field(default_factory=list)

    @property
    def users(self):
        return [decode_sb_user(b.user) for b in self.beats]

    @property
    def seq(self):
        return self.users[0]["seq"]


def split_symbols(beats):
    """Soft-bit beats grouped by TLAST; an unterminated tail is returned apart."""
    symbols = []
    current = OutSymbol()
    for beat in beats:
        current.beats.append(beat)
        if beat.last:
            symbols.append(current)
            current = OutSymbol()
    return symbols, current


def read_windows(path, epoch, num_ant):
    """FFT input windows as (descriptor, samples[num_ant, N]) pairs.

    Flags that rise inside a window are ORed into its descriptor. Windows
    without exactly N groups (cut by a reset, or still open at the end of
    the file) are returned apart, as a second list.
    """
    windows = []
    cut = []
    path = pathlib.Path(path)
    if not path.exists():
        return windows, cut
    desc = None
    rows = []

    def close():
        if desc is None:
            return
        size = len(rows) - len(rows) % num_ant
        data = np.array(rows[:size], dtype=np.int64).reshape(-1, num_ant, 2)
        samples = (data[:, :, 0] + 1j * data[:, :, 1]).T
        if len(rows) == num_ant * (256 << desc["n_code"]):
            windows.append((desc, samples))
        else:
            cut.append((desc, samples))

    for line in path.read_text().splitlines():
        parts = line.split()
        if int(parts[0]) != epoch:
            continue
        if parts[1] == "S":
            close()
            desc = decode_desc(int(parts[2], 16))
            rows = []
        elif parts[1] == "F":
            desc["flags"] |= decode_desc(int(parts[2], 16))["flags"]
        else:
            rows.append((signed(int(parts[2], 16), 16), signed(int(parts[3], 16), 16)))
    close()
    return windows, cut


# -----------------------------------------------------------------------------
# Harness control
# -----------------------------------------------------------------------------


class Harness:
    """Drives the harness inputs and the APB port of tb_top."""

    # Capture files hold every test of one simulation, so epochs run on
    # across tests.
    last_epoch = 0

    def __init__(self, dut):
        self.dut = dut
        self.num_ant = int(dut.NUM_ANT.value)
        self.log2_nmax = int(dut.LOG2_NMAX.value)
        self.epoch = Harness.last_epoch

    def idle_inputs(self):
        d = self.dut
        for name in ("apb_psel", "apb_penable", "apb_pwrite", "apb_paddr", "apb_pwdata",
                     "apb_pprot", "player_start", "player_cycles", "ready_load",
                     "sb_ready_mode", "sb_ready_chance", "sb_stall_len", "sb_ready_low",
                     "sb_stall_at_last",
                     "rp_ready_mode", "rp_ready_chance", "rp_ready_low", "capture_flush",
                     "capture_windows"):
            getattr(d, name).value = 0
        d.apb_pstrb.value = 0
        d.sb_stall_period.value = 1
        d.sb_ready_seed.value = 1
        d.rp_ready_seed.value = 2
        d.capture_epoch.value = self.epoch

    async def reset(self, cycles=8):
        self.dut.rst_n.value = 0
        await ClockCycles(self.dut.clk, cycles)
        await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    def new_epoch(self):
        Harness.last_epoch += 1
        self.epoch = Harness.last_epoch
        self.dut.capture_epoch.value = self.epoch
        return self.epoch

    # APB4 -------------------------------------------------------------------
    async def apb(self, address, data=None, timeout=64):
        """One transfer, started at a falling edge; returns (data, slverr).

        PREADY, PRDATA and PSLVERR are sampled once settled in the half cycle
        before the rising edge that completes the transfer.
        """
        d = self.dut
        await FallingEdge(d.clk)
        d.apb_psel.value = 1
        d.apb_penable.value = 0
        d.apb_pwrite.value = int(data is not None)
        d.apb_pstrb.value = 0 if data is None else 0xF
        d.apb_paddr.value = address
        d.apb_pwdata.value = 0 if data is None else data & 0xFFFFFFFF
        await FallingEdge(d.clk)
        d.apb_penable.value = 1
        for _ in range(timeout):
            await ReadOnly()
            if int(d.apb_pready.value):
                rdata = int(d.apb_prdata.value) if data is None else None
                error = int(d.apb_pslverr.value)
                break
            await FallingEdge(d.clk)
        else:
            raise AssertionError(f"APB access to 0x{address:03x} got no PREADY")
        await RisingEdge(d.clk)
        await FallingEdge(d.clk)
        d.apb_psel.value = 0
        d.apb_penable.value = 0
        d.apb_pwrite.value = 0
        return rdata, error

    async def apb_sequence(self, transfers, start_when=None, timeout=64):
        """Back-to-back transfers [(address, data or None)].

        The first SETUP cycle is the first cycle whose counter value satisfies
        start_when. Returns one (data, slverr, setup cycle, last access cycle)
        per transfer.
        """
        d = self.dut
        results = []
        await FallingEdge(d.clk)
        while start_when is not None and not start_when(int(d.cycle.value)):
            await FallingEdge(d.clk)
        for address, data in transfers:
            setup = int(d.cycle.value)
            d.apb_psel.value = 1
            d.apb_penable.value = 0
            d.apb_pwrite.value = int(data is not None)
            d.apb_pstrb.value = 0 if data is None else 0xF
            d.apb_paddr.value = address
            d.apb_pwdata.value = 0 if data is None else data & 0xFFFFFFFF
            await FallingEdge(d.clk)
            d.apb_penable.value = 1
            for _ in range(timeout):
                await ReadOnly()
                if int(d.apb_pready.value):
                    results.append((int(d.apb_prdata.value) if data is None else None,
                                    int(d.apb_pslverr.value), setup, int(d.cycle.value)))
                    break
                await FallingEdge(d.clk)
            else:
                raise AssertionError(f"APB access to 0x{address:03x} got no PREADY")
            await RisingEdge(d.clk)
            await FallingEdge(d.clk)
        d.apb_psel.value = 0
        d.apb_penable.value = 0
        d.apb_pwrite.value = 0
        return results

    async def read(self, name, index=0):
        address = HDL[f"RA_{name}"] + index * HDL.get(f"RS_{name}", 4)
        value, error = await self.apb(address)
        assert not error, f"read of {name} answered with PSLVERR"
        return value

    async def write(self, name, value, index=0):
        address = HDL[f"RA_{name}"] + index * HDL.get(f"RS_{name}", 4)
        _, error = await self.apb(address, value)
        assert not error, f"write of {name} answered with PSLVERR"

    @staticmethod
    def field(value, reg, name):
        return field_of(value, HDL[f"RF_{reg}_{name}_LSB"], HDL[f"RF_{reg}_{name}_W"])

    async def statistic(self, event):
        return await self.read("STAT_EVENT", HDL[f"EV_{event}"])

    async def configure(self, cfg, frame=0, immediate=True):
        """Shadow words and a commit, immediate or at a frame number."""
        h = HDL
        codes = cfg.codes()
        word0 = ((codes["n"] << h["RF_CFG0_N_LSB"]) | (codes["b"] << h["RF_CFG0_B_LSB"])
                 | (codes["d"] << h["RF_CFG0_D_LSB"]) | (codes["m"] << h["RF_CFG0_MOD_LSB"]))
        word1 = (codes["l"] << h["RF_CFG1_L_LSB"]) | (codes["k"] << h["RF_CFG1_K_LSB"])
        await self.write("SHD_CFG0", word0)
        await self.write("SHD_CFG1", word1)
        commit = ((frame & ((1 << h["RF_COMMIT_FRAME_W"]) - 1)) << h["RF_COMMIT_FRAME_LSB"]
                  | int(immediate) << h["RF_COMMIT_IMMEDIATE_LSB"])
        await self.write("COMMIT", commit)

    async def enable(self, on=True):
        await self.write("CTRL", int(on) << HDL["RF_CTRL_RX_ENABLE_LSB"])

    # Stimulus and capture -------------------------------------------------------
    async def play(self, cycles):
        d = self.dut
        await FallingEdge(d.clk)
        d.player_cycles.value = cycles
        d.player_start.value = 1
        await FallingEdge(d.clk)
        d.player_start.value = 0

    async def wait_player(self, limit):
        for _ in range(0, limit, 4096):
            if not int(self.dut.player_busy.value):
                return
            await ClockCycles(self.dut.clk, 4096)
        raise AssertionError("the player did not finish")

    async def flush(self):
        d = self.dut
        await FallingEdge(d.clk)
        d.capture_flush.value = 1
        await FallingEdge(d.clk)
        d.capture_flush.value = 0
        await ClockCycles(d.clk, 2)

    def soft_bits(self):
        return read_capture(pathlib.Path(os.getcwd()) / "sb_capture.txt", self.epoch)

    def reports(self, epoch=None):
        return read_capture(pathlib.Path(os.getcwd()) / "rp_capture.txt",
                            self.epoch if epoch is None else epoch)

    def windows(self, epoch=None):
        """Complete windows of the epoch and the windows cut short."""
        return read_windows(pathlib.Path(os.getcwd()) / "win_capture.txt",
                            self.epoch if epoch is None else epoch, self.num_ant)

    def ready(self, port, mode=0, chance=0, stall_len=0, stall_period=1, seed=1,
              stall_at_last=False):
        d = self.dut
        getattr(d, f"{port}_ready_mode").value = mode
        getattr(d, f"{port}_ready_chance").value = chance
        getattr(d, f"{port}_ready_seed").value = seed
        if port == "sb":
            d.sb_stall_len.value = stall_len
            d.sb_stall_period.value = stall_period
            d.sb_stall_at_last.value = int(stall_at_last)
