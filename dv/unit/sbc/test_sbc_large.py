# =============================================================================
# test_sbc_large.py : correlator tests that need N = 4,096
# =============================================================================

import numpy as np
import cocotb

from vzmodel import sbc as model
import sbc_stim as stim
from sbc_run import compare, expected, play, read_taps

# Run the start-cycle test here as well, where four antennas fill every slot
# of a frame, including the one before the start, and the shift vector test
# with four antennas.
from test_sbc import (antenna_far_after_fade, antenna_shift_vector,  # noqa: F401
                      relative_reference_at_start)


@cocotb.test()
async def n4096_antennas(dut):
    """N 4,096, B 32, three of four antennas enabled, taps and estimates."""
    num_ant = int(dut.NUM_ANT.value)
    log2_nmax = int(dut.LOG2_NMAX.value)
    rng = np.random.default_rng(23)
    st = stim.build_stream(rng, [(4096, 256)] * 4, num_ant,
                           stim.paths([0, 40, 70], [0, -2, -4]), 25, lead=600)
    plan = stim.Plan(st, t0=0xFFFF_0000, num_ant=num_ant, log2_nmax=log2_nmax)
    plan.act_n[:] = 4
    plan.ant_en[:] = 0b1011
    plan.avg[:] = 2
    for s in range(4):
        plan.region(s, 32, seq=s, first=(s == 0), widen=4096 >> 4)
    plan.lock[plan.issue_frames[0] - 8:] = 1
    got = await play(dut, plan, cap_taps=True)
    want = expected(plan)
    assert compare(dut._log, got, want) == 0
    for e in want:
        dut._log.info("seq %d isi %d end %d max %d", e.seq, e.isi, e.end, e.max)
        assert e.end == 256 and 64 <= e.isi <= 112

    taps = read_taps()
    bad = 0
    for t, slot, ci, cq, hi, hq, fi, fq in taps[::7]:
        g = model.time_diff(int(t), plan.t0)
        if g < 4096 + 16:
            continue
        want_row = [st.i[g, slot], st.q[g, slot], st.i[g - 2048, slot], st.q[g - 2048, slot],
                    st.i[g - 4096, slot], st.q[g - 4096, slot]]
        got_row = [model.wrap(int(v), 16) for v in (ci, cq, hi, hq, fi, fq)]
        bad += got_row != [int(v) for v in want_row]
    assert bad == 0 and len(taps) > 10000


@cocotb.test()
async def ring_boundary_m16(dut):
    """N 4,096, L 1,024, B 8: the history ring holds exactly 16 symbols at M 16."""
    num_ant = int(dut.NUM_ANT.value)
    log2_nmax = int(dut.LOG2_NMAX.value)
    rng = np.random.default_rng(29)
    nsym = 20
    st = stim.build_stream(rng, [(4096, 1024)] * nsym, 1, stim.exponential(rng), 15)
    plan = stim.Plan(st, t0=12, num_ant=num_ant, log2_nmax=log2_nmax)
    plan.act_n[:] = 4
    plan.ant_en[:] = 1
    plan.avg[:] = 16
    plan.thresh[:] = 50000
    for s in range(nsym):
        plan.region(s, 8, seq=s)
    plan.lock[plan.issue_frames[0] - 8:] = 1
    assert 2 * 1024 // 8 + 7 == (1 << log2_nmax) // 16 + 7
    got = await play(dut, plan)
    want = expected(plan)
    assert compare(dut._log, got, want) == 0
