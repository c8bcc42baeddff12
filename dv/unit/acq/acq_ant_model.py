# =============================================================================
# acq_ant_model.py : antenna measures of the acquisition, bit for bit
# =============================================================================
"""Threshold test, runs and best groups of each antenna, the shift vector of
a reported run or a confirmed check, the lead antenna and the weighted sums,
as the acquisition specification gives them. The release events of
acq_model.run_logic are the input; this model changes position, coarse CFO,
reference and cycle of each and adds the vector."""

import math

import numpy as np

import acq_model as am

MASK32 = am.MASK32
U_OUT = 4            # steps from which an antenna is far
U_DEAD = 2           # steps below which an antenna keeps u = 0
U_FAR = 10           # shift of a far antenna
HYST = 512           # half a step either side of a held class
FLOOR_L2 = 10 * 1024  # E_cur E_half - |P|^2 floored at 2^-10 of the largest R^2
DEBIAS = 3           # visible when a/b >= 2^(5 - log2 N)
X_GUARD, Z_GUARD = 8, 6
READ_LEAD = 10       # trigger to the first cycle of the wait
TAIL = 11            # end of the wait to the selected values
CFO_PIPE = 22        # selected values to acq_found, as for a run end
CHECK_REF = 22       # check decision to acq_ref_valid
LT = [int(round(1024 * math.log2(1 + (i + 0.5) / 64))) for i in range(64)]


def log2_q10(x):
    x = int(x)
    if x <= 0:
        return 0
    m = x.bit_length() - 1
    return 1024 * m + LT[((x << 6) >> m) & 63]


# -----------------------------------------------------------------------------
# Per-antenna sums and metric
# -----------------------------------------------------------------------------
def antenna_sums(cols, a, restarts, n_after):
    """P, E_cur and E_half of antenna a over the windows of acq_model.tap_sums."""
    ci, cq, hi, hq, fi, fq = (c[:, a] for c in cols)
    terms = [ci * hi + cq * hq, cq * hi - ci * hq, ci * ci + cq * cq, hi * hi + hq * hq]
    olds = [hi * fi + hq * fq, hq * fi - hi * fq, hi * hi + hq * hq, fi * fi + fq * fq]
    total = ci.shape[0]
    out = [np.zeros(total, dtype=np.int64) for _ in terms]
    cuts = list(restarts) + [total]
    for j, (start, stop) in enumerate(zip(cuts[:-1], cuts[1:])):
        sub = np.arange(stop - start) >= n_after[j] // 2
        seg = slice(start, stop)
        for o, new, old in zip(out, terms, olds):
            o[seg] = np.cumsum(new[seg] - np.where(sub, old[seg], 0))
    return out


class Metric:
    """Threshold test, mantissas, shift, pair, Cauchy pair and DC terms of
    one antenna, per group."""

    def __init__(self, cols, a, restarts, n_after, thresh, n_at, dc_on):
        pr, pi, ec, eh = antenna_sums(cols, a, restarts, n_after)
        r = np.maximum(ec, eh)
        self.above, self.prm, self.pim = am.metric(pr, pi, r, thresh)
        self.s = np.maximum(0, am.bitlen(r) - am.NORM_W)
        self.rm = r >> self.s
        self.g = (ec >> self.s) * (eh >> self.s)
        ci, cq, hi, hq, fi, fq = (c[:, a:a + 1] for c in cols)
        dc = am.tap_dc_sums(ci, cq, hi, hq, fi, fq, restarts, n_after)
        xm, ex, ym, ey = am.dc_run_terms(pr, pi, r, dc, n_at)
        if not dc_on:
            xm, ex = np.zeros_like(xm), np.zeros_like(ex)
        self.dc = (xm, ex, ym, ey)

    def capture(self, k):
        return Capture(am.reduced_pair(self.prm, self.pim, self.rm, k),
                       am.leading_one(int(self.g[k])), int(self.prm[k]), int(self.pim[k]),
                       int(self.rm[k]), int(self.s[k]))

    def dc_terms(self, k):
        xm, ex, ym, ey = self.dc
        return int(xm[k]), int(ex[k]), int(ym[k]), int(ey[k])


class Capture:
    __slots__ = ("pair", "g", "re", "im", "rm", "s")

    def __init__(self, pair, g, re, im, rm, s):
        self.pair, self.g, self.re, self.im, self.rm, self.s = pair, g, re, im, rm, s


def value_greater(new, held):
    """Larger of two (mantissa, exponent) values with leading ones."""
    (nm, ne), (hm, he) = new, held
    if nm == 0:
        return False
    if hm == 0:
        return True
    return ne > he if ne != he else nm > hm


def dc_max(held, terms, first):
    xm, ex, ym, ey = terms
    if first or held is None:
        return terms
    hx, hex_, hy, hey = held
    x = (xm, ex) if value_greater((xm << 4, ex), (hx << 4, hex_)) else (hx, hex_)
    y = (ym, ey) if value_greater((ym, ey), (hy, hey)) else (hy, hey)
    return x + y


class AntState:
    """State of one antenna after a group, as the unit keeps it."""

    def __init__(self):
        self.armed = False
        self.restarted = True
        self.active = False
        self.has = False
        self.whas = False
        self.energy = False
        self.length = 0
        self.start = self.end = 0
        self.s_re = self.s_im = 0
        self.best = None
        self.own_best = None
        self.dc = None
        self.chk = None
        self.chk_dc = None

    def copy(self):
        other = AntState()
        for k, v in self.__dict__.items():
            setattr(other, k, v)
        return other


def update(st, k, metric, valid, t, search, run_max, win=False, wfirst=False):
    """One group of one antenna: arming and run, and the best group and DC
    maxima of the window, which holds the groups that follow a group taken
    into a run of the sums over all antennas (win), from the one after the
    run's first group (wfirst)."""
    up = bool(valid[k] and metric.above[k])
    hit = up and st.armed
    if not valid[k]:
        st.restarted = True
    elif st.restarted and not metric.above[k]:
        st.armed = True
    st.energy = int(metric.rm[k]) != 0
    cap = metric.capture(k)
    if win and up:
        restart = wfirst or not st.whas
        st.dc = dc_max(st.dc, metric.dc_terms(k), restart)
        if restart or am.ratio_greater(cap.pair, st.best.pair):
            st.best = cap
    if win and (wfirst or up):
        st.whas = up
    if hit:
        first = not st.active
        length = 0 if first else st.length
        if first:
            st.start = t
            st.s_re, st.s_im = cap.re, cap.im
            st.own_best = cap
        else:
            if length <= run_max:
                st.s_re += cap.re
                st.s_im += cap.im
            if search[k] and am.ratio_greater(cap.pair, st.own_best.pair):
                st.own_best = cap
        st.length = length if length > run_max else length + 1
        st.end = t
        st.active = True
        st.has = True
    else:
        st.active = False
    return up, cap


def simulate(groups, ants, metrics, valid, times, search, kill, skip, n_at, checks, wanted,
             takes):
    """Walks the groups and returns {group index: [state of each antenna]}
    after the wanted groups. checks: (arm group, lo, hi, result group);
    takes[k]: (taken, first of its run) of the sums over all antennas."""
    states = [AntState() for _ in range(ants)]
    snaps = {}
    check_at = {}
    for arm, lo, hi, res in checks:
        check_at.setdefault(arm, []).append((lo, hi, res))
    open_checks = []
    wanted = set(wanted)
    win = wfirst = False
    for k in range(groups):
        if k in kill:
            win = wfirst = False
            for st in states:
                st.active = False
                st.armed = False
                st.restarted = False
                st.has = False
                st.whas = False
        for lo, hi, res in check_at.get(k, []):
            open_checks = [(lo, hi, res)]
            for st in states:
                st.chk = None
        if k not in skip:
            t = times[k]
            open_checks = [c for c in open_checks if c[2] > k]
            for a in range(ants):
                st = states[a]
                up, cap = update(st, k, metrics[a], valid, t, search, 2 * int(n_at[k]), win,
                                 wfirst)
                for lo, hi, res in open_checks:
                    if (not search[k] and up and ((t - lo) & MASK32) < 2 ** 31
                            and ((hi - t) & MASK32) < 2 ** 31):
                        first = st.chk is None
                        st.chk_dc = dc_max(st.chk_dc, metrics[a].dc_terms(k), first)
                        if first or am.ratio_greater(cap.pair, st.chk.pair):
                            st.chk = cap
            taken, first = takes.get(k, (False, False))
            win, wfirst = taken and bool(search[k]), first and bool(search[k])
        if k in wanted:
            snaps[k] = [st.copy() for st in states]
    return snaps


# -----------------------------------------------------------------------------
# Vector
# -----------------------------------------------------------------------------
def carries_dc(terms):
    if terms is None:
        return False
    return am.dc_run_decide(*terms)


def levels(caps, present, energy, dcs, longs, ncode):
    """Visibility and Q.10 level of every antenna, as the unit forms them."""
    rows = []
    for cap, here, en, dc, long_run in zip(caps, present, energy, dcs, longs):
        if cap is None:
            rows.append(dict(vis=False, en=en, d=None, b=0, a=0))
            continue
        (ma, xa), (mb, xb) = cap.pair
        mg, xg = cap.g
        dx = xg - xa
        dzero = dx < 0
        d = 0
        if not dzero:
            d = mg - (0 if dx > 15 else ma >> dx)
            dzero = d <= 0
        k = xa - xb + DEBIAS + ncode
        debias = k > 0 or (k == 0 and ma >= mb)
        vis = bool(en and here and ma != 0 and debias and not carries_dc(dc) and not long_run)
        rows.append(dict(vis=vis, en=en,
                         d=None if dzero else log2_q10(d) + 1024 * (xg + 2 * cap.s),
                         b=log2_q10(mb) + 1024 * (xb + 2 * cap.s),
                         a=1024 * cap.s + ((log2_q10(ma) + 1024 * xa) >> 1)))
    return rows


def shift_class(excess):
    whole = excess >> 10
    if excess < 0 or whole < U_DEAD:
        return 0
    return whole if whole < U_OUT else U_FAR


def vector(rows, prev):
    """Shift vector, lead and mode ('zero', 'lead' or 'weighted'); prev is
    the vector of the last result, or None."""
    seen = [r for r in rows if r["vis"]]
    u = [0] * len(rows)
    if not seen:
        return u, None, "zero"
    floor = max(r["b"] for r in seen) - FLOOR_L2
    level = [(floor if r["d"] is None or r["d"] < floor else r["d"]) - r["a"] for r in rows]
    lead = min((i for i, r in enumerate(rows) if r["vis"]), key=lambda i: (level[i], i))
    for i, r in enumerate(rows):
        if not r["en"]:
            u[i] = 0
        elif not r["vis"]:
            u[i] = U_FAR
        else:
            excess = level[i] - level[lead]
            now = shift_class(excess)
            held = prev[i] if prev is not None and i < len(prev) else None
            if held is not None and held != now and held in (shift_class(excess - HYST),
                                                             shift_class(excess + HYST)):
                now = held
            u[i] = now
    if not any(u):
        return u, lead, "zero"
    others = [i for i, r in enumerate(rows) if r["en"] and i != lead]
    return u, lead, "lead" if all(u[i] == U_FAR for i in others) else "weighted"


def weighted(caps, sums, u, energy):
    """Pair and CFO sources of the weighted sums."""
    inside = [i for i in range(len(u)) if energy[i] and u[i] != U_FAR and caps[i] is not None]
    e = {i: caps[i].s + 15 - u[i] for i in inside}
    e_max = max(e.values(), default=0)
    x_re = x_im = y = z_re = z_im = 0
    for i in inside:
        k = e_max - e[i]
        x_re += (caps[i].re << X_GUARD) >> k
        x_im += (caps[i].im << X_GUARD) >> k
        y += (caps[i].rm << X_GUARD) >> k
        z_re += (sums[i][0] << Z_GUARD) >> k
        z_im += (sums[i][1] << Z_GUARD) >> k
    ys = max(0, y.bit_length() - am.NORM_W)
    xm_re, xm_im, ym = x_re >> ys, x_im >> ys, y >> ys
    pair = (am.leading_one(xm_re * xm_re + xm_im * xm_im), am.leading_one(ym * ym))
    zs = max(0, (abs(z_re) | abs(z_im)).bit_length() - 30)
    return pair, (x_re, x_im), (z_re >> zs, z_im >> zs)


# -----------------------------------------------------------------------------
# Events
# -----------------------------------------------------------------------------
def apply(found, results, groups, ants, cols, restarts, n_after, valid, times, search, kill,
          skip, n_at, checks, thresh, plateau, l_search, b_search, result_cycle, request_cycles,
          hold, cycles, search_cycles, takes, dc_on=True):
    """Found events and check results with the antenna measures applied.

    cols: (cur_i, cur_q, half_i, half_q, full_i, full_q), groups x antennas.
    checks: (arm group, lo, hi) of every check, in order. result_cycle[g] is
    the cycle of group g's threshold result; request_cycles the cycles of a
    search start or of DC hold in search; hold the DC hold and search_cycles
    seq_search per cycle."""
    def search_span(first, last):
        return [bool(search_cycles[min(c, cycles - 1)]) for c in range(first, last + 1)]

    metrics = [Metric(cols, a, restarts, n_after, thresh, n_at, dc_on) for a in range(ants)]
    check_list = []
    for (arm, lo, hi_t), res in zip(checks, results_by_arm(checks, results)):
        if res is not None:
            check_list.append((arm, lo, hi_t, res["index"]))
    wanted = [f["index"] for f in found] + [r["index"] for r in results]
    snaps = simulate(groups, ants, metrics, valid, times, search, kill, skip, n_at, check_list,
                     wanted, takes)
    requests = np.array(sorted(request_cycles), dtype=np.int64)
    events = sorted([(int(result_cycle[f["index"]]) + 1, "found", j) for j, f in enumerate(found)]
                    + [(int(result_cycle[r["index"]]), "check", j)
                       for j, r in enumerate(results) if r["ok"]])
    free_at = -1
    prev = None
    prev_final = -1
    out_found = {}
    out_results = [dict(r) for r in results]
    for trigger, kind, j in events:
        if has_request(requests, prev_final + 1, trigger):
            prev = None
        if trigger < free_at:
            continue
        if kind == "found":
            if has_request(requests, trigger, trigger):
                continue
            f = found[j]
            k = f["index"]
            states = snaps[k]
            t_s, t_e = times[f["window"][0]], times[f["window"][-1]]
            n = int(n_at[k])
            present = [st.whas for st in states]
            caps = [st.best if st.whas else None for st in states]
            rows = levels(caps, present, [st.energy for st in states],
                          [st.dc for st in states], [st.length > 2 * n for st in states],
                          n.bit_length() - 9)
            u, lead, mode = vector(rows, prev)
            proceed = trigger + READ_LEAD
            own = None
            if mode == "lead":
                limit = min(n // 4, n // 2 - 2 * b_search - 32)
                proceed, own = lead_wait(k, lead, states[lead], metrics[lead], proceed, takes,
                                         result_cycle, times, t_e, n, limit, ants, plateau,
                                         valid, search, n_at)
            final = proceed + TAIL - 1
            free_at = final + 1
            if has_request(requests, trigger, final) or not all(search_span(trigger, final)):
                continue
            prev, prev_final = u, final
            g = dict(f, u=u, mode=mode)
            if own is not None:
                mid = (own["start"] + (((own["end"] - own["start"]) & MASK32) >> 1)) & MASK32
                g["pre"] = (mid - (n - 1) - l_search // 2) & MASK32
                best = own["best"]
                if am.level_high(best.pair):
                    g["angle"], g["inc"] = am.coarse_cfo(best.re, best.im, n)
                else:
                    g["angle"], g["inc"] = am.coarse_cfo(own["s_re"], own["s_im"], n)
                g["ref_pair"] = best.pair
                g["mode"] = "own"
            elif mode != "zero":
                sums = [(st.s_re, st.s_im) for st in states]
                pair, x, z = weighted(caps, sums, u, [st.energy for st in states])
                src = x if am.level_high(pair) else z
                g["angle"], g["inc"] = am.coarse_cfo(src[0], src[1], n)
                g["ref_pair"] = pair
                g["mode"] = "weighted"
            g["cycle"] = proceed + TAIL + CFO_PIPE
            if not hold[min(g["cycle"], cycles) - 1]:
                out_found[j] = g
        else:
            r = out_results[j]
            k = r["index"]
            states = snaps[k]
            caps = [st.chk for st in states]
            n = int(n_at[k])
            rows = levels(caps, [c is not None for c in caps], [st.energy for st in states],
                          [st.chk_dc for st in states], [False] * ants, n.bit_length() - 9)
            u, lead, mode = vector(rows, prev)
            final = trigger + READ_LEAD + TAIL - 1
            free_at = final + 1
            r["u"], r["mode"] = u, mode
            if mode == "lead":
                r["ref_pair"] = caps[lead].pair
            elif mode == "weighted":
                pair, _, _ = weighted(caps, [(0, 0)] * ants, u, [st.energy for st in states])
                r["ref_pair"] = pair
            r["ref_cycle"] = trigger + CHECK_REF
            if any(search_span(trigger, final)) or has_request(requests, trigger + 1, final):
                r["ok_ref"] = False
            else:
                prev, prev_final = u, final
    return [out_found[j] for j in sorted(out_found)], out_results


def results_by_arm(checks, results):
    """The result of each check in order, None for a check replaced before
    its result."""
    out = []
    pending = list(results)
    for j, (arm, lo, hi) in enumerate(checks):
        nxt = checks[j + 1][0] if j + 1 < len(checks) else None
        if pending and pending[0]["index"] >= arm and (nxt is None or pending[0]["index"] < nxt):
            out.append(pending.pop(0))
        else:
            out.append(None)
    return out


def has_request(requests, first, last):
    if requests.size == 0 or last < first:
        return False
    j = np.searchsorted(requests, first)
    return j < requests.size and requests[j] <= last


def lead_wait(k, lead, state, metric, proceed, takes, result_cycle, times, t_e, n, limit, ants,
              plateau, valid, search, n_at):
    """Cycle at which the wait for the lead's own run ends, and that run
    when it can give the position (None otherwise). The lead's state after
    group g is seen from the cycle visible(g) on."""
    def visible(g):
        return int(result_cycle[g]) - (ants - 1 - lead) + 2

    timeout = None
    seen = [(None, state.copy())]
    st = state.copy()
    for g in range(k + 1, len(times)):
        if timeout is None:
            late = (times[g] - t_e - limit) & MASK32
            if late != 0 and late < 2 ** 31:
                timeout = int(result_cycle[g]) + 1
        prev = takes.get(g - 1, (False, False))
        update(st, g, metric, valid, times[g], search, 2 * int(n_at[g]),
               prev[0] and bool(search[g - 1]), prev[1] and bool(search[g - 1]))
        seen.append((visible(g), st.copy()))
        if timeout is not None and visible(g) > max(timeout, proceed):
            break

    def state_at(c):
        cur = seen[0][1]
        for vis, s_ in seen[1:]:
            if vis <= c:
                cur = s_
        return cur

    candidates = sorted({proceed} | {v for v, _ in seen[1:] if v > proceed} |
                        ({timeout} if timeout is not None and timeout > proceed else set()))
    for c in candidates:
        cur = state_at(c)
        if not cur.active:
            hold = max(1, plateau)
            if cur.has and hold <= cur.length <= 2 * n:
                return c, dict(start=cur.start, end=cur.end, s_re=cur.s_re, s_im=cur.s_im,
                               best=cur.own_best)
            return c, None
        if timeout is not None and c >= timeout:
            return c, None
    raise RuntimeError("lead wait past the stream")
