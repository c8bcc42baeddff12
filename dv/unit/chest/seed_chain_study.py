#!/usr/bin/env python3
# =============================================================================
# seed_chain_study.py : slope-seed gate on the chain noise of Sd
# =============================================================================

import argparse
import math
import multiprocessing
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

import seed_class_study as sc  # noqa: E402
import seed_gate_study as st  # noqa: E402
from vzmodel import chest as ch  # noqa: E402

# measured against the release gate, at the trackers' lag
st.release_setup()
S_FLOOR, Q_SIG, Q_ABS = st.RELEASE_CONSTANTS

M32 = (1 << 32) - 1
L2 = ch.log2_q10

# -----------------------------------------------------------------------------
# Criteria, fixed before the study
# -----------------------------------------------------------------------------
# One pair of constants (Q_SIG_C, Q_ABS_C) for every antenna count, chosen at
# P_BAD on the calibration set with S_FLOOR held.
# C1  check set: in each antenna count no more cells beyond P_BAD than the
#     release gate gives on the same draws
# C2  item 5 targets at d 1: at least TAKE_MIN of the seeds taken, none bad
# C3  item 5 targets, release loop gains: in at least LOOP_MIN of the draws the
#     band-edge prediction error of every data symbol after the first
#     demodulated frame stays below E_EDGE
# Item 6 is measured against E_MOVE and has no pass criterion of its own.
TAKE_MIN = sc.TAKE_MIN
LOOP_MIN = sc.LOOP_MIN

# held-out realizations: generator seeds no test uses
CAL_SET = 7401
CHECK_SET = 7402
TARGET_SET = 7403

CAL_ANTENNAS = (1, 2, 4)
CHECK_ANTENNAS = (1, 2, 3, 4)


# -----------------------------------------------------------------------------
# Seed terms
# -----------------------------------------------------------------------------
def chain_pairs(up, lo):
    """Index pairs (pair above, pair below) that share their middle grid point."""
    below = {int(u): i for i, u in enumerate(up)}
    outer, inner = [], []
    for i, l in enumerate(lo):
        if int(l) in below:
            outer.append(i)
            inner.append(below[int(l)])
    return np.array(outer, np.int64), np.array(inner, np.int64)


def chain_seeds(rng, n, dsp, num_ant, snr, dist, band, kind, trials, **options):
    """Release gate terms and chain gate terms of a batch of slope seeds."""
    log2n = n.bit_length() - 1
    ku = 13 * n // 32
    k = np.arange(-n // 2, n // 2)
    used = (np.abs(k) >= 1) & (np.abs(k) <= ku)
    even = used & (k % 2 == 0)
    odd = used & (k % 2 != 0)
    ref = st.reference(n)
    shift = dist.bit_length() - 1
    bound = 1 << min(22, 32 - log2n)
    (ri, rq, b_rec), (pi_, pq, b_pre), stagger, drift, _ = st.draw(
        rng, n, dsp, num_ant, snr, dist, band, kind, trials, False, **options)
    grids = [st.seed_grid(n, dsp, s) for s in range(3)]
    links = [chain_pairs(g[1], g[2]) for g in grids]

    lsi = ch._sat(ref[None, None, :] * pi_, 16)
    lsq = ch._sat(ref[None, None, :] * pq, 16)
    pw = lsi * lsi + lsq * lsq
    sum_a = pw[:, :, even].sum(axis=(1, 2))
    sum_e = pw[:, :, odd].sum(axis=(1, 2))

    out = {key: np.zeros(trials, np.int64) for key in ("s", "sig", "prec", "sig_c", "prec_c")}
    for key in ("valid", "in_bound"):
        out[key] = np.zeros(trials, bool)
    for key in ("err", "dev", "edge", "ratio"):
        out[key] = np.zeros(trials)
    for t in range(trials):
        gk, up, lo = grids[stagger[t]]
        outer, inner = links[stagger[t]]
        idx = gk + n // 2
        wi = ch._sat(ref[idx] * ri[t][:, idx].astype(np.int64), 16)
        wq = ch._sat(ref[idx] * rq[t][:, idx].astype(np.int64), 16)
        db = max(-15, min(0, int(b_rec[t] - b_pre[t])))
        sh = 16 - db
        ai = ch._sat((wi * (1 << 16) + (1 << (sh - 1))) >> sh, 16)
        aq = ch._sat((wq * (1 << 16) + (1 << (sh - 1))) >> sh, 16)
        zi = (lsi[t][:, idx] * ai + lsq[t][:, idx] * aq).sum(axis=0)
        zq = (lsq[t][:, idx] * ai - lsi[t][:, idx] * aq).sum(axis=0)
        ti = ch._sat((zi + (1 << 15)) >> 16, 18).astype(object)
        tq = ch._sat((zq + (1 << 15)) >> 16, 18).astype(object)

        # Sd and its angle, as the release
        sd_re = int((ti[up] * ti[lo] + tq[up] * tq[lo]).sum())
        sd_im = int((tq[up] * ti[lo] - ti[up] * tq[lo]).sum())
        _, alpha, _ = ch.angle_of(sd_re, sd_im)
        e_r = ch._wrap(((alpha * 21846) >> (log2n + 3)) & M32, 32)
        rho = e_r >> shift

        # chain terms: pair power P and the lag-2 product Q of the outer points
        p_sum = int((ti[up] ** 2 + tq[up] ** 2 + ti[lo] ** 2 + tq[lo] ** 2).sum())
        top, bottom = up[outer], lo[inner]
        q_re = int((ti[bottom] * ti[top] + tq[bottom] * tq[top]).sum())
        q_im = int((tq[bottom] * ti[top] - ti[bottom] * tq[top]).sum())
        mag2 = sd_re * sd_re + sd_im * sd_im
        sq_re = sd_re * sd_re - sd_im * sd_im
        sq_im = 2 * sd_re * sd_im
        w_scaled = max(1, p_sum * mag2 - 2 * (q_re * sq_re - q_im * sq_im))

        a_sum, e_sum = int(sum_a[t]), int(sum_e[t])
        s = st.S_SAT if e_sum == 0 else L2(a_sum - e_sum) - L2(e_sum)
        base = L2(up.size) + L2(num_ant) + s
        base_c = L2(up.size) + L2(num_ant) + s + 2 * L2(mag2) - L2(p_sum) - L2(w_scaled)
        out["s"][t] = s
        out["valid"][t] = a_sum > e_sum
        out["in_bound"][t] = -bound < rho < bound
        out["sig"][t] = 2 * L2(abs(alpha)) + base
        out["prec"][t] = base + 2048 * shift
        out["sig_c"][t] = 2 * L2(abs(alpha)) + base_c
        out["prec_c"][t] = base_c + 2048 * shift
        # sigma of the release prediction 4/(n*a*rho) over the chain one
        out["ratio"][t] = math.sqrt(8.0 * 2.0 ** ((base_c - base) / 1024))
        rho_true = -drift[t] * 2.0 ** 32 / n
        out["err"][t] = abs(rho - rho_true) * 2 * np.pi * ku / 2.0 ** 32
        out["edge"][t] = abs(rho_true) * 2 * np.pi * ku / 2.0 ** 32
        out["dev"][t] = (rho - rho_true) * np.sign(rho_true) * 2 * np.pi * ku / 2.0 ** 32
    out["bad"] = out["err"] > out["edge"] + st.E_FLOOR
    out["ant"] = np.full(trials, num_ant)
    return out


def run_cell(job):
    base, cell_id, cell, trials = job
    rng = np.random.default_rng([base, cell_id])
    return cell, chain_seeds(rng, *cell, trials, spread=sc.SPREAD)


def run_set(base, antennas, trials, jobs):
    work = [(base, i, cell, trials) for i, cell in enumerate(sc.cells_of(antennas))]
    with multiprocessing.Pool(jobs) as pool:
        return dict(pool.map(run_cell, work, chunksize=8))


def chain_view(flat):
    view = dict(flat)
    view.update(sig=flat["sig_c"], prec=flat["prec_c"])
    return view


def taken_release(flat):
    return st.taken(flat, S_FLOOR, Q_SIG, Q_ABS)


def taken_chain(flat, q_sig, q_abs):
    return st.taken(chain_view(flat), S_FLOOR, q_sig, q_abs)


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def calibrate(cal):
    keys, flat, sizes = st.flatten(cal)
    count, _, q_sig, q_abs = st.calibrate(chain_view(flat), sizes, floors=[S_FLOOR])
    good = int((~flat["bad"]).sum())
    print(f"chosen on set {CAL_SET}: Q_SIG_C {q_sig}, Q_ABS_C {q_abs}, {count} of {good} "
          f"good seeds taken (release gate {int((taken_release(flat) & ~flat['bad']).sum())})")
    mine = flat["s"] >= S_FLOOR
    print(f"predicted sigma, release over chain, median over seeds from S_FLOOR up: "
          f"{np.median(flat['ratio'][mine]):.2f}")
    return q_sig, q_abs


def over_cells(keys, flat, sizes, pick):
    bad = np.bincount(flat["cell"][pick & flat["bad"]], minlength=len(keys))
    return [(keys[i], bad[i], sizes[i]) for i in range(len(keys))
            if bad[i] > st.P_BAD * sizes[i] + 1e-9]


def report_check(check, q_sig, q_abs):
    keys, flat, sizes = st.flatten(check)
    old = taken_release(flat)
    new = taken_chain(flat, q_sig, q_abs)
    print(f"\ncheck set {CHECK_SET}, {sizes.sum()} seeds")
    print("antennas  good taken, chain  release    taken and bad, chain  release  "
          "cells beyond P_BAD, chain  release")
    verdict = True
    for a in CHECK_ANTENNAS:
        mine = np.array([keys[c][2] == a for c in flat["cell"]])
        good = mine & ~flat["bad"]
        o_new = [o for o in over_cells(keys, flat, sizes, new) if o[0][2] == a]
        o_old = [o for o in over_cells(keys, flat, sizes, old) if o[0][2] == a]
        verdict &= len(o_new) <= len(o_old)
        print(f"{a:8d}  {(new & good).sum():6d} of {good.sum():6d}  {(old & good).sum():7d}"
              f"    {(new & mine & flat['bad']).sum():20d}  {(old & mine & flat['bad']).sum():7d}"
              f"  {len(o_new):25d}  {len(o_old):7d}")
        for cell, count, size in o_new:
            print(f"          chain: {st.cell_name(cell)}: {count} of {size}")
    print(f"C1 {'met' if verdict else 'MISSED'}")

    print("\nshare of good drifting seeds taken by SNR and antennas, chain (release)")
    print("SNR       " + "".join(f"{a:>17d}" for a in CHECK_ANTENNAS))
    for snr in st.SNRS:
        row = []
        for a in CHECK_ANTENNAS:
            ids = np.array([i for i, c in enumerate(keys)
                            if c[2] == a and c[3] == snr and c[5] != (0, 0)])
            sel = np.isin(flat["cell"], ids) & ~flat["bad"]
            row.append(f"   {new[sel].mean():6.3f} ({old[sel].mean():5.3f})" if sel.any()
                       else " " * 17)
        print(f"{st.snr_name(snr):10s}" + "".join(row))
    return verdict


def report_targets(q_sig, q_abs):
    verdict = True
    gear = sc.GEAR_RELEASE
    for index, (name, case) in enumerate(sc.TARGETS):
        snr = "noiseless" if case["snr"] is None else f"{case['snr']} dB"
        print(f"\n{name}: N {case['n']}, D {case['dsp']}, L {case['prefix']}, "
              f"{case['num_ant']} antennas, {snr}, {case['ppm']} ppm, {case['kind']} channel, "
              f"K {case['k']}, {sc.TARGET_TRIALS} draws per d, set {TARGET_SET}")
        print("d  taken release  taken chain  bad taken  sigma ratio  error rms / chain sigma  "
              "relative error rms  above +13 %")
        seeds = {}
        for dist in st.DISTANCES:
            rng = np.random.default_rng([TARGET_SET, index, dist])
            ppm = case["ppm"]
            out = chain_seeds(rng, case["n"], case["dsp"], case["num_ant"], case["snr"], dist,
                              (ppm - 1e-3, ppm), case["kind"], sc.TARGET_TRIALS,
                              prefix_fixed=case["prefix"])
            seeds[dist] = out
            old = taken_release(out)
            new = taken_chain(out, q_sig, q_abs)
            rel = out["dev"] / np.maximum(out["edge"], 1e-12)
            # predicted band-edge sigma of the chain terms, rad per symbol
            gsp = case["dsp"] // 3
            lag = case["dsp"] << max(0, case["n"].bit_length() - gsp.bit_length() - 5)
            base_c = out["prec_c"] - 2048 * (dist.bit_length() - 1)
            sigma = (13 * case["n"] // 32) / lag * np.sqrt(2.0 ** (-(base_c + 1024) / 1024)) / dist
            spread = np.sqrt(np.mean(out["dev"] ** 2)) / np.median(sigma)
            print(f"{dist}  {old.mean():13.3f}  {new.mean():11.3f}  {(new & out['bad']).sum():9d}"
                  f"  {np.median(out['ratio']):11.2f}  {spread:23.3g}"
                  f"  {np.sqrt(np.mean(rel ** 2)):18.3f}  {np.mean(rel > 0.13):11.3f}")
        out = seeds[1]
        old = taken_release(out)
        new = taken_chain(out, q_sig, q_abs)
        median_sig = np.median(out["sig_c"] - q_sig) / 1024 / 2
        print(f"median significance margin over Q_SIG_C at d 1: {median_sig:+.2f} log2 of |alpha|")
        if index < 2:
            met = new.mean() >= TAKE_MIN and not (new & out["bad"]).any()
            verdict &= met
            print(f"C2 {'met' if met else 'MISSED'} at d 1")
        noise = np.sqrt(np.mean(out["dev"] ** 2) / 2)
        print(f"slope loop at d 1, release gains   later frames within E_EDGE   same, "
              f"measurement noise {noise:.3f} rad   first frame within E_MOVE")
        for label, pick in (("release gate", old), ("chain gate", new)):
            clean = sc.later_share(out, pick, case, gear)
            noisy = sc.later_share(out, pick, case, gear, noise, [TARGET_SET, index, 99])
            first = sc.first_share(out, pick, case, gear)
            print(f"  {label:32s}  {clean:26.3f}  {noisy:38.3f}  {first:24.3f}")
            if index < 2 and label == "chain gate":
                met = clean >= LOOP_MIN
                verdict &= met
                print(f"C3 {'met' if met else 'MISSED'}")
        if index == 2:
            ok = [max(abs(e) for e in sc.loop_errors(out["edge"][t], out["edge"][t] + out["dev"][t]
                                                     if new[t] else 0.0, case["k"], gear)[0])
                  for t in range(out["s"].size)]
            print(f"  largest first-frame error over the draws: {max(ok):.3f} rad "
                  f"(E_MOVE {sc.E_MOVE:.3f}), seed errors above +13 %: "
                  f"{np.mean(out['dev'] / out['edge'] > 0.13):.3f}")
    return verdict


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trials", type=int, default=st.TRIALS)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--constants", type=int, nargs=2, metavar=("Q_SIG_C", "Q_ABS_C"),
                        help="skip the calibration and measure these constants")
    parser.add_argument("--skip-check", action="store_true",
                        help="measure the target draws only")
    args = parser.parse_args()

    print("criteria fixed before the study:")
    print(f"  seeds bad beyond |true| + {st.E_FLOOR} rad per symbol at the band edge, at most "
          f"{st.P_BAD} of a cell's seeds taken and bad, S_FLOOR held at {S_FLOOR}, one pair "
          f"of constants for every antenna count")
    print("  C1 check set: in each antenna count no more cells beyond P_BAD than the release")
    print(f"  C2 item 5 targets at d 1: at least {TAKE_MIN} of the seeds taken, none bad")
    print(f"  C3 item 5 targets, release loop gains: later frames within E_EDGE "
          f"{sc.E_EDGE:.3f} rad in at least {LOOP_MIN} of the draws")
    print(f"  item 6 measured against E_MOVE {sc.E_MOVE:.3f} rad, no criterion")
    print(f"draws: calibration set {CAL_SET} ({CAL_ANTENNAS} antennas) chooses, check set "
          f"{CHECK_SET} ({CHECK_ANTENNAS} antennas) and target set {TARGET_SET} measure; "
          f"{args.trials} seeds per cell\n")

    if args.constants:
        q_sig, q_abs = args.constants
        print(f"given constants: Q_SIG_C {q_sig}, Q_ABS_C {q_abs}")
    else:
        cal = run_set(CAL_SET, CAL_ANTENNAS, args.trials, args.jobs)
        q_sig, q_abs = calibrate(cal)
        del cal
    c1 = False
    if args.skip_check:
        print("check set not run, C1 not measured")
    else:
        check = run_set(CHECK_SET, CHECK_ANTENNAS, args.trials, args.jobs)
        c1 = report_check(check, q_sig, q_abs)
        del check
    c23 = report_targets(q_sig, q_abs)
    print(f"\nall criteria {'met' if c1 and c23 else 'NOT met'}")


if __name__ == "__main__":
    main()
