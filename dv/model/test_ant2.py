"""Two-antenna combining of the reference model against plain scalar code."""

from __future__ import annotations

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gen_cases  # noqa: E402
from fm_model import (ALL_FEATURES, COS, CTRL, CTRL_COMMIT, CTRL_ENABLE, CTRL_RESET, EST,  # noqa: E402
                      EST_FIXED, EST_LMS, EST_RLS, FF_BYPASS, FF_SHARED, FF_SURVIVOR, LARGE,
                      MET_MOD, REASON_ANTENNAS, REASON_RELEASE, RELEASE_FEATURES, SAVED_ANTENNAS,
                      SAVED_TAPS, SIN, SMALL, STEP_DATA, STEP_TAIL, STEP_TRAIN, ContextConfig,
                      Engine, FmModel, build_check, point, run_burst, sample_word, signed)
from test_model import (scalar_eps, scalar_filter_update, scalar_rls, t_interp,  # noqa: E402
                        t_predict, t_rnd, t_sat)

BUILDS = {"large": LARGE, "small": SMALL}

# Half the taps and half the filter taps of each build, as the decisions state them
HALF_TAPS = {"large": 4, "small": 2}
HALF_FF = {"large": 8, "small": 4}


def clamp(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def rotate(r, theta):
    idx = ((theta + (1 << 13)) >> 14) % 1024
    c, s = int(COS[idx]), int(SIN[idx])
    return (r[0] * c + r[1] * s + 2048) >> 12, (r[1] * c - r[0] * s + 2048) >> 12


# Scalar two-antenna step
def scalar_step2(st, cfg, build, inputs, kind, known):
    """inputs[a][s] is antenna a's sample of source s. Taps of antenna a are st["taps"][s]
    [a*H + i]. Returns the new state, and per destination the winner, its label and each
    antenna's winning error."""
    S, U, P = 1 << cfg.n, 1 << cfg.k, 1 << (cfg.m_log - cfg.z)
    H = build.taps // 2
    branch = {}
    for s in range(S):
        ys = [rotate(inputs[a][s], st["theta"][s]) for a in range(2)]
        isi = [[0, 0], [0, 0]]
        for a in range(2):
            for i in range(1, cfg.l + 1):
                ar, ai = point(cfg.m_log, (st["tail"][s] >> (4 * (i - 1))) & 0xF)
                fr, fi = st["taps"][s][a * H + i]
                isi[a][0] += fr * ar - fi * ai
                isi[a][1] += fr * ai + fi * ar
        for x in range(U):
            sub = x if cfg.nu == 0 else cfg.subset[(s % (1 << cfg.nu)) * U + x]
            cands = []
            for p in range(P):
                label = (sub & ((1 << cfg.z) - 1)) | (p << cfg.z)
                ar, ai = point(cfg.m_log, label)
                errors, d2 = [], 0
                for a in range(2):
                    fr, fi = st["taps"][s][a * H]
                    er = clamp((ys[a][0] * 2048 - isi[a][0] - (fr * ar - fi * ai) + 1024) >> 11, 16)
                    ei = clamp((ys[a][1] * 2048 - isi[a][1] - (fr * ai + fi * ar) + 1024) >> 11, 16)
                    errors.append((er, ei))
                    d2 += er * er + ei * ei
                bm = min(4095, d2 >> cfg.bm_shift)
                ok = (label == known if kind == STEP_TRAIN else x == known if kind == STEP_TAIL
                      else True)
                cands.append((not ok, bm, p, label, errors, ok))
            cands.sort(key=lambda c: (c[0], c[1], c[2]))
            branch[s, x] = dict(bm=cands[0][1], label=cands[0][3], e=cands[0][4], ok=cands[0][5],
                                y=ys)
    new = {key: [None] * S for key in st}
    hist = {}
    events = 0
    for d in range(S):
        x = d % U
        cands = []
        for y in range(U):
            pred = (d >> cfg.k) | (y << (cfg.n - cfg.k))
            b = branch[pred, x]
            cands.append(dict(y=y, pred=pred, c=(st["metric"][pred] + b["bm"]) % MET_MOD,
                              valid=st["valid"][pred] and b["ok"], b=b))
        order = []
        for cand in (c for c in cands if c["valid"]):
            pos = 0
            while pos < len(order) and not (cand["c"] - order[pos]["c"]) % MET_MOD >= MET_MOD // 2:
                pos += 1
            order.insert(pos, cand)
        win = order[0] if order else cands[0]
        s, b = win["pred"], win["b"]
        regressor = [point(cfg.m_log, b["label"])] + [
            point(cfg.m_log, (st["tail"][s] >> (4 * (i - 1))) & 0xF) for i in range(1, cfg.l + 1)]
        taps = [list(t) for t in st["taps"][s]]
        adapts = cfg.ff_mode in (FF_SURVIVOR, FF_SHARED) and cfg.ff_mu > 0
        hit = False
        if cfg.est == EST_LMS:
            for a in range(2):
                er, ei = b["e"][a]
                for i in range(1 if adapts else 0, cfg.l + 1):
                    ar, ai = regressor[i]
                    for c, prod in ((0, er * ar + ei * ai), (1, ei * ar - er * ai)):
                        raw = taps[a * H + i][c] + ((cfg.mu * prod + 8192) >> 14)
                        taps[a * H + i][c] = clamp(raw, 16)
                        hit |= taps[a * H + i][c] != raw
        elif cfg.est == EST_RLS:
            active = [i for i in range(cfg.l + 1) if not (i == 0 and adapts)]
            for a in range(2):
                p_new, own, own_hit = scalar_rls(st["p"][s], taps[a * H: a * H + 4], regressor
                                                 + [(0, 0)] * (4 - len(regressor)), b["e"][a],
                                                 cfg.forget, active)
                taps[a * H: a * H + 4] = own
                hit |= own_hit
            new["p"][d] = p_new
        events += hit
        phi_sum = 0
        for a in range(2):
            yr, yi = b["y"][a]
            sr, si = yr - b["e"][a][0], yi - b["e"][a][1]
            phi_sum += yi * sr - yr * si
        phi = clamp((phi_sum + 32) >> 6, 16)
        new["theta"][d] = (st["theta"][s] + st["omega"][s] + ((cfg.g1 * phi + 2) >> 2)) % (1 << 24)
        new["omega"][d] = clamp(st["omega"][s] + ((cfg.g2 * phi + 512) >> 10), 24)
        new["taps"][d] = [tuple(t) for t in taps]
        new["tail"][d] = ((st["tail"][s] << 4) | b["label"]) & ((1 << (4 * build.tail_labels)) - 1)
        new["metric"][d] = win["c"]
        new["valid"][d] = bool(order)
        hist[d] = dict(pred=s, y=win["y"], label=b["label"], e=b["e"])
    return new, hist, events


def engine_state(engine, rls=False):
    S, T = engine.S, engine.T
    out = dict(
        theta=[int(v) for v in engine.theta[0]], omega=[int(v) for v in engine.omega[0]],
        taps=[[(int(engine.f_re[0, s, i]), int(engine.f_im[0, s, i])) for i in range(T)]
              for s in range(S)],
        tail=[int(v) for v in engine.tail[0]], metric=[int(v) for v in engine.metric[0]],
        valid=[bool(v) for v in engine.valid[0]])
    if rls:
        out["p"] = [{(i, j): (int(engine.p_re[0, s, i, j]), int(engine.p_im[0, s, i, j]))
                     for i in range(4) for j in range(i, 4)} for s in range(S)]
    return out


def two_antenna_cfg(**fields):
    base = dict(est=EST_LMS, mu=3000, g1=9000, g2=3000, bm_shift=4, two_antennas=True)
    base.update(fields)
    cfg = ContextConfig(**base)
    cfg.subset[:8] = gen_cases.TCM4_SUBSET
    return cfg


def randomize(engine, build, cfg, rng, tap_span=12000):
    S = engine.S
    engine.theta[0] = rng.integers(0, 1 << 24, S)
    engine.omega[0] = rng.integers(-20000, 20000, S)
    engine.f_re[0] = rng.integers(-tap_span, tap_span, (S, build.taps))
    engine.f_im[0] = rng.integers(-tap_span, tap_span, (S, build.taps))
    engine.tail[0] = rng.integers(0, 1 << (4 * build.tail_labels), S) & int(
        sum(((1 << cfg.m_log) - 1) << (4 * i) for i in range(build.tail_labels)))
    engine.metric[0] = (rng.integers(0, 3000, S) + MET_MOD - 1500) % MET_MOD
    engine.valid[0] = rng.random(S) < 0.7


STEPS = [(STEP_TRAIN, 3), (STEP_DATA, 0), (STEP_DATA, 0), (STEP_DATA, 0), (STEP_TAIL, 1),
         (STEP_TAIL, 0)]

LMS_CONFIGS = [
    ("large", dict(m_log=2, n=4, k=2, z=2, l=3)),
    ("large", dict(m_log=3, n=2, k=1, z=2, nu=2, l=0)),
    ("large", dict(m_log=4, n=4, k=4, z=4, l=1, bm_shift=2)),
    ("large", dict(m_log=2, n=3, k=1, z=1, l=2, mu=30000)),
    ("small", dict(m_log=3, n=3, k=1, z=1, nu=2, l=1)),
    ("small", dict(m_log=1, n=4, k=1, z=1, l=1, bm_shift=0, mu=32000)),
]


@pytest.mark.parametrize("build_name,fields", LMS_CONFIGS)
def test_summed_metric_per_antenna_lms_and_phase_detector(build_name, fields):
    """Bypass steps from random survivor states: both antennas' errors, the summed d2, the
    LMS update of each antenna's taps, the phase detector sum and the saturation events"""
    build = BUILDS[build_name]
    rng = np.random.default_rng(11)
    cfg = two_antenna_cfg(**fields)
    engine = Engine(build, cfg, 1, np.zeros((build.taps, 2), dtype=np.int64), 0, 0)
    randomize(engine, build, cfg, rng, 30000 if cfg.mu > 20000 else 12000)
    events = 0
    for kind, known in STEPS:
        r = [(int(v), int(w)) for v, w in rng.integers(-1500, 1500, (2, 2))]
        inputs = [[r[a]] * engine.S for a in range(2)]
        expected, hist, count = scalar_step2(engine_state(engine), cfg, build, inputs, kind, known)
        engine.step(r[0][0], r[0][1], kind, known, ant1=r[1])
        events += count
        assert engine_state(engine) == expected
        for d in range(engine.S):
            assert (int(engine.hist_win[-1][0, d]), int(engine.hist_label[-1][0, d])) == \
                (hist[d]["y"], hist[d]["label"])
        assert int(engine.saturation[0]) == events
    if cfg.mu > 20000:
        assert events > 0


@pytest.mark.parametrize("fields", [dict(m_log=2, n=4, k=2, z=2, l=3),
                                    dict(m_log=2, n=2, k=1, z=1, l=2, ff_mode=FF_SHARED, ff_mu=50,
                                         ff_taps=4)])
def test_rls_shares_p_and_k_and_updates_each_antennas_taps(fields):
    build = LARGE
    rng = np.random.default_rng(12)
    cfg = two_antenna_cfg(est=EST_RLS, forget=0xF000, mu=20972, **fields)
    ff = cfg.ff_mode == FF_SHARED
    x0 = (np.zeros((1, cfg.ff_taps), dtype=np.int64),) * 2
    engine = Engine(build, cfg, 1, np.zeros((build.taps, 2), dtype=np.int64), 0, 0,
                    ff_start=None, x0=x0 if ff else None, ant1_start=x0 if ff else None)
    randomize(engine, build, cfg, rng)
    S = engine.S
    upper = np.triu(np.ones((4, 4), dtype=bool), 1)
    for s in range(S):
        m = rng.integers(-1 << 24, 1 << 24, (4, 4)) + 1j * rng.integers(-1 << 24, 1 << 24, (4, 4))
        m = m @ m.conj().T / (1 << 28) + np.eye(4) * (1 << 28)
        re = np.round(m.real).astype(np.int64)
        im = np.where(upper, np.round(m.imag).astype(np.int64), 0)
        engine.p_re[0, s] = np.triu(re) + np.triu(re, 1).T
        engine.p_im[0, s] = im - im.T
    for kind, known in STEPS[1:4]:
        r = [(int(v), int(w)) for v, w in rng.integers(-1500, 1500, (2, 2))]
        state = engine_state(engine, rls=True)
        if ff:
            inputs = [[(int(engine.z_re[0]), int(engine.z_im[0]))] * S,
                      [(int(engine.z1_re[0]), int(engine.z1_im[0]))] * S]
            x = [tuple(rng.integers(-900, 900, (2, 1, cfg.ff_taps))) for _ in range(4)]
            engine.step(0, 0, kind, known, x[0], x[1], ant1=(x[2], x[3]))
        else:
            inputs = [[r[a]] * S for a in range(2)]
            engine.step(r[0][0], r[0][1], kind, known, ant1=r[1])
        expected, _, _ = scalar_step2(state, cfg, build, inputs, kind, known)
        assert engine_state(engine, rls=True) == expected


def half_x(rng, nf):
    return [(int(a), int(b)) for a, b in rng.integers(-2048, 2048, (nf, 2))]


def as_rows(x):
    return np.array([[v[0] for v in x]]), np.array([[v[1] for v in x]])


@pytest.mark.parametrize("build_name,nf,loud", [("large", 8, 0), ("large", 3, 1), ("small", 4, 0),
                                                ("small", 4, 1)])
def test_per_survivor_filter_of_each_antenna(build_name, nf, loud):
    """Mode 1: each antenna's taps in its half, own look-ahead output, own update from its
    own ε, and one event per destination for either antenna's taps and one for either z"""
    build = BUILDS[build_name]
    F = build.ff_taps
    rng = np.random.default_rng(13)
    cfg = two_antenna_cfg(m_log=2, n=2, k=1, z=1, l=1, ff_mode=FF_SURVIVOR, ff_taps=nf,
                          ff_mu=60, mu=500)
    x0 = [half_x(rng, nf) for _ in range(2)]
    engine = Engine(build, cfg, 1, np.zeros((build.taps, 2), dtype=np.int64), 0, 0,
                    x0=as_rows(x0[0]), ant1_start=as_rows(x0[1]))
    randomize(engine, build, cfg, rng, 9000)
    S = engine.S
    for s in range(S):
        for a in range(2):
            for i in range(nf):
                for part in (engine.b_re, engine.b_im):
                    if a == loud:
                        part[0, s, a * (F // 2) + i] = rng.choice([-1, 1]) * rng.integers(31000, 32768)
                    else:
                        part[0, s, a * (F // 2) + i] = rng.integers(-3000, 3000)
    engine.z_re[0] = rng.integers(-2048, 2048, S)
    engine.z_im[0] = rng.integers(-2048, 2048, S)
    engine.z1_re[0] = rng.integers(-2048, 2048, S)
    engine.z1_im[0] = rng.integers(-2048, 2048, S)
    events = int(engine.saturation[0])
    x_now = [half_x(rng, nf) for _ in range(2)]
    for kind, known in STEPS[1:5]:
        x_next = [half_x(rng, nf) for _ in range(2)]
        state = engine_state(engine)
        filt = [[(int(engine.b_re[0, s, i]), int(engine.b_im[0, s, i])) for i in range(F)]
                for s in range(S)]
        inputs = [[(int(engine.z_re[0, s]), int(engine.z_im[0, s])) for s in range(S)],
                  [(int(engine.z1_re[0, s]), int(engine.z1_im[0, s])) for s in range(S)]]
        expected, hist, count = scalar_step2(state, cfg, build, inputs, kind, known)
        engine.step(0, 0, kind, known, as_rows(x_now[0]), as_rows(x_next[0]),
                    ant1=(as_rows(x_now[1]), as_rows(x_next[1])))
        assert engine_state(engine) == expected
        for d in range(S):
            w = hist[d]["pred"]
            taps_hit = z_hit = False
            for a in range(2):
                eps = scalar_eps(hist[d]["e"][a], state["theta"][w])
                own = filt[w][a * (F // 2): a * (F // 2) + nf]
                taps, z, (t_hit, o_hit) = scalar_filter_update(own, eps, x_now[a], x_next[a],
                                                               cfg.ff_mu, nf)
                taps_hit |= t_hit
                z_hit |= o_hit
                got = [(int(engine.b_re[0, d, a * (F // 2) + i]), int(engine.b_im[0, d, a * (F // 2) + i]))
                       for i in range(nf)]
                assert got == taps
                pair = engine._get("z", a)
                assert (int(pair[0][0, d]), int(pair[1][0, d])) == z
            count += taps_hit + z_hit
        events += count
        assert int(engine.saturation[0]) == events
        assert not engine.b_re[0][:, [i for i in range(F) if i % (F // 2) >= nf]].any()
        x_now = x_next


def test_shared_filter_unit_start_taps():
    build, nf = LARGE, 5
    F = build.ff_taps
    cfg = two_antenna_cfg(m_log=2, n=3, k=1, z=1, l=2, ff_mode=FF_SHARED, ff_taps=nf, ff_mu=3000)
    x0 = as_rows([(5, 6)] * nf)
    engine = Engine(build, cfg, 1, np.zeros((8, 2), dtype=np.int64), 0, 0, x0=x0, ant1_start=x0)
    start = [(int(engine.b_re[0, i]), int(engine.b_im[0, i])) for i in range(F)]
    assert start == [(16384, 0) if i in (1, F // 2 + 1) else (0, 0) for i in range(F)]


@pytest.mark.parametrize("loud", [0, 1])
def test_shared_filter_of_each_antenna(loud):
    """Mode 2: one filter per antenna, updated two steps late from its own ε* of the best
    state, one event per step for either antenna's taps and one for either output"""
    build, nf = LARGE, 5
    F = build.ff_taps
    rng = np.random.default_rng(14 + loud)
    cfg = two_antenna_cfg(m_log=2, n=3, k=1, z=1, l=2, ff_mode=FF_SHARED, ff_taps=nf, ff_mu=60,
                          mu=400, g1=2000, g2=0)
    xs = [[half_x(rng, nf) for _ in range(12)] for _ in range(2)]
    start = [(int(a), int(b)) for a, b in rng.integers(-3000, 3000, (F, 2))]
    start[loud * (F // 2): loud * (F // 2) + nf] = [
        (int(a), int(b)) for a, b in rng.choice([-1, 1], (nf, 2)) * rng.integers(31000, 32768, (nf, 2))]
    engine = Engine(build, cfg, 1, np.array([(8192, 0), (0, 0), (0, 0), (0, 0)] * 2), 0, 0,
                    ff_start=start, x0=as_rows(xs[0][0]), ant1_start=as_rows(xs[1][0]))
    filt = [start[:nf], start[F // 2: F // 2 + nf]]

    def output(a, x):
        raw = (t_rnd(sum(b[0] * v[0] - b[1] * v[1] for b, v in zip(filt[a], x)), 14),
               t_rnd(sum(b[0] * v[1] + b[1] * v[0] for b, v in zip(filt[a], x)), 14))
        return (clamp(raw[0], 12), clamp(raw[1], 12)), (clamp(raw[0], 12), clamp(raw[1], 12)) != raw

    events = int(any(output(a, xs[a][0])[1] for a in range(2)))
    assert int(engine.saturation[0]) == events
    pending = []
    for j in range(10):
        state = engine_state(engine)
        inputs = [[(int(engine.z_re[0]), int(engine.z_im[0]))] * engine.S,
                  [(int(engine.z1_re[0]), int(engine.z1_im[0]))] * engine.S]
        expected, hist, count = scalar_step2(state, cfg, build, inputs, STEP_DATA, 0)
        events += count
        engine.step(0, 0, STEP_DATA, 0, as_rows(xs[0][j]), as_rows(xs[0][j + 1]),
                    ant1=(as_rows(xs[1][j]), as_rows(xs[1][j + 1])))
        assert engine_state(engine) == expected
        best = int(engine.best_state[-1][0])
        w = hist[best]["pred"]
        eps = [scalar_eps(hist[best]["e"][a], state["theta"][w]) for a in range(2)]
        if pending:
            old_eps, old_x = pending.pop()
            hit = False
            for a in range(2):
                raw = [(b[0] - t_rnd(cfg.ff_mu * (old_eps[a][0] * x[0] + old_eps[a][1] * x[1]), 16),
                        b[1] - t_rnd(cfg.ff_mu * (old_eps[a][1] * x[0] - old_eps[a][0] * x[1]), 16))
                       for b, x in zip(filt[a], old_x[a])]
                filt[a] = [(clamp(v[0], 16), clamp(v[1], 16)) for v in raw]
                hit |= filt[a] != raw
            events += hit
        pending.append((eps, [xs[0][j], xs[1][j]]))
        hit = False
        for a in range(2):
            got = [(int(engine.b_re[0, a * (F // 2) + i]), int(engine.b_im[0, a * (F // 2) + i]))
                   for i in range(nf)]
            assert got == filt[a]
            z, z_hit = output(a, xs[a][j + 1])
            hit |= z_hit
            pair = engine._get("z", a)
            assert (int(pair[0][0]), int(pair[1][0])) == z
        events += hit
        assert int(engine.saturation[0]) == events
    assert events > 0


@pytest.mark.parametrize("build_name", ["large", "small"])
def test_timing_interpolates_both_antennas_at_one_epoch_and_sums_the_detector(build_name):
    build = BUILDS[build_name]
    rng = np.random.default_rng(15)
    cfg = two_antenna_cfg(m_log=2, n=2, k=1, z=1, l=1, tim_on=True, tim_g1=300, tim_g2=900,
                          mu=300)
    n_symbols = 12
    halves = [[(int(a), int(b)) for a, b in rng.integers(-1500, 1500, (2 * n_symbols, 2))]
              for _ in range(2)]

    def window(a, j):
        w = [halves[a][m] if 0 <= m < 2 * n_symbols else (0, 0) for m in range(2 * j - 1, 2 * j + 6)]
        return np.array([[v[0] for v in w]]), np.array([[v[1] for v in w]])

    tau0 = int(rng.integers(-(1 << 22), 1 << 22))
    w0 = window(0, -1)
    engine = Engine(build, cfg, 1, np.array([(8192, 0)] + [(0, 0)] * (build.taps - 1)), 0, 0,
                    timing=(tau0, 1000, w0[0], w0[1]), ant1_start=window(1, -1))
    S = engine.S
    for a in range(2):
        sample, deriv = t_interp(halves[a], -1, tau0)
        pair, dpair = engine._get("tr", a), engine._get("td", a)
        assert all((int(pair[0][0, s]), int(pair[1][0, s])) == sample for s in range(S))
        assert all((int(dpair[0][0, s]), int(dpair[1][0, s])) == deriv for s in range(S))
    for j in range(n_symbols - 1):
        state = engine_state(engine)
        tau = [int(v) for v in engine.tau[0]]
        drift = [int(v) for v in engine.drift[0]]
        tphi = [int(v) for v in engine.tim_phi[0]]
        r = [[(int(engine._get("tr", a)[0][0, s]), int(engine._get("tr", a)[1][0, s])) for s in range(S)]
             for a in range(2)]
        deriv = [[(int(engine._get("td", a)[0][0, s]), int(engine._get("td", a)[1][0, s]))
                  for s in range(S)] for a in range(2)]
        expected, hist, _ = scalar_step2(state, cfg, build, r, STEP_DATA, 0)
        engine.step(0, 0, STEP_DATA, 0, window=window(0, j), ant1=window(1, j))
        assert engine_state(engine) == expected
        for d in range(S):
            w = hist[d]["pred"]
            tau_new, drift_new, _ = t_predict(tau[w], drift[w], tphi[w], cfg.tim_g1, cfg.tim_g2)
            total = 0
            for a in range(2):
                eps = scalar_eps(hist[d]["e"][a], state["theta"][w])
                total += eps[0] * deriv[a][w][0] + eps[1] * deriv[a][w][1]
                sample, slope = t_interp(halves[a], j, tau_new)
                pair, dpair = engine._get("tr", a), engine._get("td", a)
                assert (int(pair[0][0, d]), int(pair[1][0, d])) == sample
                assert (int(dpair[0][0, d]), int(dpair[1][0, d])) == slope
            assert int(engine.tim_phi[0, d]) == t_sat(t_rnd(total, 2), 16)
            assert (int(engine.tau[0, d]), int(engine.drift[0, d])) == (tau_new, drift_new)


# Build check
@pytest.mark.parametrize("build_name", ["large", "small"])
def test_reason_17_limits(build_name):
    build = BUILDS[build_name]
    for l in range(8):
        for mode in (FF_BYPASS, FF_SURVIVOR, FF_SHARED):
            for nf in (0, 2, 3, 4, 5, 8, 9, 16):
                cfg = ContextConfig(m_log=2, n=2, k=1, z=1, l=l, est=EST_LMS, ff_mode=mode,
                                    ff_taps=nf, two_antennas=True)
                too_long = l + 1 > HALF_TAPS[build_name] or (mode != FF_BYPASS and nf > HALF_FF[build_name])
                reasons = build_check(cfg, build, ALL_FEATURES)
                assert bool(reasons & REASON_ANTENNAS) == too_long, (l, mode, nf)
                one = build_check(ContextConfig(**{**cfg.__dict__, "two_antennas": False}), build,
                                  ALL_FEATURES)
                assert reasons & ~REASON_ANTENNAS == one
                gated = build_check(cfg, build, ALL_FEATURES - {"two_antennas"})
                assert gated == reasons | REASON_RELEASE


def test_rls_two_antennas_keeps_reason_10_only():
    for l in range(4):
        for forget in (0xD000, 0xF000):
            cfg = ContextConfig(m_log=2, n=2, k=1, z=1, l=l, est=EST_RLS, forget=forget,
                                two_antennas=True)
            one = ContextConfig(**{**cfg.__dict__, "two_antennas": False})
            assert build_check(cfg, LARGE, ALL_FEATURES) == build_check(one, LARGE, ALL_FEATURES)


def test_gate_and_registers():
    """While the gate is closed BUILD1 bit 26 reads 0 and a commit with EST bit 10 is refused
    with reason 15; EST bit 10 is a pending field"""
    closed = ALL_FEATURES - {"two_antennas"}
    for features in (closed, ALL_FEATURES, RELEASE_FEATURES):
        bit = int("two_antennas" in features)
        model = FmModel("large", features)
        assert (model.read(0x008)[0] >> 26) & 1 == bit
        cfg = ContextConfig(m_log=2, n=2, k=1, z=1, l=1, two_antennas=True)
        model.configure(2, cfg)
        base = 0x1000 + 2 * 0x400
        assert (model.read(base + EST)[0] >> 10) & 1 == 1
        status = model.read(base + 0x004)[0]
        assert status & 0x3FF00 == (0 if bit else REASON_RELEASE)


# Saved antenna count and INIT
def status_taps(beats, build):
    status = [beat[0] for beat in beats if beat[1] == 1]
    return [(signed(w, 16), signed(w >> 16, 16)) for w in status[3: 3 + build.taps]], status


def short_probe(model, ctx, words):
    """A short burst reports the values its INIT wrote"""
    for i, word in enumerate(words):
        model.beat(ctx, word, i == len(words) - 1)
    return model.take_outputs(ctx)


@pytest.mark.parametrize("est", [EST_LMS, EST_RLS])
def test_saved_antenna_count_and_init_choice(est):
    build = LARGE
    rng = np.random.default_rng(16)
    model = FmModel("large", ALL_FEATURES)
    base = 0x1000
    cfg_two = ContextConfig(m_log=2, n=2, k=1, z=1, l=2, est=est, mu=2000 if est == EST_LMS else 20972,
                            forget=0xF000, g1=3000, pre_len=4, tail_len=1, two_antennas=True,
                            init_taps=[(7000, 100), (900, 0), (0, 300), (0, 0), (6000, -50),
                                       (0, 700), (200, 0), (0, 0)], init_phase=12345, init_freq=17)
    words = [sample_word(*v) for v in rng.integers(-900, 900, (80, 4))]
    assert model.read(base + SAVED_ANTENNAS)[0] == 0

    # A two-antenna burst writes the saved state and sets the count
    model.configure(0, cfg_two)
    for i, word in enumerate(words):
        model.beat(0, word, i == len(words) - 1)
    model.take_outputs(0)
    assert model.read(base + SAVED_ANTENNAS)[0] == 1
    saved = [model.read(base + SAVED_TAPS + 4 * i)[0] for i in range(8)]
    saved_taps = [(signed(w, 16), signed(w >> 16, 16)) for w in saved]
    saved_theta = model.read(base + 0x280)[0]
    saved_p = model.contexts[0].saved[3]
    assert saved_taps != cfg_two.init_taps

    # from_saved with one antenna: taps from INIT_TAPS, θ from the saved state, P = δ·I
    one = ContextConfig(**{**cfg_two.__dict__, "two_antennas": False, "from_saved": True,
                           "init_taps": [(8192, 0), (1, 2), (3, 4), (5, 6), (7, 8), (9, 10),
                                         (11, 12), (13, 14)]})
    model.configure(0, one)
    taps, status = status_taps(short_probe(model, 0, words[:6]), build)
    assert taps == one.init_taps and status[1] == saved_theta
    assert model.contexts[0].saved_antennas == 1

    # from_saved with two antennas: taps and P from the saved state
    two = ContextConfig(**{**cfg_two.__dict__, "from_saved": True})
    model.configure(0, two)
    model.beat(0, words[0], False)
    model.beat(0, words[1], False)
    runner = model.contexts[0].runner
    assert runner.init_taps == saved_taps
    if est == EST_RLS:
        assert runner.init_p == saved_p and saved_p is not None
    model.beat(0, words[2], True)
    model.take_outputs(0)

    # A context reset keeps the saved state and its count, enabled or not
    model.write(base + CTRL, CTRL_ENABLE | CTRL_RESET)
    assert model.read(base + SAVED_ANTENNAS)[0] == 1
    assert [model.read(base + SAVED_TAPS + 4 * i)[0] for i in range(8)] == saved
    model.write(base + CTRL, CTRL_RESET)
    assert model.read(base + SAVED_ANTENNAS)[0] == 1
    model.write(base + CTRL, CTRL_ENABLE | CTRL_RESET)
    assert model.read(base + SAVED_ANTENNAS)[0] == 1

    # After the reset a two-antenna burst still takes the saved taps and P
    model.beat(0, words[0], False)
    model.beat(0, words[1], False)
    runner = model.contexts[0].runner
    assert runner.init_taps == saved_taps
    if est == EST_RLS:
        assert runner.init_p == saved_p
    model.beat(0, words[2], True)
    model.take_outputs(0)

    # and a one-antenna burst still starts from INIT_TAPS, never from antenna 1's taps
    model.configure(0, one)
    taps, status = status_taps(short_probe(model, 0, words[:6]), build)
    assert taps == one.init_taps and taps != saved_taps and status[1] == saved_theta
    assert model.read(base + SAVED_ANTENNAS)[0] == 1

    # A one-antenna FINAL clears the count, and rst_n clears it
    model.configure(0, two)
    for i, word in enumerate(words):
        model.beat(0, word, i == len(words) - 1)
    assert model.read(base + SAVED_ANTENNAS)[0] == 1
    model.configure(0, ContextConfig(**{**one.__dict__, "from_saved": False}))
    for i, word in enumerate(words):
        model.beat(0, word, i == len(words) - 1)
    assert model.read(base + SAVED_ANTENNAS)[0] == 0
    model.configure(0, two)
    for i, word in enumerate(words):
        model.beat(0, word, i == len(words) - 1)
    assert model.read(base + SAVED_ANTENNAS)[0] == 1
    model.reset()
    assert model.read(base + SAVED_ANTENNAS)[0] == 0


def test_reset_in_mid_burst_keeps_the_saved_state_and_count():
    model = FmModel("large", ALL_FEATURES)
    rng = np.random.default_rng(18)
    base = 0x1000
    one = ContextConfig(m_log=2, n=2, k=1, z=1, l=2, est=EST_LMS, mu=2000, g1=3000, pre_len=4,
                        tail_len=1, from_saved=True,
                        init_taps=[(7000, 100), (900, 0), (0, 300)] + [(0, 0)] * 5)
    two = ContextConfig(**{**one.__dict__, "two_antennas": True,
                           "init_taps": [(6000, 0), (800, 0), (0, 0), (0, 0), (0, 5000),
                                         (300, 0), (0, 0), (0, 0)]})
    words = [sample_word(*v) for v in rng.integers(-900, 900, (80, 4))]

    # One-antenna FINAL
    model.configure(0, one)
    for i, word in enumerate(words):
        model.beat(0, word, i == len(words) - 1)
    model.take_outputs(0)
    saved = model.contexts[0].saved
    saved_taps = [model.read(base + SAVED_TAPS + 4 * i)[0] for i in range(8)]
    assert saved is not None and model.read(base + SAVED_ANTENNAS)[0] == 0

    # A two-antenna burst reset after 20 of its 40 symbols is aborted and saves nothing
    model.configure(0, two)
    for word in words[:40]:
        model.beat(0, word, False)
    assert model.contexts[0].runner.steps == 20 - two.tail_len
    model.write(base + CTRL, CTRL_ENABLE | CTRL_RESET)
    flags = [beat[0] for beat in model.take_outputs(0) if beat[1] == 1][0] >> 24
    assert flags & 0x08
    assert model.contexts[0].saved is saved and model.read(base + SAVED_ANTENNAS)[0] == 0
    assert [model.read(base + SAVED_TAPS + 4 * i)[0] for i in range(8)] == saved_taps
    for i, word in enumerate(words[40:]):
        model.beat(0, word, i == len(words) - 41)
    assert model.contexts[0].runner is None and not model.take_outputs(0)

    # The next two-antenna burst starts from INIT_TAPS and its FINAL sets the count
    model.beat(0, words[0], False)
    model.beat(0, words[1], False)
    assert model.contexts[0].runner.init_taps == two.init_taps
    for i, word in enumerate(words[2:]):
        model.beat(0, word, i == len(words) - 3)
    assert model.read(base + SAVED_ANTENNAS)[0] == 1


def test_saved_filter_taps_follow_the_antenna_count():
    model = FmModel("small", ALL_FEATURES)
    rng = np.random.default_rng(17)
    cfg = ContextConfig(m_log=2, n=2, k=1, z=1, l=1, est=EST_LMS, mu=500, ff_mode=FF_SURVIVOR,
                        ff_taps=4, ff_mu=2000, pre_len=2, tail_len=1, two_antennas=True,
                        init_taps=[(8192, 0), (0, 0), (8192, 0), (0, 0)] + [(0, 0)] * 4)
    words = [sample_word(*v) for v in rng.integers(-900, 900, (60, 4))]
    model.configure(0, cfg)
    for i, word in enumerate(words):
        model.beat(0, word, i == len(words) - 1)
    saved_ff = model.contexts[0].saved[4]
    unit = [(16384, 0) if i == 1 else (0, 0) for i in range(8)]
    one = ContextConfig(**{**cfg.__dict__, "two_antennas": False, "from_saved": True,
                           "ff_taps": 8})
    one_init = ContextConfig(**{**one.__dict__, "ff_init": True,
                                "ff_init_taps": [(100 * i, -50 * i) for i in range(8)]})
    two = ContextConfig(**{**cfg.__dict__, "from_saved": True})

    def filter_start(config, reset=False):
        model.configure(0, config)
        if reset:
            model.write(0x1000 + CTRL, CTRL_ENABLE | CTRL_RESET)
        model.beat(0, words[0], False)
        model.beat(0, words[1], False)
        start = model.contexts[0].runner.ff_start
        model.beat(0, words[2], True)
        model.take_outputs(0)
        return start

    # A one-antenna burst starts from the unit tap or FF_INIT_TAPS, before and after a reset
    for reset in (False, True):
        assert filter_start(one, reset) == unit
        assert filter_start(one_init, reset) == one_init.ff_init_taps
        assert model.read(0x1000 + SAVED_ANTENNAS)[0] == 1
        assert filter_start(two, reset) == saved_ff and saved_ff[5] != (0, 0)


# High half of a one-antenna context
HIGH_HALF_CONFIGS = [
    ("large", dict(m_log=2, n=4, k=2, z=2, l=3, est=EST_LMS, mu=2000, g1=3000, g2=500)),
    ("large", dict(m_log=2, n=2, k=1, z=1, l=2, est=EST_RLS, mu=20972, forget=0xF000)),
    ("large", dict(m_log=2, n=2, k=1, z=1, l=1, est=EST_LMS, mu=500, ff_mode=FF_SURVIVOR,
                   ff_taps=12, ff_mu=300)),
    ("small", dict(m_log=2, n=3, k=1, z=1, l=2, est=EST_LMS, mu=500, ff_mode=FF_SHARED,
                   ff_taps=6, ff_mu=300)),
    ("small", dict(m_log=2, n=2, k=1, z=1, l=2, est=EST_LMS, mu=500, tim_on=True, tim_g1=300,
                   tim_g2=900, sova_win=8)),
]


@pytest.mark.parametrize("build_name,fields", HIGH_HALF_CONFIGS)
def test_one_antenna_context_ignores_the_high_half(build_name, fields):
    rng = np.random.default_rng(18)
    cfg = ContextConfig(pre_len=4, tail_len=2, tb_depth=16, **fields)
    low = rng.integers(-1200, 1200, (90, 2))
    high = rng.integers(-2048, 2048, (90, 2))
    outputs = []
    for upper in (np.zeros_like(high), high):
        model = FmModel(build_name, ALL_FEATURES)
        model.configure(1, cfg)
        for burst in range(2):
            for i in range(90):
                model.beat(1, sample_word(*low[i], *upper[i]), i == 89)
        outputs.append(model.take_outputs(1))
    assert outputs[0] == outputs[1] and len(outputs[0]) >= 90


# The identity behind the model-free top-level check
SAME_CONFIGS = [
    ("large", dict(m_log=2, n=6, k=2, z=2, l=3, est=EST_LMS, mu=3000)),
    ("large", dict(m_log=3, n=2, k=1, z=2, nu=2, l=0, est=EST_FIXED, sova_win=16)),
    ("large", dict(m_log=2, n=2, k=1, z=1, l=3, est=EST_RLS, mu=20972, forget=0xF000)),
    ("large", dict(m_log=2, n=2, k=1, z=1, l=2, est=EST_LMS, mu=800, ff_mode=FF_SURVIVOR,
                   ff_taps=8, ff_mu=300)),
    ("large", dict(m_log=2, n=3, k=1, z=1, l=2, est=EST_LMS, mu=800, ff_mode=FF_SHARED,
                   ff_taps=6, ff_mu=300)),
    ("large", dict(m_log=2, n=2, k=2, z=2, l=2, est=EST_LMS, mu=800, tim_on=True,
                   init_epoch=1 << 20, init_drift=3000)),
    ("small", dict(m_log=2, n=4, k=2, z=2, l=1, est=EST_LMS, mu=3000, sova_win=8)),
    ("small", dict(m_log=2, n=2, k=1, z=1, l=1, est=EST_LMS, mu=800, ff_mode=FF_SURVIVOR,
                   ff_taps=4, ff_mu=300)),
]


def same_sample_pair(build_name, fields, seed, extra_shift=1):
    """Beats of a one-antenna context and of a two-antenna context fed the same samples on
    both antennas, with bm_shift one higher and the phase and timing gains 0"""
    build = BUILDS[build_name]
    H, F = HALF_TAPS[build_name], HALF_FF[build_name]
    rng = np.random.default_rng(seed)
    start = [(int(a), int(b)) for a, b in rng.integers(-3000, 3000, (H, 2))]
    start[0] = (7000, 300)
    ff_start = [(int(a), int(b)) for a, b in rng.integers(-9000, 9000, (F, 2))]
    one = ContextConfig(pre_len=6, tail_len=2, tb_depth=20, bm_shift=3, init_phase=40000,
                        init_freq=9, **fields)
    one.init_taps = start + [(0, 0)] * (8 - H)
    one.ff_init, one.ff_init_taps = True, ff_start + [(0, 0)] * (16 - F)
    two = ContextConfig(**{**one.__dict__, "two_antennas": True, "bm_shift": one.bm_shift + extra_shift,
                           "init_taps": (start * 2 + [(0, 0)] * 8)[:8],
                           "ff_init_taps": (ff_start * 2 + [(0, 0)] * 16)[:16]})
    samples = [(int(a), int(b)) for a, b in rng.integers(-1500, 1500, (160, 2))]
    out = []
    for cfg, wide in ((one, False), (two, True)):
        batch = [s + s if wide else s for s in samples]
        init = (cfg.init_taps[: build.taps], cfg.init_phase, cfg.init_freq, None,
                cfg.ff_init_taps[: build.ff_taps])
        out.append(run_burst(build, cfg, batch, init)[2])
    return out, build


@pytest.mark.parametrize("build_name,fields", SAME_CONFIGS)
def test_same_samples_on_both_antennas_give_the_one_antenna_results(build_name, fields):
    (one, two), build = same_sample_pair(build_name, fields, 19)
    H, F = HALF_TAPS[build_name], HALF_FF[build_name]
    data_one = [b for b in one if b[1] == 0]
    assert data_one == [b for b in two if b[1] == 0] and data_one
    s_one = [b[0] for b in one if b[1] == 1]
    s_two = [b[0] for b in two if b[1] == 1]
    assert len(s_one) == len(s_two)
    assert s_one[:3] == s_two[:3]
    for i in range(H):
        assert s_two[3 + i] == s_two[3 + H + i] == s_one[3 + i]
    if fields.get("ff_mode", 0):
        T = build.taps
        for i in range(F):
            assert s_two[3 + T + i] == s_two[3 + T + F + i] == s_one[3 + T + i]
    if fields.get("tim_on"):
        assert s_one[-2:] == s_two[-2:]


def test_the_identity_fails_without_the_extra_shift():
    """The same pair with bm_shift left alone gives other metrics, so the check can fail"""
    (one, two), _ = same_sample_pair("large", dict(SAME_CONFIGS[0][1]), 19, extra_shift=0)
    assert [b[0] for b in one if b[1] == 1][0] != [b[0] for b in two if b[1] == 1][0]


def test_est_bit_10_round_trips():
    cfg = ContextConfig(two_antennas=True)
    words = dict(cfg.words())
    assert (words[EST] >> 10) & 1 == 1
    assert ContextConfig.from_words(words).two_antennas
    model = FmModel("small", ALL_FEATURES)
    for offset, value in ContextConfig(m_log=2, n=2, k=1, z=1, l=1).words():
        model.write(0x1000 + offset, value)
    model.write(0x1000 + EST, words[EST])
    assert model.read(0x1000 + EST)[0] == words[EST]
    model.write(0x1000 + CTRL, CTRL_COMMIT)
    assert model.contexts[0].frozen.two_antennas


def test_worked_example_of_the_summed_metric():
    """The two-antenna example of Branch error and metric in the interface specification"""
    from fm_model import INT_ARITH
    a = point(2, 0)
    tail = point(2, 2)
    rows = [((7373, 1229), (2458, -819), (30, 50)), ((-2458, 5734), (1638, 1638), (-63, 6))]
    errors = []
    for f0, f1, y in rows:
        isi = (f1[0] * tail[0] - f1[1] * tail[1], f1[0] * tail[1] + f1[1] * tail[0])
        f0a = (f0[0] * a[0] - f0[1] * a[1], f0[0] * a[1] + f0[1] * a[0])
        errors.append(tuple(int(INT_ARITH.error(np.int64(y[c]), np.int64(isi[c]), np.int64(f0a[c])))
                            for c in range(2)))
    assert errors == [(6, -8), (5, 6)]
    assert int(INT_ARITH.metric_sum([(np.int64(e[0]), np.int64(e[1])) for e in errors], 4)) == 10


@pytest.mark.parametrize("fields", [
    dict(m_log=2, n=2, k=2, z=2, l=2, est=EST_LMS, mu=2000, g1=1500, bm_shift=4),
    dict(m_log=2, n=2, k=1, z=1, l=1, est=EST_LMS, mu=500, ff_mode=FF_SURVIVOR, ff_taps=4,
         ff_mu=300, bm_shift=4),
    dict(m_log=2, n=2, k=2, z=2, l=1, est=EST_LMS, mu=500, tim_on=True, tim_g1=200, tim_g2=500,
         bm_shift=4),
])
def test_batch_decode_of_two_antennas_matches_single_bursts(fields):
    """The statistics decode batches through decode_batch, the cases through BurstRunner"""
    from fm_float import decode_batch
    from fm_model import timing_window
    rng = np.random.default_rng(20)
    cfg = ContextConfig(pre_len=4, tail_len=2, tb_depth=16, two_antennas=True, **fields)
    taps = np.array([(7000, 500), (1500, -800), (0, 0), (0, 0), (-3000, 5000), (900, 900),
                     (0, 0), (0, 0)])
    half = cfg.ff_mode or cfg.tim_on
    length = 2 * 50 if half else 50
    values = rng.integers(-900, 900, (3, 2, length)) + 1j * rng.integers(-900, 900, (3, 2, length))
    options = {}
    if cfg.ff_mode:
        from fm_float import half_regressor
        options = dict(x0=half_regressor(values[:, 0], 0, cfg.ff_taps),
                       ant1_start=half_regressor(values[:, 1], 0, cfg.ff_taps))
    if cfg.tim_on:
        options = dict(timing=(0, 0, *timing_window(values[:, 0].real, values[:, 0].imag, -1)),
                       ant1_start=timing_window(values[:, 1].real, values[:, 1].imag, -1))
    engine = Engine(LARGE, cfg, 3, taps, 0, 0, **options)
    decided = decode_batch(engine, values)
    for b in range(3):
        if half:
            samples = [(int(values[b, 0, m].real), int(values[b, 0, m].imag),
                        int(values[b, 1, m].real), int(values[b, 1, m].imag)) for m in range(length)]
        else:
            samples = []
            for j in range(length):
                samples.append((int(values[b, 0, j].real), int(values[b, 0, j].imag),
                                int(values[b, 1, j].real), int(values[b, 1, j].imag)))
                samples.append((0, 0, 0, 0))
        labels = run_burst(LARGE, cfg, samples, init=([tuple(t) for t in taps], 0, 0))[0]
        assert labels == [int(v) for v in decided[b]]


def test_two_antenna_statistics_agree_and_gain_over_one():
    """A short point of the TCM figure: the two models agree on two antennas, and antenna 0
    alone makes many more errors"""
    import stats
    point = stats.ant2_ser_point(stats.ant2_tcm_setup, 6.0, 40, 300, 77)
    exact, floating, one = (point[name][0] for name in ("exact", "float", "one"))
    assert exact > 0 and abs(exact - floating) <= 0.3 * exact + 10
    assert one > 5 * exact
