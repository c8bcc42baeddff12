# =============================================================================
# test_scoreboard.py : checks of the top-level scoreboard and stimulus files
# =============================================================================

import copy
import logging
import pathlib
import re
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

import scenario  # noqa: E402
from vzmodel import rx, tx  # noqa: E402
from vzmodel.tx import Config  # noqa: E402
from vztop import HDL, Beat, split_symbols, write_player  # noqa: E402

NUM_ANT = 2


def test_include_values():
    assert HDL["DESC_W"] == HDL["VZ_DESC_W"]
    assert HDL["RV_CFG0"] == 0x01010102
    assert HDL["RA_STAT_EVENT"] + 4 * HDL["EV_OVF"] == 0x138
    assert HDL["SBU_FIRST_BIT"] < HDL["VZ_SB_USER_W"]


@pytest.mark.parametrize("num_ant", (2, 4))
def test_player_words(tmp_path, num_ant):
    cfg = Config(n=256, l=32, k=1)
    stim = scenario.build([cfg], num_ant, list(range(num_ant)), snr=20.0,
                          skew=[0, 3, 1, 2][:num_ant], gap_prob=0.05)
    cycles = write_player(stim.strobes, tmp_path, chunk=1000)
    lines = []
    for index in range((cycles + 999) // 1000):
        lines += (tmp_path / f"player_{index}.hex").read_text().split()
    assert len(lines) == cycles
    for cycle in (0, 3, 999, 1000, 1777, cycles - 1):
        word = int(lines[cycle], 16)
        for a in range(num_ant):
            valid = (word >> (32 * num_ant + a)) & 1
            i = scenario.signed((word >> (16 * a)) & 0xFFFF, 16)
            q = scenario.signed((word >> (16 * num_ant + 16 * a)) & 0xFFFF, 16)
            assert valid == stim.strobes.valid[cycle, a]
            assert i == stim.strobes.i[cycle, a] and q == stim.strobes.q[cycle, a]


@pytest.fixture(scope="module")
def delivered_run():
    """Ideal windows of two frames and the beats the model predicts for them."""
    cfg = Config(n=256, l=64, b=16, d=12, bits=4, k=4)
    rng = np.random.default_rng(3)
    stim = scenario.build([cfg] * 3, NUM_ANT, [0, 1], paths=scenario.flat_gains(rng, 2), seed=3)
    i, q = tx.quantize(stim.rows)
    samples = i + 1j * q
    windows = []
    for seq, sym in enumerate(s for s in stim.symbols if s.frame):
        start = stim.lead + sym.body_start - 8
        desc = dict(seq=100 + seq, frame=500 + sym.frame, sym=sym.index, tag=3,
                    n_code=cfg.n_code, l_code=cfg.l_code, b_code=cfg.b_code,
                    d_code=cfg.d_code, m_code=cfg.m_code, k=cfg.k, move=0, flags=0, bexp=0)
        windows.append((desc, samples[:, start: start + cfg.n]))
    settings = rx.Settings(num_ant=NUM_ANT, log2_nmax=11, ant_en=3, llr_scale=255)
    beats = []
    for exp in rx.Chain(settings).run(windows):
        for n, b in enumerate(exp.beats):
            user = ((exp.seq << HDL["SBU_SEQ_LSB"])
                    | ((b.subcarrier & ((1 << HDL["SC_W"]) - 1)) << HDL["SBU_SC_LSB"])
                    | (b.csi << HDL["SBU_CSI_LSB"]) | (3 << HDL["SBU_TAG_LSB"])
                    | (int(n == 0) << HDL["SBU_FIRST_BIT"]))
            beats.append(Beat(0, b.data, user, int(n == len(exp.beats) - 1)))
    delivered, _ = split_symbols(beats)
    return stim, windows, delivered, settings


def judge(run, delivered):
    stim, windows, _, settings = run
    report = scenario.Report(logging.getLogger("scoreboard"))
    scenario.compare_chain(report, windows, delivered, settings)
    scenario.check_against_tx(report, stim, windows, delivered, scenario.llr_values)
    located = scenario.window_offsets(stim, windows, 500)
    report.check(all(o == -8 for _, o in located), "window offsets")
    return report.failures


def test_clean_run_passes(delivered_run):
    assert judge(delivered_run, delivered_run[2]) == []


def test_corrupt_beat_fails(delivered_run):
    delivered = copy.deepcopy(delivered_run[2])
    delivered[3].beats[5].data ^= 1 << 6
    assert any("differ from the model" in f for f in judge(delivered_run, delivered))


def test_lost_symbol_fails(delivered_run):
    delivered = copy.deepcopy(delivered_run[2])
    del delivered[2]
    assert any("without a drop flag" in f for f in judge(delivered_run, delivered))
    assert any("never delivered" in f for f in judge(delivered_run, delivered[:-1]))


def test_duplicate_symbol_fails(delivered_run):
    delivered = copy.deepcopy(delivered_run[2])
    delivered.insert(2, copy.deepcopy(delivered[1]))
    assert any("out of order or duplicated" in f for f in judge(delivered_run, delivered))


def test_wrong_tag_fails(delivered_run):
    delivered = copy.deepcopy(delivered_run[2])
    for beat in delivered[4].beats:
        beat.user ^= 1 << HDL["SBU_TAG_LSB"]
    assert any("tag" in f for f in judge(delivered_run, delivered))


def test_mislabelled_window_fails(delivered_run):
    stim, windows, delivered, settings = delivered_run
    swapped = list(windows)
    swapped[2], swapped[3] = (dict(swapped[3][0], seq=swapped[2][0]["seq"]), swapped[2][1]), \
        (dict(swapped[2][0], seq=swapped[3][0]["seq"]), swapped[3][1])
    failures = judge((stim, swapped, delivered, settings), delivered)
    assert any("window offsets" in f or "hard decisions" in f or "differ" in f for f in failures)


def test_register_header_matches_include():
    """Offsets of the software header equal those the testbench uses."""
    header = (pathlib.Path(__file__).resolve().parents[2] / "sw" / "vz_ofdmrx_regs.h").read_text()
    offsets = {name: int(value, 16) for name, value in
               re.findall(r"#define\s+VZ_(\w+)_OFFSET\s+0x([0-9A-Fa-f]+)u", header)}
    used = {name[3:]: value for name, value in HDL.items() if name.startswith("RA_")}
    assert used and set(used) == set(offsets)
    assert all(offsets[name] == used[name] for name in used)
