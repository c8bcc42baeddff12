# =============================================================================
# combining_loss_study.py : combining loss after the FFT, by estimate
# =============================================================================
"""The noisy-antenna case of top/combining_noisy_antenna through the
closed-loop model and the bit-exact chain. Each estimate that the chain
shares or sums over the antennas is switched to its ideal in turn, on the
windows of a front end that takes every estimate from antenna 0 alone.
Model only, no simulator."""

import argparse
import os
import sys
from multiprocessing import Pool

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import weight_sets as ws  # noqa: E402
from test_top_tracking import COMBINING_SEEDS, Config, constellation_snr, frame_windows  # noqa: E402
from test_top_tracking import unit_gains  # noqa: E402
from vzmodel import chest, demap, fft, mrc, rx  # noqa: E402
from vztop import HDL  # noqa: E402

CASE = Config(n=256, l=32, b=8, d=12, bits=6, k=6)
SNRS = (24.0, 4.0)
TRACKER_STATE = ("r_post", "p_post", "r_rate", "p_rate", "lab_r", "lab_p")

# -----------------------------------------------------------------------------
# Ideals
# -----------------------------------------------------------------------------
# fft        antenna 0 at its own block exponent, the others a fixed power of
#            two below it
# trackers   common phase, slope, rates and seeds of antenna 0 alone
# gate       usable-symbol decision of the trackers from antenna 0 alone
# snr        tracker sums weighted by rho/(sigma^2 (1 + rho)) in place of 1/sigma^2
# weights    every other antenna weighted by its true noise against antenna 0
# gain       combined gain exponent of antenna 0 alone
IDEALS = ("fft", "trackers", "gate", "weights", "gain")
CANDIDATES = (("snr",),)
VARIANTS = ((), ("fft",), ("trackers",), ("gate",), ("weights",), ("gain",),
            ("fft", "trackers"), ("trackers", "weights"), ("fft", "trackers", "weights"),
            IDEALS) + CANDIDATES


def fft_at(samples, log2n, bexp):
    """FFT mantissas of one antenna at a given block exponent, 16-bit saturated."""
    re, im, _ = fft.core(samples[None, :], log2n)
    size = 1 << log2n
    order = fft.bitrev(np.arange(size), log2n)
    bins_re = np.empty_like(re)
    bins_im = np.empty_like(im)
    bins_re[:, order] = re
    bins_im[:, order] = im
    nat = (np.arange(size) + size // 2) % size
    re, im = bins_re[0, nat], bins_im[0, nat]
    shift = bexp - log2n + fft.IN_SHIFT
    if shift > 0:
        rnd = 1 << (shift - 1)
        re, im = (re + rnd) >> shift, (im + rnd) >> shift
    else:
        re, im = re << -shift, im << -shift
    limit = fft.MANT_MAX
    return np.clip(re, -limit - 1, limit), np.clip(im, -limit - 1, limit)


class StudyChain(rx.Chain):
    """The chain of rx.Chain with some shared estimates set to their ideal."""

    def __init__(self, settings, ideals, offset, ratios):
        super().__init__(settings)
        self.ideals = set(ideals)
        self.offset = offset
        self.ratios = ratios
        self.penalty = None
        self.strong = chest.Chest(settings.num_ant, settings.log2_nmax)

    def snr_penalty(self, estimate):
        """Q.10 levels L2(1 + 1/rho) that turn the noise weight 1/sigma^2 of each
        antenna into rho/(sigma^2 (1 + rho)), rho from the pilots of the symbol."""
        floor = chest.log2_q10(self.settings.noise_floor)
        ln = chest.log2_q10(estimate["n_stat"])
        out = []
        for a, energy in enumerate(estimate["a_sum"]):
            t = chest.log2_q10(energy) - ln - max(self.estimator.lam[a], floor)
            rho = max(2.0 ** (t / 1024) - 1, 2.0 ** -chest.U_MAX)
            out.append(int(round(1024 * np.log2(1 + 1 / rho))))
        return out

    def spectrum(self, desc, samples):
        log2n = 8 + desc["n_code"]
        shared = fft.fft_symbol(samples, log2n)
        own = fft.fft_symbol(samples[:1], log2n)
        if "fft" not in self.ideals:
            mant = shared["mant"]
            received = np.stack([mant.real.T, mant.imag.T], axis=2).astype(np.int64)
            return received, shared["bexp"], shared["sat"]
        bexp = own["bexp"]
        received = np.zeros((samples.shape[1], samples.shape[0], 2), dtype=np.int64)
        received[:, 0, 0] = own["mant"][0].real
        received[:, 0, 1] = own["mant"][0].imag
        for a in range(1, samples.shape[0]):
            received[:, a, 0], received[:, a, 1] = fft_at(samples[a], log2n, bexp + self.offset)
        return received, bexp, shared["sat"]

    def window(self, desc, samples):
        s = self.settings
        samples = np.asarray(samples)
        received, bexp, sat = self.spectrum(desc, samples)
        ce_desc = dict(desc, bexp=bexp)
        if "trackers" in self.ideals:
            for name in TRACKER_STATE:
                value = getattr(self.strong, name)
                setattr(self.estimator, name, list(value) if isinstance(value, list) else value)
        alone = received.copy()
        alone[:, 1:, :] = 0
        strong = self.strong.symbol(dict(ce_desc), alone, 1, s.tf_shift, s.noise_floor)
        usable_term, weight_shifts = chest.usable_term, chest.weight_shifts
        if "gate" in self.ideals and "usable" in strong:
            forced = chest.Q_USE if strong["usable"] else chest.Q_USE - 1
            chest.usable_term = lambda *terms: forced
        if "snr" in self.ideals and self.penalty is not None:
            penalty = self.penalty
            chest.weight_shifts = lambda lam, floor, enabled: weight_shifts(
                [max(v, floor) + q for v, q in zip(lam, penalty)], floor, enabled)
        try:
            estimate = self.estimator.symbol(ce_desc, received, s.ant_en, s.tf_shift,
                                             s.noise_floor)
        finally:
            chest.usable_term, chest.weight_shifts = usable_term, weight_shifts
        if "a_sum" in estimate:
            self.penalty = self.snr_penalty(estimate)
        out = rx.Symbol(ce_desc, bexp, sat, estimate["snr"])
        if estimate.get("train") or desc["sym"] == 0:
            return out
        w_man, w_exp = list(estimate["w_man"]), list(estimate["w_exp"])
        g_exp = estimate["g_exp"]
        if "gain" in self.ideals and strong.get("w_man") is not None:
            shift = strong["g_exp"] - g_exp
            g_exp = strong["g_exp"]
            w_exp = [min(63, max(0, e - shift)) if m else e for m, e in zip(w_man, w_exp)]
        if "weights" in self.ideals and w_man[0]:
            # the ratio goes into the mantissa, six octaves down, to keep it exact
            for a in range(1, len(w_man)):
                if w_man[a] and a < len(self.ratios):
                    w_exp[a] = w_exp[0] + 6
                    w_man[a] = min(65535, int(round(w_man[0] * 64 * self.ratios[a])))
        index, y_i, y_q, g = mrc.combine(estimate["kind"], estimate["h"], received,
                                         w_man, w_exp, s.ant_en)
        data, csi = demap.demap(y_i, y_q, g, desc["m_code"], s.llr_scale, s.symbol_mode,
                                gexp=g_exp)
        n = 256 << desc["n_code"]
        out.beats = [rx.Beat(int(i) - n // 2, d, c) for i, d, c in zip(index, data, csi)]
        return out


# -----------------------------------------------------------------------------
# One realization
# -----------------------------------------------------------------------------
def chain_snr(stim, windows, base, build, ant_en, ideals, offset, ratios):
    num_ant, log2_nmax = ws.BUILDS[build]
    settings = rx.Settings(num_ant=num_ant, log2_nmax=log2_nmax, ant_en=ant_en,
                           tf_shift=HDL["RV_CE_TF_SHIFT"], noise_floor=HDL["RV_CE_NOISE_FLOOR"],
                           llr_scale=255, symbol_mode=1)
    symbols = [ws.Delivered(s) for s in StudyChain(settings, ideals, offset, ratios).run(windows)
               if s.is_data]
    snr, _, _ = constellation_snr(stim, frame_windows(windows, base, {1, 2}), symbols, base)
    return snr


def exponent_offset(windows):
    """Largest own exponent of another antenna above that of antenna 0."""
    gaps = [0]
    for desc, x in windows:
        log2n = 8 + desc["n_code"]
        own = fft.fft_symbol(x[:1], log2n)["bexp"]
        gaps += [fft.fft_symbol(x[a:a + 1], log2n)["bexp"] - own for a in range(1, len(x))
                 if np.any(x[a])]
    return max(gaps)


def case_draw(seed, build):
    """The realization of top/combining_noisy_antenna with this seed."""
    paths = unit_gains(np.random.default_rng(seed), 2)
    return dict(seed=seed, build=build, kind="case", best=SNRS[0], snrs=list(SNRS),
                gains=[1.0, 1.0], cfo=0.0, drift=0.0, paths=paths, bits=CASE.bits, used=2)


def job(args):
    sc, full = args
    build = sc["build"]
    num_ant = ws.BUILDS[build][0]
    cfg, stim = ws.loop_stimulus(sc)
    used = (1 << sc["used"]) - 1
    ratios = [10 ** ((snr - sc["snrs"][0]) / 10) if snr is not None else 1.0
              for snr in sc["snrs"]]
    alone = ws.run(stim, cfg, build, 1)
    off = (0,) + (40,) * (num_ant - 1)
    front = ws.run(stim, cfg, build, used, acq_weights=off, sbc_weights=off)
    out = dict(seed=sc["seed"], build=build, kind=sc["kind"], best=sc["best"],
               alone=alone["snr"], front=front["snr"], rows={})
    if alone["snr"] is None or front["snr"] is None:
        return out
    out["same"] = (len(front["windows"]) == len(alone["windows"])
                   and all(a[0] == f[0] and np.array_equal(a[1][0], f[1][0])
                           for a, f in zip(alone["windows"], front["windows"])))
    if not full and front["snr"] >= alone["snr"] - ws.SNR_MARGIN:
        return out
    release = ws.run(stim, cfg, build, used)
    out["release"] = release["snr"]
    offset = exponent_offset(front["windows"])
    out["offset"] = offset
    base = front["out"]["lock_frame"]
    for variant in VARIANTS:
        out["rows"][variant] = chain_snr(stim, front["windows"], base, build, used, variant,
                                         offset, ratios)
    if full:
        out["release_rows"] = {
            variant: chain_snr(stim, release["windows"], release["out"]["lock_frame"], build,
                               used, variant, exponent_offset(release["windows"]), ratios)
            for variant in VARIANTS}
    return out


# -----------------------------------------------------------------------------
# Printout
# -----------------------------------------------------------------------------
def name(variant):
    return "+".join(variant) if variant else "chain as built"


def share(value, front, alone):
    loss = alone - front
    if value is None or loss <= 0:
        return "-"
    return f"{100 * (value - front) / loss:.0f} %"


def print_ideals(results):
    print("  SNR (dB) on the windows of the front end on antenna 0 alone, and the share of")
    print("  the loss (alone - front) that each ideal removes")
    for r in results:
        print(f"  seed {r['seed']} {r['build']} {r['kind']} {r['best']:.1f} dB: alone "
              f"{fmt(r['alone'])}, release {fmt(r.get('release'))}, front {fmt(r['front'])}, "
              f"antenna 0 windows as alone {r.get('same')}, exponent offset {r.get('offset')}")
        for variant, value in r["rows"].items():
            print(f"    {name(variant):32s} {fmt(value):>6s} "
                  f"{share(value, r['front'], r['alone']):>6s}")


def fmt(value):
    return "-" if value is None else f"{value:.2f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seeds", type=int, nargs="*", default=list(COMBINING_SEEDS))
    parser.add_argument("--draws", type=int, nargs=2, metavar=("FIRST", "STOP"),
                        help="loop draws of weight_sets.py instead of the test case")
    args = parser.parse_args()
    if args.draws:
        tasks = [(ws.draw_loop(seed), False) for seed in range(*args.draws)]
    else:
        tasks = [(case_draw(seed, build), True) for build in ("small", "large")
                 for seed in args.seeds]
    with Pool(args.jobs) as pool:
        results = pool.map(job, tasks, chunksize=1)

    if not args.draws:
        print(f"Case: antennas at {SNRS[0]:.0f} and {SNRS[1]:.0f} dB, N 256, L 32, B 8, D 12, "
              "64-QAM, K 6, flat static channels, seeds of top/combining_noisy_antenna")
        print(f"  {'seed':>5s} {'build':6s} {'alone':>6s} {'both':>6s} {'front':>6s} "
              f"{'front - alone':>13s}")
        for r in results:
            print(f"  {r['seed']:5d} {r['build']:6s} {fmt(r['alone']):>6s} "
                  f"{fmt(r.get('release')):>6s} {fmt(r['front']):>6s} "
                  f"{r['front'] - r['alone']:+13.2f}")
        print_ideals(results)
        print()
        print("  The same ideals on the windows of the front end as built (release)")
        for r in results:
            line = f"  seed {r['seed']} {r['build']}:"
            for variant, value in r["release_rows"].items():
                line += f" {name(variant)} {fmt(value)},"
            print(line.rstrip(","))
        return
    losing = [r for r in results if r["rows"]]
    missing = [r["seed"] for r in results if r["alone"] is None or r["front"] is None]
    print(f"Loop draws {args.draws[0]} to {args.draws[1] - 1}: {len(losing)} of {len(results)} "
          f"lose more than {ws.SNR_MARGIN} dB with the front end on antenna 0 alone, "
          f"no lock in {missing}")
    print_ideals(losing)


if __name__ == "__main__":
    main()
