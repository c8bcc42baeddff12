# =============================================================================
# chest_bench.py : stimulus files, model run and output comparison
# =============================================================================

import numpy as np

from vzmodel import chest, mrc
from vzmodel.layout import DESC_W
from chest_stim import DESC_LAYOUT, pack_desc


def write_stim(symbols, num_ant, gap_frames=None, lead=40, path="."):
    """Per-cycle player words, one subcarrier per four-cycle frame.

    Returns the cycle index of every symbol start and the total length.
    """
    words = [0] * lead
    starts = []
    descs = []
    for idx, sym in enumerate(symbols):
        desc = sym["desc"]
        n = sym["r"].shape[0]
        gap = gap_frames if gap_frames is not None else max(8, n // 4)
        descs.append(pack_desc(desc, DESC_LAYOUT))
        starts.append(len(words))
        r = sym["r"]
        for m in range(n):
            k = m - n // 2
            for slot in range(4):
                if slot < num_ant:
                    a = slot
                    sos = int(m == 0 and a == 0)
                    eos = int(m == n - 1 and a == num_ant - 1)
                    word = (1 << 63) | (sos << 62) | (eos << 61) | (a << 59)
                    word |= (k & 0x1FFF) << 46
                    word |= (idx & 0xFF) << 38
                    word |= (int(r[m, a, 0]) & 0xFFFF) << 16
                    word |= int(r[m, a, 1]) & 0xFFFF
                    words.append(word)
                else:
                    words.append(0)
        words.extend([0] * (4 * gap))
    words.extend([0] * 400)
    with open(f"{path}/chest_stim.hex", "w") as f:
        f.write("\n".join(f"{w:016x}" for w in words) + "\n")
    with open(f"{path}/chest_desc.hex", "w") as f:
        f.write("\n".join(f"{d:0{(DESC_W + 3) // 4}x}" for d in descs) + "\n")
    # the player stops well inside the trailing zeros
    return starts, len(words) - 300


def parse_output(path="chest_out.txt"):
    """Symbols seen at the estimator output, SNR reports and combiner items."""
    syms = []
    snr = []
    comb = []
    cur = None
    with open(path) as f:
        for line in f:
            parts = line.split()
            if not parts:
                continue
            tag = parts[0]
            if tag == "S":
                cur = dict(desc=int(parts[1], 16), w_man=int(parts[2], 16),
                           w_exp=int(parts[3], 16), g_exp=int(parts[4], 16), items=[])
                syms.append(cur)
            elif tag == "C":
                vals = [int(p, 16) for p in parts[1:]]
                if cur is not None:
                    cur["items"].append(vals)
            elif tag == "R":
                snr.append((int(parts[1], 16), int(parts[2], 16)))
            elif tag == "M":
                comb.append([int(p, 16) for p in parts[1:]])
    return syms, snr, comb


def s16(v):
    v &= 0xFFFF
    return v - 0x10000 if v & 0x8000 else v


def s18(v):
    v &= 0x3FFFF
    return v - 0x40000 if v & 0x20000 else v


def run_model(symbols, num_ant, log2_nmax, ant_en, tf_shift, floor, model=None):
    model = model or chest.Chest(num_ant, log2_nmax)
    outs = []
    for sym in symbols:
        outs.append(model.symbol(sym["desc"], sym["r"], ant_en, tf_shift, floor))
    return outs, model


def compare(symbols, outs, seen, snr, num_ant, log):
    """Bit-exact comparison; returns a list of mismatch strings.

    Tracking-only symbols leave neither items nor a report.
    """
    kept = [(sym, o) for sym, o in zip(symbols, outs) if not o.get("train")]
    symbols = [sym for sym, _ in kept]
    outs = [o for _, o in kept]
    errors = []
    if len(seen) != len(symbols):
        errors.append(f"symbol count {len(seen)} != {len(symbols)}")
    for idx, (sym, exp, got) in enumerate(zip(symbols, outs, seen)):
        n = sym["r"].shape[0]
        items = got["items"]
        if len(items) != n * num_ant:
            errors.append(f"sym {idx}: {len(items)} items, expected {n * num_ant}")
            continue
        arr = np.array(items, dtype=np.int64)
        k = np.array([v - 0x2000 if v & 0x1000 else v for v in arr[:, 1]])
        kind = arr[:, 3]
        hi = np.array([s16(v) for v in arr[:, 6]])
        hq = np.array([s16(v) for v in arr[:, 7]])
        kk = np.repeat(np.arange(-n // 2, n // 2), num_ant)
        if not np.array_equal(k, kk):
            errors.append(f"sym {idx}: subcarrier order")
        ekind = np.repeat(exp["kind"], num_ant)
        if not np.array_equal(kind, ekind):
            bad = np.nonzero(kind != ekind)[0][:4]
            errors.append(f"sym {idx}: kind mismatch at items {bad.tolist()}")
        ehi = exp["h"][:, :, 0].reshape(-1)
        ehq = exp["h"][:, :, 1].reshape(-1)
        bad = np.nonzero((hi != ehi) | (hq != ehq))[0]
        if len(bad):
            b = bad[0]
            errors.append(f"sym {idx} (j={sym['desc']['sym']}): {len(bad)} h mismatches, "
                          f"first item {b} k={kk[b]} got ({hi[b]},{hq[b]}) "
                          f"exp ({ehi[b]},{ehq[b]})")
        wm = [(got["w_man"] >> (16 * a)) & 0xFFFF for a in range(num_ant)]
        we = [(got["w_exp"] >> (6 * a)) & 0x3F for a in range(num_ant)]
        ge = got["g_exp"] - 64 if got["g_exp"] & 0x20 else got["g_exp"]
        if wm != list(exp["w_man"]) or we != list(exp["w_exp"]) or ge != exp["g_exp"]:
            errors.append(f"sym {idx}: weights got {wm} {we} {ge} exp {exp['w_man']} "
                          f"{exp['w_exp']} {exp['g_exp']}")
    exp_snr = [(sym["desc"]["seq"], o["snr"]) for sym, o in zip(symbols, outs)]
    got_snr = [(seq, s16(v)) for seq, v in snr]
    if got_snr != exp_snr:
        for e, g in zip(exp_snr, got_snr):
            if e != g:
                errors.append(f"snr got {g} exp {e}")
                break
        if len(got_snr) != len(exp_snr):
            errors.append(f"snr count {len(got_snr)} != {len(exp_snr)}")
    for e in errors[:10]:
        log(e)
    return errors


def combine_model(symbols, outs, ant_en):
    """Model combiner output of every data symbol."""
    res = []
    for sym, o in zip(symbols, outs):
        if sym["desc"]["sym"] == 0 or o.get("train"):
            continue
        idx, yi, yq, g = mrc.combine(o["kind"], o["h"], sym["r"], o["w_man"], o["w_exp"],
                                     ant_en)
        res.append((sym, o, idx, yi, yq, g))
    return res


def evm_report(combined, n, log, label=""):
    """Per-symbol EVM of y/G against the transmitted points, overall and edge."""
    rows = []
    ku = 13 * n // 32
    for sym, o, idx, yi, yq, g in combined:
        z = (yi + 1j * yq) / np.maximum(g, 1)
        x = sym["x"][idx]
        kk = sym["kk"][idx]
        err = np.abs(z - x) ** 2
        edge = np.abs(kk) > 0.8 * ku
        rows.append((sym["desc"]["sym"], 10 * np.log10(err.mean()),
                     10 * np.log10(err[edge].mean())))
    log(label + " EVM dB (symbol, all, band edge): "
        + " ".join(f"{j}:{a:.1f}/{e:.1f}" for j, a, e in rows))
    return rows
