# =============================================================================
# test_cordic.py : CORDIC against its bit-exact model and NumPy
# =============================================================================

import math

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import cordic_model


def params(dut):
    return (int(dut.IN_W.value), int(dut.ANGLE_W.value), int(dut.STAGES.value))


def signed(value, width):
    value = int(value)
    return value - (1 << width) if value >> (width - 1) else value


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.in_valid.value = 0
    dut.in_rotate.value = 0
    dut.in_x.value = 0
    dut.in_y.value = 0
    dut.in_angle.value = 0
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def run_vectors(dut, x, y, angle, rotate, gaps, reset_at=None):
    """Drive one vector per listed cycle; return outputs with their in-cycle."""
    in_w, angle_w, stages = params(dut)
    mask_x = (1 << in_w) - 1
    mask_a = (1 << angle_w) - 1
    lat = cordic_model.latency(stages)
    issued = {}
    outputs = []
    cycle = 0
    index = 0
    total = len(x)
    while index < total or cycle <= max(issued.keys(), default=0) + lat + 2:
        await FallingEdge(dut.clk)
        if int(dut.out_valid.value):
            outputs.append((cycle - lat,
                            signed(dut.out_x.value, in_w),
                            signed(dut.out_y.value, in_w),
                            signed(dut.out_angle.value, angle_w)))
        if reset_at is not None and cycle == reset_at:
            dut.rst_n.value = 0
        elif reset_at is not None and cycle == reset_at + 1:
            dut.rst_n.value = 1
        drive = index < total and not gaps[index] if index < total else False
        if index < total and gaps[index]:
            gaps[index] = False
            dut.in_valid.value = 0
        elif drive:
            dut.in_valid.value = 1
            dut.in_rotate.value = int(rotate[index])
            dut.in_x.value = int(x[index]) & mask_x
            dut.in_y.value = int(y[index]) & mask_x
            dut.in_angle.value = int(angle[index]) & mask_a
            issued[cycle] = index
            index += 1
        else:
            dut.in_valid.value = 0
        cycle += 1
    return issued, outputs


def random_vectors(rng, count, in_w, angle_w, scale):
    top = (1 << (in_w - 1)) - 1
    x = rng.integers(-top - 1, top + 1, count)
    y = rng.integers(-top - 1, top + 1, count)
    small = rng.random(count) < 0.3
    x = np.where(small, (x * scale).astype(np.int64), x)
    y = np.where(small, (y * scale).astype(np.int64), y)
    angle = rng.integers(-(1 << (angle_w - 1)), 1 << (angle_w - 1), count)
    rotate = rng.random(count) < 0.5
    # corners: axes, zero, full scale, the pi boundary
    corners = [(top, 0), (-top - 1, 0), (0, top), (0, -top - 1), (0, 0),
               (-top - 1, -top - 1), (top, top), (-1, 0), (-5, 1), (-5, -1)]
    for k, (cx, cy) in enumerate(corners):
        x[k], y[k] = cx, cy
        x[k + len(corners)], y[k + len(corners)] = cx, cy
        rotate[k], rotate[k + len(corners)] = False, True
        angle[k + len(corners)] = [0, 1 << (angle_w - 2), -(1 << (angle_w - 1)),
                                   (1 << (angle_w - 2)) - 1, -(1 << (angle_w - 2)),
                                   (1 << (angle_w - 1)) - 1, 7, -7, 1 << (angle_w - 2),
                                   -(1 << (angle_w - 2)) - 1][k]
    return x, y, angle, rotate


@cocotb.test()
async def bit_exact_random(dut):
    """Random vectoring and rotation items with gaps match the model exactly."""
    await start(dut)
    in_w, angle_w, stages = params(dut)
    rng = np.random.default_rng(21)
    count = 3000
    x, y, angle, rotate = random_vectors(rng, count, in_w, angle_w, 0.01)
    gaps = list(rng.random(count) < 0.2)
    issued, outputs = await run_vectors(dut, x, y, angle, rotate, gaps)
    ex, ey, ez = cordic_model.cordic(x, y, angle, rotate, in_w, angle_w, stages)
    assert len(outputs) == count, f"{len(outputs)} outputs for {count} inputs"
    for cycle, ox, oy, oz in outputs:
        assert cycle in issued, f"output without input {cycle} cycles of latency before"
        k = issued[cycle]
        assert (ox, oy, oz) == (ex[k], ey[k], ez[k]), \
            f"item {k}: got {(ox, oy, oz)} expected {(ex[k], ey[k], ez[k])}"


@cocotb.test()
async def accuracy_against_float(dut):
    """Angle, magnitude and rotation errors against NumPy floats."""
    await start(dut)
    in_w, angle_w, stages = params(dut)
    rng = np.random.default_rng(5)
    count = 2000
    limit = int(((1 << (in_w - 1)) - 1) / cordic_model.gain(stages) / math.sqrt(2))
    mag = rng.uniform(1 << (in_w - 6), limit, count)
    phase = rng.uniform(-math.pi, math.pi, count)
    x = np.round(mag * np.cos(phase)).astype(np.int64)
    y = np.round(mag * np.sin(phase)).astype(np.int64)
    angle = rng.integers(-(1 << (angle_w - 1)), 1 << (angle_w - 1), count)
    rotate = np.arange(count) % 2 == 1
    issued, outputs = await run_vectors(dut, x, y, angle, rotate, [False] * count)
    gain = cordic_model.gain(stages)
    lsb = math.pi / (1 << (angle_w - 1))
    worst_angle = worst_mag = worst_rot = 0.0
    for cycle, ox, oy, oz in outputs:
        k = issued[cycle]
        if not rotate[k]:
            true = math.atan2(y[k], x[k])
            err = (oz * lsb - true + math.pi) % (2 * math.pi) - math.pi
            worst_angle = max(worst_angle, abs(err) / lsb)
            worst_mag = max(worst_mag, abs(ox - gain * math.hypot(x[k], y[k])))
        else:
            theta = angle[k] * lsb
            rx = gain * (x[k] * math.cos(theta) - y[k] * math.sin(theta))
            ry = gain * (x[k] * math.sin(theta) + y[k] * math.cos(theta))
            bound = 3.0 + gain * math.hypot(x[k], y[k]) * 2.0 ** (2 - angle_w)
            worst_rot = max(worst_rot, math.hypot(ox - rx, oy - ry) / bound)
    dut._log.info("worst angle error %.2f LSB, magnitude %.2f, rotation %.2f of bound",
                  worst_angle, worst_mag, worst_rot)
    assert worst_angle <= 2.5
    assert worst_mag <= 2.5
    assert worst_rot <= 1.0


@cocotb.test()
async def latency_and_reset(dut):
    """Fixed latency of STAGES + 2, and a reset drops every item in flight."""
    await start(dut)
    in_w, angle_w, stages = params(dut)
    lat = cordic_model.latency(stages)
    await FallingEdge(dut.clk)
    dut.in_valid.value = 1
    dut.in_x.value = 1000
    dut.in_y.value = 0
    await FallingEdge(dut.clk)
    dut.in_valid.value = 0
    for n in range(1, lat + 3):
        seen = int(dut.out_valid.value)
        assert seen == (n == lat), f"out_valid={seen} {n} cycles after input"
        await FallingEdge(dut.clk)

    # items in flight at reset never appear; the first item after reset does
    rng = np.random.default_rng(9)
    count = 200
    x, y, angle, rotate = random_vectors(rng, count, in_w, angle_w, 0.1)
    issued, outputs = await run_vectors(dut, x, y, angle, rotate, [False] * count,
                                        reset_at=100)
    ex, ey, ez = cordic_model.cordic(x, y, angle, rotate, in_w, angle_w, stages)
    reset_at = 100
    expected = sorted(c for c in issued if c + lat <= reset_at or c > reset_at)
    got = sorted(c for c, *_ in outputs)
    assert got == expected, "items in flight at reset must be dropped, all others kept"
    for cycle, ox, oy, oz in outputs:
        k = issued[cycle]
        assert (ox, oy, oz) == (ex[k], ey[k], ez[k])
