# =============================================================================
# test_common.py : FIFO, RAM and reset wrapper tests
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for name in ("fifo_wr_en", "fifo_rd_en", "sp_en", "sp_wr_en", "dp_wr_en", "dp_rd_en"):
        getattr(dut, name).value = 0
    dut.fifo_wr_data.value = 0
    dut.sp_addr.value = 0
    dut.sp_wr_data.value = 0
    dut.dp_wr_addr.value = 0
    dut.dp_rd_addr.value = 0
    dut.dp_wr_data.value = 0
    dut.rs_in_n.value = 1
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


@cocotb.test()
async def fifo_random_traffic(dut):
    """FIFO order, full and empty flags and count under random traffic."""
    await start(dut)
    rng = random.Random(11)
    depth = int(dut.FIFO_DEPTH.value)
    model = []
    pushed = popped = 0
    for _ in range(3000):
        await FallingEdge(dut.clk)
        assert int(dut.fifo_count.value) == len(model)
        assert int(dut.fifo_full.value) == (len(model) == depth)
        assert int(dut.fifo_empty.value) == (len(model) == 0)
        if model:
            assert int(dut.fifo_rd_data.value) == model[0]
        wr = rng.random() < 0.55 and len(model) < depth
        rd = rng.random() < 0.5 and len(model) > 0
        data = rng.getrandbits(12)
        dut.fifo_wr_en.value = wr
        dut.fifo_wr_data.value = data
        dut.fifo_rd_en.value = rd
        do_pop = rd and model
        do_push = wr and len(model) < depth
        if do_pop:
            model.pop(0)
            popped += 1
        if do_push:
            model.append(data)
            pushed += 1
    assert pushed > 1000 and popped > 1000


@cocotb.test()
async def fifo_reset_mid_traffic(dut):
    """A reset empties the FIFO and a write in the first cycle after it lands."""
    await start(dut)
    for value in range(min(5, int(dut.FIFO_DEPTH.value))):
        await FallingEdge(dut.clk)
        dut.fifo_wr_en.value = 1
        dut.fifo_wr_data.value = value + 1
    await FallingEdge(dut.clk)
    dut.fifo_wr_en.value = 0
    dut.rst_n.value = 0
    await FallingEdge(dut.clk)
    assert int(dut.fifo_empty.value) == 1
    dut.rst_n.value = 1
    dut.fifo_wr_en.value = 1
    dut.fifo_wr_data.value = 0x5A
    await FallingEdge(dut.clk)
    dut.fifo_wr_en.value = 0
    assert int(dut.fifo_count.value) == 1
    assert int(dut.fifo_rd_data.value) == 0x5A


@cocotb.test()
async def ram_sp_and_dp(dut):
    """One-port and register-file wrappers against a dictionary model."""
    await start(dut)
    rng = random.Random(5)
    depth = int(dut.RAM_DEPTH.value)
    # A pool spread over the whole depth keeps reads hitting written words
    pool = rng.sample(range(depth), min(depth, 48)) + [0, depth - 1]
    sp = {}
    dp = {}
    sp_expect = None
    dp_expect = None
    sp_hold = None
    checks = 0
    for _ in range(2000):
        await FallingEdge(dut.clk)
        if sp_expect is not None:
            assert int(dut.sp_rd_data.value) == sp_expect
            checks += 1
        if dp_expect is not None:
            assert int(dut.dp_rd_data.value) == dp_expect
            checks += 1
        sp_addr = rng.choice(pool)
        sp_en = rng.random() < 0.8
        sp_wr = rng.random() < 0.5
        sp_data = rng.getrandbits(12)
        dut.sp_en.value = sp_en
        dut.sp_wr_en.value = sp_wr
        dut.sp_addr.value = sp_addr
        dut.sp_wr_data.value = sp_data
        if sp_en and not sp_wr and sp_addr in sp:
            sp_expect = sp[sp_addr]
            sp_hold = sp_expect
        elif sp_en and not sp_wr:
            sp_expect = None
            sp_hold = None
        else:
            sp_expect = sp_hold
        if sp_en and sp_wr:
            sp[sp_addr] = sp_data

        wr_addr = rng.choice(pool)
        rd_addr = wr_addr if rng.random() < 0.2 else rng.choice(pool)
        wr = rng.random() < 0.6
        rd = rng.random() < 0.7
        data = rng.getrandbits(12)
        dut.dp_wr_en.value = wr
        dut.dp_wr_addr.value = wr_addr
        dut.dp_wr_data.value = data
        dut.dp_rd_en.value = rd
        dut.dp_rd_addr.value = rd_addr
        if rd:
            dp_expect = dp.get(rd_addr)
        if wr:
            dp[wr_addr] = data
    assert checks > 1000


@cocotb.test()
async def reset_sync_release(dut):
    """Assertion is immediate, release takes two clock edges."""
    await start(dut)
    await ClockCycles(dut.clk, 4)
    assert int(dut.rs_out_n.value) == 1
    await Timer(300, unit="ps")
    dut.rs_in_n.value = 0
    await Timer(100, unit="ps")
    assert int(dut.rs_out_n.value) == 0
    await FallingEdge(dut.clk)
    dut.rs_in_n.value = 1
    await RisingEdge(dut.clk)
    await Timer(100, unit="ps")
    assert int(dut.rs_out_n.value) == 0
    await RisingEdge(dut.clk)
    await Timer(100, unit="ps")
    assert int(dut.rs_out_n.value) == 1
