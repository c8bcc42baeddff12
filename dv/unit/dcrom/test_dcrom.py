# =============================================================================
# test_dcrom.py : window DC removal tables against their formulas
# =============================================================================

import math

import cocotb
from cocotb.triggers import Timer

# Gain of the 14-stage rotator
ROTATOR_GAIN = math.prod(math.sqrt(1 + 4.0 ** -i) for i in range(14))


def rounded(value):
    return math.floor(value + 0.5)


def gain(i):
    """GAIN[i] for i = 32 to 255, 0 elsewhere."""
    if not 32 <= i <= 255:
        return 0
    return rounded(2 ** 12 * math.pi / (ROTATOR_GAIN * math.sin(math.pi * (2 * i + 1) / 1024)))


def mantissa(j):
    return 1 + (2 * j + 1) / 128


def weight(j):
    return rounded(2 ** 22 / mantissa(j) ** 2)


def recip(j):
    return rounded(2 ** 16 / mantissa(j))


async def sweep(dut, port, out, count, expected):
    wrong = []
    for address in range(count):
        getattr(dut, port).value = address
        await Timer(1, unit="ns")
        seen = int(getattr(dut, out).value)
        if seen != expected(address):
            wrong.append((address, expected(address), seen))
    return wrong


@cocotb.test()
async def gain_table(dut):
    """Every address of the loop-gain table, the unused ones below 32 included."""
    dut.weight_addr.value = 0
    dut.recip_addr.value = 0
    wrong = await sweep(dut, "gain_addr", "gain_value", 256, gain)
    assert not wrong, f"{len(wrong)} gain entries differ (address, expected, seen): {wrong[:8]}"


@cocotb.test()
async def weight_table(dut):
    """Every address of the weight table 2^22 / m^2."""
    dut.gain_addr.value = 0
    dut.recip_addr.value = 0
    wrong = await sweep(dut, "weight_addr", "weight_value", 64, weight)
    assert not wrong, f"{len(wrong)} weight entries differ (address, expected, seen): {wrong[:8]}"


@cocotb.test()
async def reciprocal_table(dut):
    """Every address of the reciprocal table 2^16 / m."""
    dut.gain_addr.value = 0
    dut.weight_addr.value = 0
    wrong = await sweep(dut, "recip_addr", "recip_value", 64, recip)
    assert not wrong, f"{len(wrong)} reciprocal entries differ (address, expected, seen): {wrong[:8]}"
