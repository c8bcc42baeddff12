# =============================================================================
# test_regs.py : register block, statistics and interrupt tests
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import regmap_check
from regs_model import (ACT_CFG0, CFG_DEFAULT, CFG_STATUS, COMMIT, CTRL, EV,
                        EV_W, ID, IN_PWR, IRQ_ENABLE, IRQ_STATUS, NCO_INC,
                        PARAM_PORTS, PARAMS, PEND_CFG0, SHD_CFG0, SHD_CFG1,
                        STAT_CLIP, STAT_CTRL, STAT_EVENT, STAT_OVF, STATUS,
                        RegsModel, cfg_bus, cfg_check, cfg_words)

SEED = 0x5EED
MAX_WAIT = 16


# =============================================================================
# Testbench
# =============================================================================
class Tb:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.num_ant = len(dut.reg_ant_en)
        self.log2_nmax = int(dut.LOG2_NMAX.value)
        self.model = RegsModel(self.num_ant, self.log2_nmax)
        self.status = {}
        self.sva_base = None

    # -------------------------------------------------------------------------
    async def start(self):
        self.sva_base = [int(c.sva_errors.value) for c in self.checkers()]
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        self.idle_inputs()

    async def edge(self):
        """Next rising edge plus a small delay: inputs change here, away from
        the edge, so that every simulator samples them alike."""
        await RisingEdge(self.dut.clk)
        await Timer(1, unit="ns")

    def idle_inputs(self):
        dut = self.dut
        for name in ("apb_psel", "apb_penable", "apb_pwrite", "apb_paddr",
                     "apb_pwdata", "apb_pstrb", "apb_pprot", "seq_lock",
                     "seq_search", "seq_demod", "seq_frame", "seq_tag",
                     "seq_apply", "seq_apply_late", "in_pwr", "in_pwr_valid",
                     "in_nco_inc", "in_ovf", "in_clip", "tb_ev"):
            getattr(dut, name).value = 0
        dut.ob_quiet.value = 0
        dut.rp_quiet.value = 0
        self.status = {}

    async def reset(self, cycles=3):
        """rst_n low for some cycles; returns once the block is out of reset."""
        await self.edge()
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await self.edge()
        self.dut.rst_n.value = 1
        while True:
            await self.edge()
            await FallingEdge(self.dut.clk)
            if self.dut.sys_rst_n.value == 1:
                break
        await self.edge()
        self.model.reset()

    async def cycles(self, count):
        for _ in range(count):
            await self.edge()

    # -------------------------------------------------------------------------
    # APB requester (called right after a rising edge, returns after one)
    # -------------------------------------------------------------------------
    def drive_setup(self, write, addr, data, strb):
        dut = self.dut
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = int(write)
        dut.apb_paddr.value = addr
        dut.apb_pwdata.value = data if write else self.rng.getrandbits(32)
        dut.apb_pstrb.value = strb if write else 0
        dut.apb_pprot.value = self.rng.getrandbits(3)

    def drive_idle(self):
        self.dut.apb_psel.value = 0
        self.dut.apb_penable.value = 0
        self.dut.apb_pstrb.value = 0

    async def xfer(self, write, addr, data=0, strb=0xF, on_access=None):
        """One transfer; on_access() runs at the start of every ACCESS cycle."""
        dut = self.dut
        self.drive_setup(write, addr, data, strb)
        await self.edge()
        dut.apb_penable.value = 1
        waits = 0
        while True:
            if on_access:
                on_access()
            await FallingEdge(dut.clk)
            if dut.apb_pready.value == 1:
                break
            waits += 1
            assert waits < MAX_WAIT, f"no PREADY for {addr:#05x}"
            await self.edge()
        rdata = int(dut.apb_prdata.value)
        err = int(dut.apb_pslverr.value)
        await self.edge()
        self.drive_idle()
        return rdata, err, waits

    async def read(self, addr):
        """Read checked against the model (data and PSLVERR)."""
        rdata, err, waits = await self.xfer(False, addr)
        assert waits == 0, f"read {addr:#05x}: {waits} wait states"
        mapped = self.model.mapped(addr)
        assert err == int(not mapped), f"read {addr:#05x}: PSLVERR {err}"
        if mapped:
            want = self.model.read(addr, self.status)
            assert rdata == want, f"read {addr:#05x}: {rdata:#010x}, want {want:#010x}"
        return rdata

    async def write(self, addr, data, strb=0xF, on_access=None, events=0):
        """Write with the model's PSLVERR prediction checked."""
        _, err, waits = await self.xfer(True, addr, data, strb, on_access)
        assert waits == 0, f"write {addr:#05x}: {waits} wait states"
        want_err, illegal = self.model.write(addr, data, strb, events)
        assert err == int(want_err), f"write {addr:#05x} <= {data:#x}/{strb:x}: PSLVERR {err}"
        if illegal:
            self.model.count(EV["CFG_ILLEGAL"])
            self.model.irq_status |= 1 << EV["CFG_ILLEGAL"]
        return err

    # -------------------------------------------------------------------------
    # Stimulus of the other inputs
    # -------------------------------------------------------------------------
    async def pulse(self, ev=0, ovf=0, clip=0, apply=False, late=False):
        """Drives one cycle of events and updates the model."""
        dut = self.dut
        dut.tb_ev.value = ev
        dut.in_ovf.value = ovf
        dut.in_clip.value = clip
        dut.seq_apply.value = int(apply)
        dut.seq_apply_late.value = int(late)
        await self.edge()
        dut.tb_ev.value = 0
        dut.in_ovf.value = 0
        dut.in_clip.value = 0
        dut.seq_apply.value = 0
        dut.seq_apply_late.value = 0
        self.model_events(ev, ovf, clip, apply, late)

    def model_events(self, ev=0, ovf=0, clip=0, apply=False, late=False):
        model = self.model
        bits = ev & ~((1 << EV["CFG_APPLY"]) | (1 << EV["CFG_LATE"]) |
                      (1 << EV["CFG_ILLEGAL"]) | (1 << EV["OVF"]) | (1 << EV["CLIP"]))
        if apply:
            bits |= 1 << EV["CFG_APPLY"]
            if late:
                bits |= 1 << EV["CFG_LATE"]
            model.apply(late)
        if ovf:
            bits |= 1 << EV["OVF"]
        if clip:
            bits |= 1 << EV["CLIP"]
        for bit in range(EV_W):
            if bits >> bit & 1:
                model.count(bit)
        for ant in range(self.num_ant):
            if clip >> ant & 1:
                model.clip[ant] = min(model.clip[ant] + 1, 0xFFFFFFFF)
            if ovf >> ant & 1:
                model.ovf[ant] = min(model.ovf[ant] + 1, 0xFFFFFFFF)
        model.irq_status |= bits
        return bits

    def set_status(self, **fields):
        dut = self.dut
        ports = {"search": dut.seq_search, "lock": dut.seq_lock,
                 "demod": dut.seq_demod, "tag": dut.seq_tag,
                 "frame": dut.seq_frame, "nco": dut.in_nco_inc}
        for name, value in fields.items():
            ports[name].value = value
            self.status[name] = value

    # -------------------------------------------------------------------------
    # Whole-map checks
    # -------------------------------------------------------------------------
    def readable(self):
        addrs = [ID, CTRL, STATUS, CFG_STATUS, SHD_CFG0, SHD_CFG1, COMMIT,
                 ACT_CFG0, ACT_CFG0 + 4, PEND_CFG0, PEND_CFG0 + 4, NCO_INC,
                 IRQ_STATUS, IRQ_ENABLE, STAT_CTRL]
        addrs += [offset for offset, _, _ in PARAMS.values()]
        addrs += [IN_PWR + 4 * a for a in range(self.num_ant)]
        addrs += [STAT_EVENT + 4 * e for e in range(EV_W)]
        addrs += [STAT_CLIP + 4 * a for a in range(self.num_ant)]
        addrs += [STAT_OVF + 4 * a for a in range(self.num_ant)]
        return addrs

    async def read_all(self):
        self.status["srst_done"] = int(self.dut.rx_rst_n.value == 0)
        for addr in self.readable():
            await self.read(addr)

    async def check_ports(self):
        """Samples the outputs mid-cycle and compares them with the model."""
        await FallingEdge(self.dut.clk)
        self._check_ports()
        await self.edge()

    def _check_ports(self):
        dut, model = self.dut, self.model
        for name, port in PARAM_PORTS.items():
            got = int(getattr(dut, port).value)
            assert got == model.params[name], f"{port} = {got:#x}, want {model.params[name]:#x}"
        assert int(dut.reg_rx_enable.value) == model.rx_enable
        assert int(dut.reg_srst_req.value) == model.soft_reset
        assert int(dut.reg_act_cfg.value) == cfg_bus(model.active), "reg_act_cfg"
        assert int(dut.reg_act_tag.value) == model.act_tag, "reg_act_tag"
        assert int(dut.reg_pend_valid.value) == model.pend_valid, "reg_pend_valid"
        if model.pend_valid:
            assert int(dut.reg_pend_cfg.value) == cfg_bus(model.pending), "reg_pend_cfg"
            assert int(dut.reg_pend_frame.value) == model.pend_frame, "reg_pend_frame"
            assert int(dut.reg_pend_now.value) == model.pend_now, "reg_pend_now"

    def checkers(self):
        dut = self.dut
        return [dut.u_regs.u_vz_regs_sva, dut.u_irq.u_vz_irq_sva,
                dut.u_stats.u_vz_stats_sva]

    async def finish(self):
        """Fails the test on any failure counted by the bound checkers."""
        await self.edge()
        for checker, base in zip(self.checkers(), self.sva_base):
            errors = int(checker.sva_errors.value) - base
            assert errors == 0, f"{checker._path}: {errors} assertion failures"

    async def set_shadow(self, cfg):
        word0, word1 = cfg_words(cfg)
        await self.write(SHD_CFG0, word0)
        await self.write(SHD_CFG1, word1)


async def setup(dut, seed):
    tb = Tb(dut, seed)
    await tb.start()
    await tb.reset()
    return tb


def random_legal_cfg(rng, log2_nmax):
    n = rng.randint(0, log2_nmax - 8)
    b = rng.randint(0, 2)
    low, high = 1 << b, 1 << (n + 3)
    if low > high:
        b, low = 0, 1
    return {"n": n, "b": b, "l": rng.randint(low, high), "d": rng.randint(0, 2),
            "m": rng.randint(0, 4), "k": rng.randint(1, 255)}


# =============================================================================
# Tests
# =============================================================================
@cocotb.test()
async def test_reset_values(dut):
    """Every register and output holds its documented reset value."""
    tb = Tb(dut, SEED)
    await tb.start()
    # random inputs while the block starts from random state
    for _ in range(5):
        dut.seq_frame.value = tb.rng.getrandbits(16)
        dut.tb_ev.value = tb.rng.getrandbits(16)
        await tb.edge()
    tb.idle_inputs()

    # rst_n is synchronized: the block leaves reset on the second edge after
    # rst_n rises and the receive path two edges later
    await tb.edge()
    dut.rst_n.value = 0
    await tb.cycles(3)
    await FallingEdge(dut.clk)
    assert dut.sys_rst_n.value == 0 and dut.rx_rst_n.value == 0
    assert dut.apb_pready.value == 0 and dut.irq.value == 0
    await tb.edge()
    dut.rst_n.value = 1
    trace = []
    for _ in range(6):
        await FallingEdge(dut.clk)
        trace.append((int(dut.sys_rst_n.value), int(dut.rx_rst_n.value)))
        await tb.edge()
    assert trace == [(0, 0), (0, 0), (1, 0), (1, 0), (1, 1), (1, 1)], trace
    tb.model.reset()

    await tb.check_ports()
    await FallingEdge(dut.clk)
    assert dut.irq.value == 0
    assert dut.reg_rx_hold.value == 0
    assert dut.reg_act_cfg.value == cfg_bus(CFG_DEFAULT)
    await tb.edge()
    await tb.read_all()

    ident = await tb.read(ID)
    assert (ident >> 8) & 0xF == tb.num_ant
    assert (ident >> 12) & 0xF == tb.log2_nmax
    await tb.finish()


@cocotb.test()
async def test_write_read_strobes(dut):
    """Writable words merge byte lanes by PSTRB and reach their ports."""
    tb = await setup(dut, SEED + 1)
    writable = [offset for offset, _, _ in PARAMS.values()]
    writable += [SHD_CFG0, SHD_CFG1, IRQ_ENABLE]
    for _ in range(6):
        tb.rng.shuffle(writable)
        for addr in writable:
            await tb.write(addr, tb.rng.getrandbits(32), tb.rng.getrandbits(4))
        await tb.check_ports()
        await tb.read_all()

    # control word: both bits and a write with lane 0 off
    await tb.write(CTRL, 0x1)
    await tb.check_ports()
    await tb.write(CTRL, 0x0, strb=0xE)
    await tb.check_ports()
    await tb.write(CTRL, 0xFFFFFFFC)
    await tb.check_ports()
    await tb.read(CTRL)
    await tb.finish()


@cocotb.test()
async def test_unmapped_pslverr(dut):
    """PSLVERR on every unmapped offset, none elsewhere; nothing changes."""
    tb = await setup(dut, SEED + 2)
    for word in range(1 << 10):
        await tb.read(word * 4)
    for _ in range(64):
        await tb.read(tb.rng.getrandbits(12) | tb.rng.randint(1, 3))

    # writes to unmapped and read-only offsets leave the map unchanged
    for word in range(1 << 10):
        addr = word * 4
        if not tb.model.mapped(addr):
            await tb.write(addr, tb.rng.getrandbits(32), tb.rng.getrandbits(4))
    read_only = [ID, STATUS, CFG_STATUS, ACT_CFG0, ACT_CFG0 + 4, PEND_CFG0,
                 PEND_CFG0 + 4, NCO_INC, IN_PWR, STAT_EVENT, STAT_CLIP, STAT_OVF]
    for addr in read_only:
        await tb.write(addr, 0xFFFFFFFF)
    await tb.check_ports()
    await tb.read_all()
    await tb.finish()


@cocotb.test()
async def test_sbc_avg_limits(dut):
    """SBC_AVG takes 1 to 16; 0 and 17 to 31 get PSLVERR and no change."""
    tb = await setup(dut, SEED + 3)
    addr = PARAMS["SBC_AVG"][0]
    for value in (0, 17, 31, 16, 1, 0x20, 0x21, 9):
        await tb.write(addr, value)
        await tb.read(addr)
        await tb.check_ports()
    await tb.write(addr, 0, strb=0xE)
    await tb.read(addr)
    assert int(dut.reg_sbc_avg.value) == 9
    await tb.finish()


@cocotb.test()
async def test_commit_legal_illegal(dut):
    """Commit checks, error cause, illegal event, pending left unchanged."""
    tb = await setup(dut, SEED + 4)
    nmax_code = tb.log2_nmax - 8
    cases = [
        dict(CFG_DEFAULT),
        {"n": nmax_code, "b": 2, "l": 1 << (nmax_code + 3), "d": 2, "m": 4, "k": 255},
        {"n": 0, "b": 0, "l": 1, "d": 0, "m": 0, "k": 1},
        {"n": 0, "b": 2, "l": 4, "d": 0, "m": 0, "k": 1},
        {"n": nmax_code + 1, "b": 1, "l": 8, "d": 1, "m": 1, "k": 1},
        {"n": 7, "b": 1, "l": 8, "d": 1, "m": 1, "k": 1},
        {"n": 1, "b": 3, "l": 8, "d": 1, "m": 1, "k": 1},
        {"n": 1, "b": 1, "l": 8, "d": 3, "m": 1, "k": 1},
        {"n": 1, "b": 1, "l": 8, "d": 1, "m": 5, "k": 1},
        {"n": 1, "b": 2, "l": 3, "d": 1, "m": 1, "k": 1},
        {"n": 1, "b": 0, "l": 17, "d": 1, "m": 1, "k": 1},
        {"n": 1, "b": 0, "l": 0, "d": 1, "m": 1, "k": 1},
        {"n": 1, "b": 0, "l": 4, "d": 1, "m": 1, "k": 0},
        {"n": 6, "b": 3, "l": 0, "d": 3, "m": 7, "k": 0},
    ]
    for _ in range(120):
        cases.append({"n": tb.rng.randint(0, 7), "b": tb.rng.randint(0, 3),
                      "l": tb.rng.choice([0, 1, 2, 4, 8, 16, 32, 64, 128, 129, 255,
                                          tb.rng.randint(0, 255)]),
                      "d": tb.rng.randint(0, 3), "m": tb.rng.randint(0, 7),
                      "k": tb.rng.choice([0, 1, tb.rng.randint(0, 255)])})
    legal = illegal = 0
    for cfg in cases:
        await tb.set_shadow(cfg)
        frame = tb.rng.getrandbits(16)
        now = tb.rng.getrandbits(1)
        await tb.write(COMMIT, frame | (now << 16) | (tb.rng.getrandbits(15) << 17))
        await tb.read(CFG_STATUS)
        await tb.read(PEND_CFG0)
        await tb.read(PEND_CFG0 + 4)
        await tb.check_ports()
        if cfg_check(cfg, tb.log2_nmax):
            illegal += 1
        else:
            legal += 1
    await tb.read(IRQ_STATUS)
    await tb.read(STAT_EVENT + 4 * EV["CFG_ILLEGAL"])
    assert legal > 10 and illegal > 10, (legal, illegal)

    # a commit with a partial strobe is refused outright
    before = dict(tb.model.pending), tb.model.illegal
    await tb.set_shadow({"n": 0, "b": 0, "l": 8, "d": 0, "m": 0, "k": 1})
    await tb.write(COMMIT, 0x1234, strb=0x3)
    assert (dict(tb.model.pending), tb.model.illegal) == before
    await tb.read(CFG_STATUS)
    await tb.read(STAT_EVENT + 4 * EV["CFG_ILLEGAL"])
    await tb.check_ports()
    await tb.finish()


@cocotb.test()
async def test_commit_replace_and_apply(dut):
    """A second commit replaces the first; apply moves it and bumps the tag."""
    tb = await setup(dut, SEED + 5)
    first = random_legal_cfg(tb.rng, tb.log2_nmax)
    second = random_legal_cfg(tb.rng, tb.log2_nmax)
    await tb.set_shadow(first)
    await tb.write(COMMIT, 0x0100)
    await tb.set_shadow(second)
    await tb.write(COMMIT, 0x0200 | (1 << 16))
    await tb.check_ports()
    await tb.read(CFG_STATUS)
    assert tb.model.pending == second

    # application, late flag and tag wrap
    for step in range(18):
        late = step % 3 == 1
        await tb.pulse(apply=True, late=late)
        await tb.edge()
        await tb.check_ports()
        await tb.read(CFG_STATUS)
        await tb.read(ACT_CFG0)
        await tb.read(ACT_CFG0 + 4)
        await tb.read(PEND_CFG0)
        cfg = random_legal_cfg(tb.rng, tb.log2_nmax)
        await tb.set_shadow(cfg)
        await tb.write(COMMIT, tb.rng.getrandbits(17))
    assert tb.model.act_tag == 18 % 16

    # an application with nothing pending moves nothing
    await tb.pulse(apply=True)
    await tb.pulse(apply=True, late=True)
    await tb.edge()
    await tb.check_ports()
    await tb.read(CFG_STATUS)
    await tb.read(STAT_EVENT + 4 * EV["CFG_APPLY"])
    await tb.read(STAT_EVENT + 4 * EV["CFG_LATE"])
    await tb.read(IRQ_STATUS)

    # shadow edits after a commit leave the pending set alone
    await tb.set_shadow(random_legal_cfg(tb.rng, tb.log2_nmax))
    await tb.write(COMMIT, 0x0042)
    await tb.write(SHD_CFG1, 0x00FF0001)
    await tb.read(PEND_CFG0 + 4)
    await tb.check_ports()
    await tb.finish()


@cocotb.test()
async def test_commit_meets_apply(dut):
    """A commit completing in the apply cycle becomes the next pending set."""
    tb = await setup(dut, SEED + 6)
    old = random_legal_cfg(tb.rng, tb.log2_nmax)
    new = random_legal_cfg(tb.rng, tb.log2_nmax)
    await tb.set_shadow(old)
    await tb.write(COMMIT, 0x0010)
    await tb.set_shadow(new)

    def apply_now():
        dut.seq_apply.value = 1

    await tb.xfer(True, COMMIT, 0x0011, on_access=apply_now)
    dut.seq_apply.value = 0
    tb.model_events(apply=True)
    tb.model.write(COMMIT, 0x0011, 0xF)
    await tb.check_ports()
    assert tb.model.active == old and tb.model.pending == new
    assert int(dut.reg_pend_valid.value) == 1
    await tb.read(CFG_STATUS)
    await tb.read(ACT_CFG0 + 4)

    # the same with nothing pending before: the apply is ignored
    await tb.pulse(apply=True)
    await tb.set_shadow(old)
    await tb.xfer(True, COMMIT, 0x0012, on_access=apply_now)
    dut.seq_apply.value = 0
    tb.model_events(apply=True)
    tb.model.write(COMMIT, 0x0012, 0xF)
    await tb.check_ports()
    assert tb.model.pending == old and tb.model.pend_valid == 1
    await tb.read(CFG_STATUS)

    # an illegal commit in the apply cycle: the apply goes ahead
    await tb.set_shadow({"n": 0, "b": 0, "l": 9, "d": 0, "m": 0, "k": 1})
    await tb.xfer(True, COMMIT, 0x0013, on_access=apply_now)
    dut.seq_apply.value = 0
    tb.model_events(apply=True)
    _, illegal = tb.model.write(COMMIT, 0x0013, 0xF)
    assert illegal
    tb.model.count(EV["CFG_ILLEGAL"])
    tb.model.irq_status |= 1 << EV["CFG_ILLEGAL"]
    await tb.check_ports()
    await tb.read(CFG_STATUS)
    await tb.read(IRQ_STATUS)
    await tb.finish()


@cocotb.test()
async def test_irq_w1c_meets_set(dut):
    """W1C and a hardware set of one bit in one cycle leave the bit set."""
    tb = await setup(dut, SEED + 7)
    plain = [b for b in range(EV_W) if b not in
             (EV["CFG_APPLY"], EV["CFG_LATE"], EV["CFG_ILLEGAL"], EV["OVF"], EV["CLIP"])]
    all_plain = sum(1 << b for b in plain)
    await tb.pulse(ev=all_plain, ovf=1, clip=1)
    await tb.edge()
    await tb.read(IRQ_STATUS)
    assert dut.irq.value == 0

    # enable one bit: the line follows one edge after the enable
    await tb.write(IRQ_ENABLE, 1 << EV["LOCK_LOST"])
    await FallingEdge(dut.clk)
    assert dut.irq.value == 0
    await tb.edge()
    await FallingEdge(dut.clk)
    assert dut.irq.value == 1
    await tb.edge()

    for trial in range(24):
        mask = tb.rng.getrandbits(16)
        strb = tb.rng.choice([0x3, 0x1, 0x2, 0xF, 0xC])
        race = 1 << tb.rng.choice(plain)

        def set_now():
            dut.tb_ev.value = race

        await tb.xfer(True, IRQ_STATUS, mask, strb=strb, on_access=set_now)
        dut.tb_ev.value = 0
        tb.model.write(IRQ_STATUS, mask, strb, events_same_cycle=race)
        tb.model_events(ev=race)
        got = await tb.read(IRQ_STATUS)
        assert got & race, f"trial {trial}: set lost against W1C"
        await tb.pulse(ev=tb.rng.getrandbits(16) & all_plain)

    # line follows status and enable, one edge behind the status bits
    await tb.write(IRQ_STATUS, 0xFFFF)
    await tb.write(IRQ_ENABLE, 0xFFFF)
    await tb.cycles(2)
    await FallingEdge(dut.clk)
    assert dut.irq.value == 0
    await tb.edge()
    await tb.pulse(ev=1 << EV["PRE_MISS"])
    await FallingEdge(dut.clk)
    assert dut.irq.value == 0
    await tb.edge()
    await FallingEdge(dut.clk)
    assert dut.irq.value == 1
    await tb.edge()
    await tb.write(IRQ_ENABLE, 0xFFFF & ~(1 << EV["PRE_MISS"]))
    await FallingEdge(dut.clk)
    assert dut.irq.value == 1
    await tb.edge()
    await FallingEdge(dut.clk)
    assert dut.irq.value == 0
    await tb.edge()
    await tb.read(IRQ_STATUS)

    # a W1C of the last enabled bit drops the line one edge later
    await tb.write(IRQ_ENABLE, 0xFFFF)
    await tb.cycles(2)
    await FallingEdge(dut.clk)
    assert dut.irq.value == 1
    await tb.edge()
    await tb.write(IRQ_STATUS, 1 << EV["PRE_MISS"])
    await FallingEdge(dut.clk)
    assert dut.irq.value == 1
    await tb.edge()
    await FallingEdge(dut.clk)
    assert dut.irq.value == 0
    await tb.edge()
    await tb.read(IRQ_STATUS)
    await tb.finish()


@cocotb.test()
async def test_stats_clear_meets_event(dut):
    """A clear and an event in one cycle leave the counter at one."""
    tb = await setup(dut, SEED + 8)
    full = (1 << tb.num_ant) - 1
    for _ in range(40):
        await tb.pulse(ev=tb.rng.getrandbits(16), ovf=tb.rng.getrandbits(tb.num_ant),
                       clip=tb.rng.getrandbits(tb.num_ant))
    await tb.edge()
    await tb.read_all()

    for trial in range(6):
        race_ev = tb.rng.getrandbits(16)
        race_ovf = tb.rng.getrandbits(tb.num_ant)
        race_clip = full if trial == 0 else tb.rng.getrandbits(tb.num_ant)

        def event_now():
            dut.tb_ev.value = race_ev
            dut.in_ovf.value = race_ovf
            dut.in_clip.value = race_clip

        await tb.xfer(True, STAT_CTRL, 1, on_access=event_now)
        dut.tb_ev.value = 0
        dut.in_ovf.value = 0
        dut.in_clip.value = 0
        tb.model.write(STAT_CTRL, 1, 0xF)
        tb.model_events(ev=race_ev, ovf=race_ovf, clip=race_clip)
        await tb.read_all()
        for _ in range(tb.rng.randint(1, 5)):
            await tb.pulse(ev=tb.rng.getrandbits(16), ovf=tb.rng.getrandbits(tb.num_ant),
                           clip=tb.rng.getrandbits(tb.num_ant))

    # a clear word without bit 0, or with lane 0 off, clears nothing
    await tb.write(STAT_CTRL, 0xFFFFFFFE)
    await tb.write(STAT_CTRL, 0x1, strb=0xE)
    await tb.edge()
    await tb.read_all()
    await tb.finish()


@cocotb.test()
async def test_stats_saturate(dut):
    """Counters stop at all ones and restart from a clear."""
    tb = await setup(dut, SEED + 9)
    top = 0xFFFFFFFF
    # the counter checker is off for the cycle of the deposit
    dut.u_stats.u_vz_stats_sva.sva_disable.value = 1
    for index in range(EV_W + 2 * tb.num_ant):
        dut.u_stats.count_q[index].value = top - 2
    await tb.edge()
    await tb.edge()
    dut.u_stats.u_vz_stats_sva.sva_disable.value = 0
    tb.model.events = [top - 2] * EV_W
    tb.model.clip = [top - 2] * tb.num_ant
    tb.model.ovf = [top - 2] * tb.num_ant
    full = (1 << tb.num_ant) - 1
    for _ in range(4):
        await tb.pulse(ev=0xFFFF, ovf=full, clip=full)
    await tb.edge()
    await tb.read_all()
    assert tb.model.events[0] == top
    await tb.write(STAT_CTRL, 1)
    await tb.read_all()
    await tb.finish()


@cocotb.test()
async def test_status_and_measurements(dut):
    """Status fields, latched power, live NCO increment, per-antenna counts."""
    tb = await setup(dut, SEED + 10)
    for _ in range(8):
        tb.set_status(search=tb.rng.getrandbits(1), lock=tb.rng.getrandbits(1),
                      demod=tb.rng.getrandbits(1), tag=tb.rng.getrandbits(4),
                      frame=tb.rng.getrandbits(16), nco=tb.rng.getrandbits(32))
        await tb.edge()
        await tb.read(STATUS)
        await tb.read(NCO_INC)

        power = [tb.rng.getrandbits(32) for _ in range(tb.num_ant)]
        dut.in_pwr.value = sum(p << (32 * a) for a, p in enumerate(power))
        dut.in_pwr_valid.value = 1
        await tb.edge()
        dut.in_pwr_valid.value = 0
        tb.model.power = power
        # new values without the strobe are not taken
        dut.in_pwr.value = tb.rng.getrandbits(32 * tb.num_ant)
        await tb.edge()
        for ant in range(tb.num_ant):
            await tb.read(IN_PWR + 4 * ant)

        for _ in range(3):
            await tb.pulse(ovf=tb.rng.getrandbits(tb.num_ant),
                           clip=tb.rng.getrandbits(tb.num_ant))
        await tb.edge()
        for ant in range(tb.num_ant):
            await tb.read(STAT_CLIP + 4 * ant)
            await tb.read(STAT_OVF + 4 * ant)
        await tb.read(STAT_EVENT + 4 * EV["OVF"])
        await tb.read(STAT_EVENT + 4 * EV["CLIP"])
    await tb.finish()


@cocotb.test()
async def test_soft_reset(dut):
    """Soft reset handshake with ob_quiet and rp_quiet; state kept; APB live."""
    tb = await setup(dut, SEED + 11)
    cfg = random_legal_cfg(tb.rng, tb.log2_nmax)
    await tb.set_shadow(cfg)
    await tb.write(COMMIT, 0x0777)
    await tb.write(PARAMS["WIN_HYST"][0], 0x5A)
    await tb.write(IRQ_ENABLE, 0x00F0)
    await tb.pulse(ev=0x00F0)
    await tb.write(CTRL, 0x1)

    # request without quiet streams: no hold
    await tb.write(CTRL, 0x3)
    await tb.check_ports()
    for quiet in ((0, 0), (1, 0), (0, 1), (1, 0)):
        dut.ob_quiet.value, dut.rp_quiet.value = quiet
        for _ in range(3):
            await FallingEdge(dut.clk)
            assert dut.reg_rx_hold.value == 0 and dut.rx_rst_n.value == 1
        await tb.edge()
    await tb.read(STATUS)

    # both quiet: hold at the next edge, receive path in reset at once
    dut.ob_quiet.value = 1
    dut.rp_quiet.value = 1
    await tb.edge()
    await FallingEdge(dut.clk)
    assert dut.reg_rx_hold.value == 1
    assert dut.rx_rst_n.value == 0
    await tb.edge()

    # quiet may drop once the hold is in; everything else answers as before
    dut.ob_quiet.value = 0
    dut.rp_quiet.value = 0
    tb.status["srst_done"] = 1
    await tb.read(STATUS)
    await tb.read_all()
    await tb.write(PARAMS["WIN_HYST"][0], 0x33)
    await tb.pulse(ev=1 << EV["SYM_OUT"])
    await tb.read(STAT_EVENT + 4 * EV["SYM_OUT"])
    await tb.check_ports()
    await FallingEdge(dut.clk)
    assert dut.reg_rx_hold.value == 1 and dut.rx_rst_n.value == 0
    await tb.edge()

    # release: the hold falls with the request, rx_rst_n two edges later
    await tb.write(CTRL, 0x1)
    trace = []
    for _ in range(4):
        await FallingEdge(dut.clk)
        trace.append((int(dut.reg_srst_req.value), int(dut.reg_rx_hold.value),
                      int(dut.rx_rst_n.value)))
        if len(trace) < 4:
            await tb.edge()
    assert trace == [(0, 0, 0), (0, 0, 0), (0, 0, 1), (0, 0, 1)], trace
    await tb.edge()
    # first cycle after the receive path leaves reset: a write and reads
    await tb.write(PARAMS["WIN_HYST"][0], 0x44)
    tb.status["srst_done"] = 0
    await tb.read(STATUS)
    await tb.read(PARAMS["WIN_HYST"][0])
    await tb.read_all()
    await tb.check_ports()

    # a request withdrawn before the streams are quiet never resets
    await tb.write(CTRL, 0x3)
    await tb.cycles(4)
    await tb.write(CTRL, 0x1)
    dut.ob_quiet.value = 1
    dut.rp_quiet.value = 1
    for _ in range(4):
        await FallingEdge(dut.clk)
        assert dut.rx_rst_n.value == 1 and dut.reg_rx_hold.value == 0
    await tb.edge()

    # streams already quiet: the hold still waits one whole cycle of request
    await tb.write(CTRL, 0x3)
    trace = []
    for _ in range(3):
        await FallingEdge(dut.clk)
        trace.append((int(dut.reg_srst_req.value), int(dut.reg_rx_hold.value),
                      int(dut.rx_rst_n.value)))
        await tb.edge()
    assert trace == [(1, 0, 1), (1, 1, 0), (1, 1, 0)], trace
    await tb.write(CTRL, 0x0)
    tb.status["srst_done"] = 1
    await tb.read(STATUS)
    await tb.cycles(2)
    tb.status["srst_done"] = 0
    await tb.read(STATUS)
    dut.ob_quiet.value = 0
    dut.rp_quiet.value = 0
    await tb.finish()


@cocotb.test()
async def test_apb_across_reset(dut):
    """No PREADY in reset; access in the first cycle after rst_n; reset mid-write."""
    tb = await setup(dut, SEED + 12)
    hyst = PARAMS["WIN_HYST"][0]
    await tb.write(hyst, 0x77)

    # reset in the ACCESS phase of a write: PREADY drops, nothing is written
    tb.drive_setup(True, hyst, 0x11, 0xF)
    await tb.edge()
    dut.apb_penable.value = 1
    await Timer(2, unit="ns")
    dut.rst_n.value = 0
    await Timer(1, unit="ns")
    assert dut.sys_rst_n.value == 0
    assert dut.apb_pready.value == 0 and dut.apb_pslverr.value == 0
    tb.model.reset()

    # a read held through reset waits; the block answers after release
    tb.drive_setup(False, hyst, 0, 0)
    await tb.edge()
    dut.apb_penable.value = 1
    for _ in range(4):
        await FallingEdge(dut.clk)
        assert dut.apb_pready.value == 0
        await tb.edge()
    dut.rst_n.value = 1
    ready_at = None
    for step in range(8):
        await FallingEdge(dut.clk)
        if dut.sys_rst_n.value == 1 and ready_at is None:
            out_at = step
            ready_at = -1
        if dut.apb_pready.value == 1:
            ready_at = step
            break
        await tb.edge()
    assert ready_at == out_at + 1, (out_at, ready_at)
    assert int(dut.apb_prdata.value) == PARAMS["WIN_HYST"][2]
    assert dut.apb_pslverr.value == 0
    await tb.edge()
    tb.drive_idle()
    await tb.edge()
    await tb.read_all()
    await tb.check_ports()

    # setup in the first cycle with sys_rst_n high: zero wait states
    for write in (True, False):
        dut.rst_n.value = 0
        await tb.cycles(2)
        dut.rst_n.value = 1
        while True:
            await tb.edge()
            await Timer(1, unit="ns")
            if dut.sys_rst_n.value == 1:
                break
        # this rising edge was the one that released sys_rst_n
        tb.model.reset()
        if write:
            await tb.write(hyst, 0x66)
        else:
            await tb.read(STAT_EVENT)
        await tb.read(hyst)
        await tb.check_ports()
    await tb.finish()


@cocotb.test()
async def test_random_traffic(dut):
    """Random transfers, commits, applications and events against the model."""
    tb = await setup(dut, SEED + 13)
    addrs = tb.readable()
    writable = [offset for offset, _, _ in PARAMS.values()] + [
        CTRL, SHD_CFG0, SHD_CFG1, IRQ_ENABLE, IRQ_STATUS, STAT_CTRL, COMMIT]
    for _ in range(400):
        op = tb.rng.random()
        if op < 0.35:
            await tb.read(tb.rng.choice(addrs))
        elif op < 0.6:
            addr = tb.rng.choice(writable)
            data = tb.rng.getrandbits(32)
            if addr == CTRL:
                data &= ~0x2
            if addr == STAT_CTRL:
                data &= 0xFFFFFFFE | int(tb.rng.random() < 0.2)
            await tb.write(addr, data, tb.rng.getrandbits(4) | (0xF if addr == COMMIT else 0))
        elif op < 0.7:
            await tb.set_shadow(random_legal_cfg(tb.rng, tb.log2_nmax))
        elif op < 0.8:
            await tb.pulse(apply=True, late=tb.rng.random() < 0.3)
            await tb.edge()
        elif op < 0.95:
            await tb.pulse(ev=tb.rng.getrandbits(16), ovf=tb.rng.getrandbits(tb.num_ant),
                           clip=tb.rng.getrandbits(tb.num_ant))
            await tb.edge()
        else:
            await tb.read(tb.rng.getrandbits(12))
        if tb.rng.random() < 0.05:
            await tb.cycles(tb.rng.randint(1, 3))
        await tb.check_ports()
    await tb.read_all()
    await tb.finish()


@cocotb.test()
async def test_header_matches_regmap(dut):
    """sw/vz_ofdmrx_regs.h agrees with rtl/include/vz_regmap.vh."""
    await Timer(1, unit="ns")
    problems = regmap_check.check(verbose=False)
    for problem in problems:
        dut._log.error(problem)
    assert not problems, f"{len(problems)} header mismatches"
