# =============================================================================
# test_rx_chain.py : unit models chained from windows to soft bits
# =============================================================================

import numpy as np
import pytest

from vzmodel import channel, demap, rx, rx_float, tx
from vzmodel.tx import Config, Transmitter


def windows_of(rows, symbols, num_ant, backoff):
    """Quantized FFT input of every symbol, disabled antennas at zero."""
    i, q = tx.quantize(rows)
    samples = i + 1j * q
    out = []
    for seq, sym in enumerate(symbols):
        n = sym.cfg.n
        start = sym.body_start - backoff
        window = np.zeros((num_ant, n), dtype=complex)
        window[: rows.shape[0]] = samples[:, start: start + n]
        desc = dict(seq=seq, frame=sym.frame, sym=sym.index, tag=1,
                    n_code=sym.cfg.n_code, l_code=sym.cfg.l_code, d_code=sym.cfg.d_code,
                    m_code=sym.cfg.m_code, move=0, flags=0)
        out.append((desc, window))
    return out


def run(cfgs, num_ant, connected, paths, snr=None, mode=0, backoff=4, seed=1,
        scale=255):
    samples, symbols = Transmitter(seed).frames(cfgs)
    rows = channel.Link(paths[:connected], snr_db=snr, seed=seed).apply(samples)
    settings = rx.Settings(num_ant=num_ant, log2_nmax=12, ant_en=(1 << connected) - 1,
                           symbol_mode=mode, llr_scale=scale)
    expected = rx.Chain(settings).run(windows_of(rows, symbols, num_ant, backoff))
    floats = rx_float.FloatReceiver(rows, backoff=backoff, time_shift=1).run(symbols)
    return symbols, expected, floats


def llr_rows(symbol, bits):
    return np.array([demap.unpack_llr(b.data, bits) for b in symbol.beats])


@pytest.mark.parametrize("bits", tx.BITS_VALUES)
def test_chain_hard_decisions(bits):
    rng = np.random.default_rng(bits)
    paths = [channel.Multipath(np.zeros(1, dtype=np.int64),
                               np.array([rng.uniform(0.5, 1.2) * np.exp(2j * np.pi * rng.uniform())]))
             for _ in range(2)]
    cfg = Config(n=1024, l=64, d=12, bits=bits, k=6)
    symbols, expected, _ = run([cfg], 2, 2, paths, snr=45.0, backoff=8)
    data = [e for e in expected if e.is_data]
    assert len(data) == cfg.k
    for exp, sym in zip(data, symbols[1:]):
        assert [b.subcarrier for b in exp.beats] == list(tx.data_subcarriers(cfg, sym.index))
        llr = llr_rows(exp, bits).reshape(-1)
        # a zero soft bit carries no decision, so it counts as a miss
        assert np.count_nonzero(llr == 0) == 0
        assert np.array_equal((llr < 0).astype(np.int8), sym.bits)


@pytest.mark.parametrize("n", (256, 4096))
def test_chain_evm_against_float(n):
    rng = np.random.default_rng(n)
    paths = [channel.exponential_pdp(rng, 16, 3.0) for _ in range(4)]
    cfg = Config(n=n, l=n // 8, d=12, bits=4, k=4)
    _, expected, floats = run([cfg], 4, 4, paths, mode=1)
    data = [e for e in expected if e.is_data]
    fixed = np.concatenate([e.y / np.maximum(e.g, 1) for e in data])
    ref = np.concatenate([f.combined for f in floats])
    evm = rx_float.evm_db(fixed, ref)
    print(f"N={n} combined EVM against the float chain {evm:.1f} dB")
    assert evm <= -42.0


def test_chain_multipath_decisions():
    rng = np.random.default_rng(5)
    paths = [channel.exponential_pdp(rng, 24, 3.0) for _ in range(2)]
    cfg = Config(n=256, l=32, d=6, bits=4, k=6)
    symbols, expected, _ = run([cfg], 2, 2, paths)
    for exp, sym in zip([e for e in expected if e.is_data], symbols[1:]):
        llr = llr_rows(exp, 4).reshape(-1)
        assert np.count_nonzero(llr == 0) == 0
        assert np.array_equal((llr < 0).astype(np.int8), sym.bits)


def test_chain_one_of_four_antennas():
    cfg = Config(n=512, l=64, d=12, bits=6, k=3)
    symbols, expected, _ = run([cfg], 4, 1, [channel.flat()])
    for exp, sym in zip([e for e in expected if e.is_data], symbols[1:]):
        llr = llr_rows(exp, 6).reshape(-1)
        assert np.count_nonzero(llr == 0) == 0
        assert np.array_equal((llr < 0).astype(np.int8), sym.bits)
