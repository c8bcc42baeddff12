# =============================================================================
# noisi_schedule_cases.py : failing cases of the no-ISI schedule rule
# =============================================================================
import multiprocessing
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
import noisi_schedule_study as study  # noqa: E402
from vzmodel import channel  # noqa: E402

RULE = (2, 2, 2, True)
GUARD = 3
FAR = (1, 1)
SEED = 340000


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
def paths(delays, gains_db, rng):
    taps = np.array([10 ** (g / 20) * np.exp(2j * np.pi * rng.uniform()) for g in gains_db])
    return channel.Multipath(np.array(delays), taps / np.sqrt(np.sum(np.abs(taps) ** 2)))


def cases():
    out = []
    for i in range(6):
        seed = SEED + i
        rng = np.random.default_rng(seed)

        # L changes every frame with K + 1 < M
        cfgs = [study.config(256, (8, 16)[j % 2], 8, 2) for j in range(12)]
        out.append(study.Scenario(f"L change every frame, K 2 {seed}", "legal", cfgs,
                                  channel.flat(), None, 0.0, study.acq_error(rng, 256), None,
                                  seed))

        # strong late echo (LS1 channels)
        cfgs = [study.config(4096, 128, 8, 4)] * 4
        out.append(study.Scenario(f"LS1 N 4096 {seed}", "legal", cfgs,
                                  paths([0, 112], [-7.5, 0], rng), 16, 0.0,
                                  study.acq_error(rng, 4096), None, seed, "large"))
        cfgs = [study.config(1024, 64, 8, 4)] * 8
        out.append(study.Scenario(f"LS1 N 1024 {seed}", "legal", cfgs,
                                  paths([0, 56], [-7.5, 0], rng), 13, 0.0,
                                  study.acq_error(rng, 1024), None, seed))

        # L = B with a strong late echo, low SNR
        for n in (256, 1024):
            cfgs = [study.config(n, 16, 16, 6)] * 8
            out.append(study.Scenario(f"L=B 16 late echo N {n} {seed}", "legal", cfgs,
                                      paths([0, 12], [-6, 0], rng), 5, 0.0,
                                      study.acq_error(rng, n), None, seed))
        cfgs = [study.config(4096, 16, 16, 4)] * 4
        out.append(study.Scenario(f"L=B 16 echo N 4096 {seed}", "legal", cfgs,
                                  paths([0, 6], [0, -3], rng), 5, 0.0,
                                  study.acq_error(rng, 4096), None, seed, "large"))

        # prefix longer than B, last path stronger, ISI-free run under B/2
        cfgs = [study.config(512, 32, 8, 3, 8)] * 6
        out.append(study.Scenario(f"L 32 late echo 30 {seed}", "legal", cfgs,
                                  paths([0, 30], [-3, 0], rng), 20, 0.0,
                                  study.acq_error(rng, 512), None, seed))
    return out


# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
def one(scn):
    data = study.stream(scn)
    old = study.track(scn, data, None)
    new = study.track(scn, data, RULE)
    return scn, old, new


def refinement(rows):
    first = rows[0]
    part = next((r for r in rows if not r["pending"]), None)
    before = first["sched"] - first["true"]
    if part is None:
        return f"error {before:+.1f}, no refinement"
    return (f"error {before:+.1f}, part {part['move']:+d} at symbol +{part['k'] - first['k']}, "
            f"after {part['sched'] - part['true']:+.1f}")


def main():
    with multiprocessing.Pool(2) as pool:
        results = pool.map(one, cases())
    for scn, old, new in results:
        res_old = study.judge(scn, old, 4, None)
        res_new = study.judge(scn, new, GUARD, FAR)
        lost = f", lost at +{res_new['lost_sym']}" if res_new["lost"] else ""
        demod = sum(r["demod"] for r in new)
        far = [r["e"] for r in new if r["widened"] and r["used"] and not r["pending"]]
        print(f"{scn.name:34s} force {res_old['outside']:3d}/{res_old['counted']:3d}  "
              f"proposal {res_new['outside']:3d}/{res_new['counted']:3d}{lost}, "
              f"{demod}/{len(new)} demodulated, {refinement(new)}, "
              f"widened readings {min(far) if far else None} to {max(far) if far else None}")


if __name__ == "__main__":
    main()
