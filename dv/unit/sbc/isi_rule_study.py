# =============================================================================
# isi_rule_study.py : ISI-end rules on many channel realizations
# =============================================================================
"""Delay-spread figure of the confirmed crossing and of the plain first
crossing on the conditions of the target run, for seeds other than the one
of the target run, and the ISI end of the worked case at two SNRs."""

import multiprocessing
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path[:0] = [str(HERE), str(HERE.parents[1] / "model")]

from vzmodel import sbc as model  # noqa: E402
import sbc_stim as stim  # noqa: E402

SEEDS = range(1000, 1100)
N, L, B, SYMBOLS, AVG, T2, SNR_DB, LEVEL_DB = 1024, 256, 16, 256, 4, 58982, 15.0, -13.0


def estimates(rng, channel, symbols, snr_db):
    st = stim.build_stream(rng, [(N, L)] * symbols, 1, channel, snr_db)
    plan = stim.Plan(st, t0=0, num_ant=1)
    for s in range(symbols):
        plan.region(s, B, seq=s)
    sbc = model.Sbc(1, 11)
    return [sbc.region(plan.model_stream(), r, T2, AVG, 1) for r in plan.regions][3:]


def realization(seed):
    rng = np.random.default_rng(seed)
    channel = stim.exponential(rng)
    d_ref = channel.residual_delay(LEVEL_DB)
    ests = estimates(rng, channel, SYMBOLS, SNR_DB)
    rules = {"confirmed": [model.delay_spread(e.isi, e.end, L) for e in ests],
             "first crossing": [model.delay_spread(e.crossing, e.end, L) for e in ests]}
    return {name: np.array(d) - d_ref for name, d in rules.items()}


def main():
    with multiprocessing.Pool(2) as pool:
        runs = pool.map(realization, SEEDS)
    print(f"{len(runs)} realizations, seeds {SEEDS[0]} to {SEEDS[-1]}, {SYMBOLS - 3} estimates each")
    print(f"{'rule':16s} {'mean %':>7s} {'median %':>9s} {'>= 95 %':>8s} {'below %':>8s} {'above %':>8s}")
    for name in runs[0]:
        error = [run[name] for run in runs]
        in_range = np.array([100 * np.mean((e >= 0) & (e <= B)) for e in error])
        every = np.concatenate(error)
        print(f"{name:16s} {in_range.mean():7.1f} {np.median(in_range):9.1f} "
              f"{np.sum(in_range >= 95):8d} {100 * np.mean(every < 0):8.1f} "
              f"{100 * np.mean(every > B):8.1f}")

    # worked case of the reference paper, seeds 7 to 9
    channel = stim.paths([0, 64, 128], [0, -3, -3])
    for snr_db in (15, 30):
        ests = sum((estimates(np.random.default_rng(seed), channel, 30, snr_db)
                    for seed in range(7, 10)), [])
        print(f"worked case at {snr_db} dB: ISI end 128 in {sum(e.isi == 128 for e in ests)} "
              f"of {len(ests)} estimates, first crossing 128 in "
              f"{sum(e.crossing == 128 for e in ests)}")


if __name__ == "__main__":
    main()
