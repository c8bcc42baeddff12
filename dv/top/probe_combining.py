# =============================================================================
# probe_combining.py : RTL trace of the noisy-antenna case
# =============================================================================
"""Not part of the regression. It records the TD bus, acquisition results,
correlator estimates, NCO increments and windows of both runs of
combining_noisy_antenna into PROBE_OUT, against which weight_study.py holds
the closed-loop model (make study-weights-rtl)."""

import os
import pickle

import numpy as np

import cocotb
from cocotb.triggers import RisingEdge, ReadOnly

from test_top_tracking import (Config, constellation_snr, frame_windows, noisy_run,
                               subcarrier_sigma, unit_gains)
from vztop import decode_desc, signed


async def monitor(dut, log, td):
    top = dut.u_dut
    last_inc = None
    last_lock = 0
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        t = int(top.in_td_time.value)
        if int(top.in_td_valid.value):
            td.append((t, int(top.in_td_slot.value), signed(int(top.in_td_i.value), 16),
                       signed(int(top.in_td_q.value), 16)))
        lock = int(top.seq_lock.value)
        if lock != last_lock:
            log.append(("lock", t, lock))
            last_lock = lock
        if int(top.win_sym_bound.value):
            log.append(("bound", t))
        if int(top.acq_found.value):
            log.append(("acq_found", t, signed(int(top.acq_cfo_inc.value), 32),
                        int(top.acq_pre_time.value)))
        if int(top.acq_ref_valid.value):
            log.append(("acq_ref", t, int(top.acq_ref_num.value),
                        signed(int(top.acq_ref_num_exp.value), 8), int(top.acq_ref_den.value),
                        signed(int(top.acq_ref_den_exp.value), 8)))
        if int(top.acq_chk_valid.value):
            log.append(("acq_chk", t, int(top.acq_chk_ok.value)))
        if int(top.win_rgn_valid.value):
            d = decode_desc(int(top.win_rgn_desc.value))
            log.append(("rgn", t, d["seq"], d["frame"], d["sym"], int(top.win_rgn_start.value),
                        int(top.win_rgn_sched.value), int(top.win_rgn_first.value)))
        if int(top.sbc_est_valid.value):
            log.append(("est", t, int(top.sbc_est_seq.value),
                        signed(int(top.sbc_est_max.value), 16),
                        signed(int(top.sbc_est_isi.value), 16),
                        signed(int(top.sbc_est_end.value), 16),
                        int(top.sbc_est_noisi.value), int(top.sbc_est_cfo_ok.value),
                        signed(int(top.sbc_est_cfo_inc.value), 32),
                        int(top.sbc_est_start.value)))
        inc = signed(int(top.in_nco_inc.value), 32)
        if inc != last_inc:
            log.append(("inc", t, inc))
            last_inc = inc
        if int(top.win_rpt_valid.value):
            d = decode_desc(int(top.win_rpt_desc.value))
            log.append(("rpt", t, d["seq"], d["frame"], d["sym"],
                        signed(int(top.win_rpt_timing.value), 16),
                        signed(int(top.win_rpt_spread.value), 16)))


@cocotb.test()
async def probe_noisy_antenna(dut):
    """Trace of acquisition, correlator estimates and NCO in both runs."""
    cfg = Config(n=256, l=32, b=8, d=12, bits=6, k=6)
    frames = 3
    strong, weak = 0, 1
    paths = unit_gains(np.random.default_rng(1101), 2)
    configs = [cfg] * frames
    end = frames * cfg.frame_len
    noise = [(None, end, subcarrier_sigma(cfg, 24.0), [strong], False),
             (None, end, subcarrier_sigma(cfg, 4.0), [weak], False)]
    out = {}
    for name, ant_en in (("strong", 1 << strong), ("both", (1 << strong) | (1 << weak))):
        log, td = [], []
        task = cocotb.start_soon(monitor(dut, log, td))
        run = await noisy_run(dut, configs, paths, [strong, weak], ant_en, noise, name + ": ",
                              mode=1, seed=1101)
        task.cancel()
        snr = None
        if run["base"] is not None:
            judged = frame_windows(run["windows"], run["base"], set(range(1, frames)))
            snr = constellation_snr(run["stimulus"], judged, run["delivered"], run["base"])
        out[name] = dict(log=log, snr=snr, base=run["base"], windows=run["windows"], td=td)
    with open(os.environ.get("PROBE_OUT", "probe_combining.pkl"), "wb") as f:
        pickle.dump(out, f)
