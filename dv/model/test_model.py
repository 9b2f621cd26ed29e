"""Self-checks of the reference model, the channels and the generated cases."""

from __future__ import annotations

import math
import sys
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

import channels as ch  # noqa: E402
import gen_cases  # noqa: E402
from fm_float import decode_batch, float_engine, half_regressor  # noqa: E402
from fm_model import (COS, CTX_BASE, CTX_SPAN, CTRL, DELTA_MAX, DROPPED, ERR, EST_FIXED,  # noqa: E402
                      EST_LMS, EST_RLS, FEATURE_SOVA, FF_SHARED, FF_SURVIVOR, LARGE, MET_MOD,
                      REASON_RELEASE, RELEASE_FEATURES, SIN, SLVERR, SMALL, STATUS,
                      STEP_DATA, STEP_TAIL, STEP_TRAIN, TRELLIS, BurstRunner, ContextConfig, Engine,
                      FmModel, build_check, point, rnd, run_burst, sat, signed, sova_reliability)


# Constellation table of the interface specification, section Constellations
def test_constellation_points():
    assert [point(1, l) for l in range(2)] == [(24, 0), (-24, 0)]
    assert [point(2, l) for l in range(4)] == [(17, 17), (-17, 17), (-17, -17), (17, -17)]
    assert [point(3, l) for l in range(8)] == [(24, 0), (17, 17), (0, 24), (-17, 17), (-24, 0),
                                              (-17, -17), (0, -24), (17, -17)]
    # 16-QAM by the formula, a few labels worked by hand
    assert point(4, 0b0000) == (-24, -24)
    assert point(4, 0b0001) == (-24, -8)
    assert point(4, 0b0010) == (-8, -8)
    assert point(4, 0b0101) == (-24, 24)
    assert point(4, 0b1000) == (8, 8)
    assert point(4, 0b1111) == (24, -24)
    assert len({point(4, l) for l in range(16)}) == 16


@pytest.mark.parametrize("m_log", [2, 3, 4])
def test_set_partition_distances_grow(m_log):
    """Every partition level by the low label bits raises the minimum distance"""
    last = 0
    for z in range(m_log):
        worst = math.inf
        for subset in range(1 << z):
            pts = [complex(*point(m_log, l)) for l in range(1 << m_log) if l & ((1 << z) - 1) == subset]
            worst = min(worst, min(abs(a - b) for i, a in enumerate(pts) for b in pts[i + 1:]))
        assert worst > last
        last = worst


def test_trig_table():
    assert COS[0] == 16384 and SIN[0] == 0
    assert SIN[256] == 16384 and COS[512] == -16384 and SIN[768] == -16384
    assert COS[128] == SIN[128] == 11585


def test_rounding_helpers():
    assert rnd(5, 1) == 3 and rnd(-5, 1) == -2 and rnd(-6, 2) == -1
    assert int(sat(np.int64(40000), 16)) == 32767 and int(sat(np.int64(-40000), 16)) == -32768
    assert signed(0xFFF, 12) == -1 and signed(0x7FF, 12) == 2047


# Independent scalar step, written straight from the interface specification
def scalar_step(st, cfg, build, r_in, kind, known, regressors=None):
    """r_in is the sample of the step, or one per source (the filter outputs of mode 1).
    regressors (x_j, x_(j+1)) drive the mode-1 filter update."""
    S, U, P = 1 << cfg.n, 1 << cfg.k, 1 << (cfg.m_log - cfg.z)
    branch = {}
    for s in range(S):
        r = r_in[s] if isinstance(r_in, list) else r_in
        theta = st["theta"][s]
        idx = ((theta + (1 << 13)) >> 14) % 1024
        c, si = int(COS[idx]), int(SIN[idx])
        yr = (r[0] * c + r[1] * si + 2048) >> 12
        yi = (r[1] * c - r[0] * si + 2048) >> 12
        isi = [0, 0]
        for i in range(1, cfg.l + 1):
            ar, ai = point(cfg.m_log, (st["tail"][s] >> (4 * (i - 1))) & 0xF)
            fr, fi = st["taps"][s][i]
            isi[0] += fr * ar - fi * ai
            isi[1] += fr * ai + fi * ar
        for x in range(U):
            sub = x if cfg.nu == 0 else cfg.subset[(s % (1 << cfg.nu)) * U + x]
            cands = []
            for p in range(P):
                label = (sub & ((1 << cfg.z) - 1)) | (p << cfg.z)
                ar, ai = point(cfg.m_log, label)
                fr, fi = st["taps"][s][0]
                er = max(-32768, min(32767, (yr * 2048 - isi[0] - (fr * ar - fi * ai) + 1024) >> 11))
                ei = max(-32768, min(32767, (yi * 2048 - isi[1] - (fr * ai + fi * ar) + 1024) >> 11))
                bm = min(4095, (er * er + ei * ei) >> cfg.bm_shift)
                if kind == STEP_TRAIN:
                    ok = label == known
                elif kind == STEP_TAIL:
                    ok = x == known
                else:
                    ok = True
                cands.append((not ok, bm, p, label, er, ei, ok))
            cands.sort()
            allowed = [cand for cand in cands if cand[6]]
            bm2 = allowed[1][1] if len(allowed) > 1 else 4095
            branch[s, x] = dict(bm=cands[0][1], p=cands[0][2], label=cands[0][3], e=(cands[0][4], cands[0][5]),
                                ok=cands[0][6], bm2=bm2, y=(yr, yi), every=cands)
    new = {key: [None] * S for key in st}
    hist = {}
    for d in range(S):
        x = d % U
        cands = []
        for y in range(U):
            pred = (d >> cfg.k) | (y << (cfg.n - cfg.k))
            b = branch[pred, x]
            valid = st["valid"][pred] and b["ok"]
            cands.append(dict(y=y, pred=pred, c=(st["metric"][pred] + b["bm"]) % MET_MOD, valid=valid, b=b))
        valid = [c for c in cands if c["valid"]]

        def precedes(a, b):
            return (a["c"] - b["c"]) % MET_MOD >= MET_MOD // 2

        order = []
        for cand in valid:
            pos = 0
            while pos < len(order) and not precedes(cand, order[pos]):
                pos += 1
            order.insert(pos, cand)
        win = order[0] if order else cands[0]
        if len(order) > 1:
            ru, delta = order[1], min(4095, (order[1]["c"] - win["c"]) % MET_MOD)
        else:
            ru, delta = (cands[1 if win["y"] == 0 else 0] if U > 1 else cands[0]), 4095
        s, b = win["pred"], win["b"]
        a = point(cfg.m_log, b["label"])
        taps = [list(t) for t in st["taps"][s]]
        adapts = cfg.ff_mode in (1, 2) and cfg.ff_mu > 0
        if cfg.est == EST_LMS:
            for i in range(1 if adapts else 0, cfg.l + 1):
                ai = a if i == 0 else point(cfg.m_log, (st["tail"][s] >> (4 * (i - 1))) & 0xF)
                pr = b["e"][0] * ai[0] + b["e"][1] * ai[1]
                pi = b["e"][1] * ai[0] - b["e"][0] * ai[1]
                taps[i][0] = max(-32768, min(32767, taps[i][0] + ((cfg.mu * pr + 8192) >> 14)))
                taps[i][1] = max(-32768, min(32767, taps[i][1] + ((cfg.mu * pi + 8192) >> 14)))
        elif cfg.est == EST_RLS:
            regressor = [a if i == 0 else point(cfg.m_log, (st["tail"][s] >> (4 * (i - 1))) & 0xF)
                         for i in range(cfg.l + 1)]
            active = [i for i in range(cfg.l + 1)
                      if not (i == 0 and cfg.ff_mode in (1, 2) and cfg.ff_mu > 0)]
            p_new, taps, _ = scalar_rls(st["p"][s], taps, regressor, b["e"], cfg.forget, active)
            new["p"][d] = p_new
        eps = scalar_eps(b["e"], st["theta"][s])
        hist_eps = eps
        if cfg.ff_mode == 1:
            new["b"][d], new["z"][d], _ = scalar_filter_update(
                st["b"][s], eps, regressors[0], regressors[1], cfg.ff_mu, cfg.ff_taps)
        yr, yi = b["y"]
        sr, si = yr - b["e"][0], yi - b["e"][1]
        phi = max(-32768, min(32767, (yi * sr - yr * si + 32) >> 6))
        new["theta"][d] = (st["theta"][s] + st["omega"][s] + ((cfg.g1 * phi + 2) >> 2)) % (1 << 24)
        new["omega"][d] = max(-(1 << 23), min((1 << 23) - 1, st["omega"][s] + ((cfg.g2 * phi + 512) >> 10)))
        new["taps"][d] = [tuple(t) for t in taps]
        new["tail"][d] = ((st["tail"][s] << 4) | b["label"]) & ((1 << (4 * build.tail_labels)) - 1)
        new["metric"][d] = win["c"]
        new["valid"][d] = bool(order)
        every = [dict(y=c["y"], pred=c["pred"], p=cand[2], label=cand[3],
                      c=(st["metric"][c["pred"]] + cand[1]) % MET_MOD,
                      counted=st["valid"][c["pred"]] and cand[6])
                 for c in cands for cand in c["b"]["every"]]
        hist[d] = dict(y=win["y"], label=b["label"], y_ru=ru["y"], delta=delta, delta_p=b["bm2"] - b["bm"],
                       eps=hist_eps, cands=every)
    return new, hist


def scalar_eps(e, theta):
    idx = ((theta + (1 << 13)) >> 14) % 1024
    c, si = int(COS[idx]), int(SIN[idx])
    clamp = lambda v: max(-32768, min(32767, v))  # noqa: E731
    return (clamp((e[0] * c - e[1] * si + 8192) >> 14), clamp((e[1] * c + e[0] * si + 8192) >> 14))


def scalar_filter_update(b, eps, x_now, x_next, alpha, nf):
    """Mode-1 destination: new taps, look-ahead output and whether anything saturated"""
    clamp = lambda v, w: max(-(1 << (w - 1)), min((1 << (w - 1)) - 1, v))  # noqa: E731
    p_re = sum(b[i][0] * x_next[i][0] - b[i][1] * x_next[i][1] for i in range(nf))
    p_im = sum(b[i][0] * x_next[i][1] + b[i][1] * x_next[i][0] for i in range(nf))
    lag_re = sum(x_next[i][0] * x_now[i][0] + x_next[i][1] * x_now[i][1] for i in range(nf))
    lag_im = sum(x_next[i][1] * x_now[i][0] - x_next[i][0] * x_now[i][1] for i in range(nf))
    c_re, c_im = (lag_re + 128) >> 8, (lag_im + 128) >> 8
    taps = [list(t) for t in b]
    hit = False
    for i in range(nf):
        g_re = eps[0] * x_now[i][0] + eps[1] * x_now[i][1]
        g_im = eps[1] * x_now[i][0] - eps[0] * x_now[i][1]
        raw = (b[i][0] - ((alpha * g_re + (1 << 15)) >> 16), b[i][1] - ((alpha * g_im + (1 << 15)) >> 16))
        taps[i] = [clamp(raw[0], 16), clamp(raw[1], 16)]
        hit |= tuple(taps[i]) != raw
    raw_z = ((p_re * 256 - alpha * (eps[0] * c_re - eps[1] * c_im) + (1 << 21)) >> 22,
             (p_im * 256 - alpha * (eps[0] * c_im + eps[1] * c_re) + (1 << 21)) >> 22)
    z = (clamp(raw_z[0], 12), clamp(raw_z[1], 12))
    return [tuple(t) for t in taps], z, (hit, z != raw_z)


def engine_state(engine):
    S, T = engine.S, engine.T
    extra = {}
    if engine.cfg.ff_mode == 1:
        extra["b"] = [[(int(engine.b_re[0, s, i]), int(engine.b_im[0, s, i]))
                       for i in range(engine.build.ff_taps)] for s in range(S)]
        extra["z"] = [(int(engine.z_re[0, s]), int(engine.z_im[0, s])) for s in range(S)]
    if engine.cfg.est == EST_RLS:
        extra["p"] = [{(i, j): (int(engine.p_re[0, s, i, j]), int(engine.p_im[0, s, i, j]))
                       for i in range(4) for j in range(i, 4)} for s in range(S)]
    return dict(**extra,
        theta=[int(v) for v in engine.theta[0]], omega=[int(v) for v in engine.omega[0]],
        taps=[[(int(engine.f_re[0, s, i]), int(engine.f_im[0, s, i])) for i in range(T)] for s in range(S)],
        tail=[int(v) for v in engine.tail[0]], metric=[int(v) for v in engine.metric[0]],
        valid=[bool(v) for v in engine.valid[0]])


SCALAR_CONFIGS = [
    ("large", dict(m_log=2, n=4, k=2, z=2, l=3)),
    ("large", dict(m_log=3, n=2, k=1, z=2, nu=2, l=0)),
    ("large", dict(m_log=2, n=3, k=1, z=1, l=2)),
    ("large", dict(m_log=4, n=4, k=4, z=4, l=1, bm_shift=2)),
    ("small", dict(m_log=3, n=3, k=1, z=1, nu=2, l=1)),
    ("small", dict(m_log=1, n=4, k=1, z=1, l=3, bm_shift=0)),
]


@pytest.mark.parametrize("build_name,fields", SCALAR_CONFIGS)
def test_engine_matches_scalar_reference(build_name, fields):
    """The vectorized engine against a plain loop over survivors and candidates, with
    random survivor states so that every rule is exercised, over TRAIN, DATA and TAIL"""
    build = {"large": LARGE, "small": SMALL}[build_name]
    rng = np.random.default_rng(7)
    cfg = ContextConfig(est=EST_LMS, mu=3000, g1=9000, g2=3000, bm_shift=fields.pop("bm_shift", 3), **fields)
    cfg.subset[:8] = gen_cases.TCM4_SUBSET
    engine = Engine(build, cfg, 1, np.zeros((build.taps, 2), dtype=np.int64), 0, 0)
    S = engine.S
    engine.theta[0] = rng.integers(0, 1 << 24, S)
    engine.omega[0] = rng.integers(-20000, 20000, S)
    engine.f_re[0] = rng.integers(-12000, 12000, (S, build.taps))
    engine.f_im[0] = rng.integers(-12000, 12000, (S, build.taps))
    engine.tail[0] = rng.integers(0, 1 << (4 * build.tail_labels), S) & int(
        sum(((1 << cfg.m_log) - 1) << (4 * i) for i in range(build.tail_labels)))
    engine.metric[0] = (rng.integers(0, 3000, S) + MET_MOD - 1500) % MET_MOD
    engine.valid[0] = rng.random(S) < 0.7
    steps = [(STEP_TRAIN, 3), (STEP_DATA, 0), (STEP_DATA, 0), (STEP_DATA, 0), (STEP_TAIL, 1), (STEP_TAIL, 0)]
    for kind, known in steps:
        r = (int(rng.integers(-700, 700)), int(rng.integers(-700, 700)))
        expected, hist = scalar_step(engine_state(engine), cfg, build, r, kind, known)
        engine.step(r[0], r[1], kind, known)
        assert engine_state(engine) == expected
        for d in range(S):
            got = (int(engine.hist_win[-1][0, d]), int(engine.hist_label[-1][0, d]),
                   int(engine.hist_ru[-1][0, d]), int(engine.hist_delta[-1][0, d]),
                   int(engine.hist_delta_p[-1][0, d]))
            want = (hist[d]["y"], hist[d]["label"], hist[d]["y_ru"], hist[d]["delta"], hist[d]["delta_p"])
            assert got == want, f"destination {d}"
        valid = [d for d in range(S) if expected["valid"][d]]
        ref = expected["metric"][valid[0]] if valid else 0
        best = min(valid, key=lambda d: (((expected["metric"][d] - ref + MET_MOD // 2) % MET_MOD), d)) if valid else 0
        assert int(engine.best_state[-1][0]) == best


# Soft output
def llr_values(beat, m_log):
    return [signed(beat >> (4 + 6 * bit), 6) for bit in range(m_log)]


def test_sova_worked_example():
    """Uncoded QPSK with one near-origin sample (2, 3) at symbol 5: LLRs +17 and +25 there,
    and the runner-up alone would have left bit 1 at 31"""
    cfg = ContextConfig(m_log=2, n=2, k=2, z=2, l=0, est=EST_FIXED, bm_shift=4, llr_shift=3,
                        sova_win=8, tb_depth=8)
    samples = []
    for j in range(20):
        samples += [(2, 3) if j == 5 else (17, 17), (0, 0)]
    labels, _, beats, engine = run_burst("large", cfg, samples)
    data = [beat[0] for beat in beats if beat[1] == 0]
    assert labels == [0] * 20
    assert llr_values(data[5], 2) == [17, 25]
    assert all(llr_values(word, 2) == [31, 31] for j, word in enumerate(data) if j != 5)
    deltas = sorted(int(v) for v in engine.hist_delta[6][0, :1])
    assert deltas == [136]


def test_sova_window_zero_keeps_hard_llrs():
    """W = 0 sends magnitude 31 with the decided sign, and a window that does not move the
    traceback start leaves every decided label as it was"""
    cfg = gen_cases.dfse_qpsk64()
    gen_cases.set_taps(cfg, gen_cases.MULTIPATH5)
    rng = np.random.default_rng(ch.SEED_DATA)
    _, labels = gen_cases.make_labels(cfg, 200, rng)
    samples = ch.burst_samples(2, labels, ch.static_taps(200, gen_cases.MULTIPATH5), 6, rng)
    pairs = [(int(v.real), int(v.imag)) for v in samples]
    hard_labels, _, hard, _ = run_burst("large", cfg, pairs)
    for beat in hard:
        if beat[1] == 0:
            label = beat[0] & 0xF
            assert llr_values(beat[0], 2) == [-31 if (label >> b) & 1 else 31 for b in range(2)]
            assert beat[0] >> 16 == 0
    soft_cfg = cfg.copy()
    soft_cfg.sova_win = 16
    soft_cfg.llr_shift = 3
    soft_labels, _, soft, _ = run_burst("large", soft_cfg, pairs)
    assert soft_labels == hard_labels
    assert [b for b in soft if b[1] == 1] == [b for b in hard if b[1] == 1]
    assert any(abs(v) < 31 for b in soft if b[1] == 0 for v in llr_values(b[0], 2))


def brute_competitors(cfg, hist_d):
    """Per-bit competitors of one destination by sorting every candidate"""
    cands = hist_d["cands"]
    key = (lambda c: c["label"]) if cfg.nu else (lambda c: c["y"] | (c["p"] << cfg.k))
    winner = (hist_d["y"], hist_d["label"] >> cfg.z)
    win = [c for c in cands if (c["y"], c["p"]) == winner][0]
    out = []
    for bit in range(cfg.m_log):
        rivals = [c for c in cands if c["counted"] and (c["y"], c["p"]) != winner
                  and (key(c) ^ key(win)) >> bit & 1]
        if not rivals or not any(c["counted"] for c in cands):
            out.append((31, None, None))
            continue
        best = min(rivals, key=lambda c: (min(4095, (c["c"] - win["c"]) % MET_MOD), c["y"], c["p"]))
        delta = min(4095, (best["c"] - win["c"]) % MET_MOD)
        out.append((min(31, delta >> cfg.llr_shift), best["label"], best["pred"]))
    return out


def brute_reliability(cfg, hists, comps, first, last, start, start_state, window):
    """The update with whole competitor paths, never stopping where they merge"""
    def path(step, state):
        labels = {}
        for i in range(step, first - 1, -1):
            labels[i] = hists[i][state]["label"]
            state = (state >> cfg.k) | (hists[i][state]["y"] << (cfg.n - cfg.k))
        return labels

    surviving, states = path(start, start_state), {}
    state = start_state
    for i in range(start, first - 1, -1):
        states[i] = state
        state = (state >> cfg.k) | (hists[i][state]["y"] << (cfg.n - cfg.k))
    rel = [[31] * cfg.m_log for _ in range(first, last + 1)]
    for j in range(first, start + 1):
        for diff, label, pred in comps[j][states[j]]:
            if label is None:
                continue
            other = {j: label}
            other.update(path(j - 1, pred))
            for i in range(max(first, j - window + 1), min(j, last) + 1):
                for bit in range(cfg.m_log):
                    if (other[i] ^ surviving[i]) >> bit & 1:
                        rel[i - first][bit] = min(rel[i - first][bit], diff)
    return rel


# Uncoded contexts with four parallel symbols, where (y, p) order decides more ties
SOVA_CONFIGS = SCALAR_CONFIGS + [
    ("large", dict(m_log=3, n=2, k=1, z=1, l=1)),
    ("large", dict(m_log=4, n=4, k=2, z=2, l=1, bm_shift=2)),
]


@pytest.mark.parametrize("build_name,fields", SOVA_CONFIGS)
def test_sova_competitors_and_update_brute_force(build_name, fields):
    """Competitors, their differences and the windowed update on random survivor states,
    against an exhaustive sort of every candidate and whole competitor paths"""
    build = {"large": LARGE, "small": SMALL}[build_name]
    rng = np.random.default_rng(11)
    fields = dict(fields)
    cfg = ContextConfig(est=EST_LMS, mu=2000, g1=4000, bm_shift=fields.pop("bm_shift", 3),
                        sova_win=64, **fields)
    cfg.subset[:8] = gen_cases.TCM4_SUBSET
    for trial in range(3):
        cfg.llr_shift = trial
        engine = Engine(build, cfg, 1, np.zeros((build.taps, 2), dtype=np.int64), 0, 0)
        S = engine.S
        engine.f_re[0] = rng.integers(-3000, 9000, (S, build.taps))
        engine.f_im[0] = rng.integers(-3000, 3000, (S, build.taps))
        engine.metric[0] = (rng.integers(0, 400, S) + MET_MOD - 200) % MET_MOD
        engine.valid[0] = rng.random(S) < 0.8
        engine.valid[0, 0] = True
        kinds = [(STEP_TRAIN, 1)] + [(STEP_DATA, 0)] * 12 + [(STEP_TAIL, 0), (STEP_TAIL, 1)]
        hists, comps = [], []
        for kind, known in kinds:
            r = (int(rng.integers(-120, 120)), int(rng.integers(-120, 120)))
            _, hist = scalar_step(engine_state(engine), cfg, build, r, kind, known)
            engine.step(r[0], r[1], kind, known)
            hists.append(hist)
            comps.append([brute_competitors(cfg, hist[d]) for d in range(S)])
            j = len(comps) - 1
            for d in range(S):
                for bit, (diff, label, pred) in enumerate(comps[j][d]):
                    assert int(engine.hist_comp_d[j][0, d, bit]) == diff, (j, d, bit)
                    if label is not None:
                        assert int(engine.hist_comp_label[j][0, d, bit]) == label
                        assert int(engine.hist_comp_pred[j][0, d, bit]) == pred
        start = len(kinds) - 1
        start_state = int(engine.best_state[start][0])
        for window in (1, 2, 5, 64):
            for first, last in ((1, 12), (3, 7)):
                got = sova_reliability(engine, 0, first, last, start, start_state, window)
                want = brute_reliability(cfg, hists, comps, first, last, start, start_state, window)
                assert got.tolist() == want, (window, first, last)


@pytest.mark.parametrize("build_name,fields", SOVA_CONFIGS)
def test_sova_competitor_ties(build_name, fields):
    """Metrics on a coarse grid and samples near the origin tie many candidates, so the
    competitor is often decided by the lower y and then the lower p"""
    build = {"large": LARGE, "small": SMALL}[build_name]
    fields = dict(fields)
    cfg = ContextConfig(est=EST_FIXED, bm_shift=fields.pop("bm_shift", 3), sova_win=8, **fields)
    cfg.subset[:8] = gen_cases.TCM4_SUBSET
    rng = np.random.default_rng(5)
    ties = 0
    for trial in range(20):
        engine = Engine(build, cfg, 1, np.zeros((build.taps, 2), dtype=np.int64), 0, 0)
        engine.f_re[0, :, 0] = 8192
        engine.valid[0] = True
        engine.metric[0] = 64 * rng.integers(0, 3, engine.S)
        r = tuple(int(v) for v in 17 * rng.integers(-1, 2, 2))
        _, hist = scalar_step(engine_state(engine), cfg, build, r, STEP_DATA, 0)
        engine.step(r[0], r[1], STEP_DATA, 0)
        for d in range(engine.S):
            for bit, (diff, label, pred) in enumerate(brute_competitors(cfg, hist[d])):
                got = (int(engine.hist_comp_d[0][0, d, bit]),
                       int(engine.hist_comp_label[0][0, d, bit]),
                       int(engine.hist_comp_pred[0][0, d, bit]))
                assert got[0] == diff, (trial, d, bit)
                if label is not None:
                    assert got[1:] == (label, pred), (trial, d, bit)
                    ties += diff == 0
    assert ties > 0


def test_sova_low_llr_bits_err_more_often():
    """On a noisy ISI channel the bits with small |LLR| are wrong far more often"""
    cfg = ContextConfig(m_log=2, n=4, k=2, z=2, l=2, est=EST_FIXED, bm_shift=4, pre_len=8,
                        tail_len=2, tb_depth=16, sova_win=16, llr_shift=3)
    channel = [0.8 + 0.1j, 0.45 - 0.2j, 0.2j]
    gen_cases.set_taps(cfg, channel)
    rng = np.random.default_rng(ch.SEED_NOISE)
    low, high = [0, 0], [0, 0]
    for _ in range(6):
        _, labels = gen_cases.make_labels(cfg, 300, rng)
        samples = ch.burst_samples(2, labels, ch.static_taps(300, channel), 7, rng)
        _, _, beats, _ = run_burst("large", cfg, [(int(v.real), int(v.imag)) for v in samples])
        sent = gen_cases.data_part(cfg, labels)
        data = [b[0] for b in beats if b[1] == 0]
        for word, label in zip(data, sent):
            for bit, llr in enumerate(llr_values(word, 2)):
                wrong = ((word ^ label) >> bit) & 1
                group = low if abs(llr) <= 8 else high if abs(llr) >= 24 else None
                if group is not None:
                    group[0] += wrong
                    group[1] += 1
    assert low[1] > 50 and high[1] > 500 and high[0] > 0
    assert low[0] / low[1] > 5 * high[0] / high[1]


@pytest.mark.parametrize("setup,es_n0_db", [("llr_qam16_setup", 14.0), ("llr_qpsk_setup", 6.0)])
def test_sova_error_rate_falls_with_llr(setup, es_n0_db):
    """Window 32 on 16-QAM with ISI and on QPSK over five taps: bits with |LLR| below 4 err
    more than four times as often as bits from 4 to 11, and those more than four times as
    often as bits of 12 or more, which still err now and then"""
    import stats
    cfg, channel = getattr(stats, setup)()
    sent, decided, reliability = stats.soft_bursts(cfg, channel, es_n0_db, 12, 300, ch.SEED_NOISE)
    errors, totals = stats.llr_counts(sent, decided, reliability)
    groups = [(int(errors[a:b].sum()), int(totals[a:b].sum())) for a, b in ((0, 4), (4, 12), (12, 32))]
    assert all(count >= 500 for _, count in groups), groups
    low, mid, high = (wrong / count for wrong, count in groups)
    assert groups[2][0] > 0 and low > 4 * mid and mid > 4 * high, groups


def test_sova_batch_decode_matches_the_burst_runner():
    """The batch decode behind the LLR calibration gives the labels and LLRs of the data
    beats, with window 40 over tb_depth 16 so that the window sets the traceback start"""
    import stats
    cfg, channel = stats.llr_qam16_setup(window=40)
    labels, samples, taps = stats.soft_samples(cfg, channel, 14.0, 3, 150, ch.SEED_DATA)
    decided, reliability = stats.soft_decode(cfg, samples, taps)
    for b in range(3):
        pairs = []
        for value in samples[b]:
            pairs += [(int(value.real), int(value.imag)), (0, 0)]
        out, _, beats, _ = run_burst("large", cfg, pairs, init=([tuple(t) for t in taps[b]], 0, 0))
        data = [word for word, tuser, _ in beats if tuser == 0]
        assert out == decided[b].tolist()
        want = [[-r if (label >> bit) & 1 else r for bit, r in enumerate(row)]
                for label, row in zip(out, reliability[b].tolist())]
        assert [llr_values(word, cfg.m_log) for word in data] == want
    assert np.any(reliability < 31) and np.any(decided != labels[:, cfg.pre_len: 150 - cfg.tail_len])


# Noiseless decoding
def noiseless_burst(cfg, n_symbols, channel, seed, build="large", phase=None):
    rng = np.random.default_rng(seed)
    _, labels = gen_cases.make_labels(cfg, n_symbols, rng)
    words = gen_cases.channel_words(cfg.m_log, labels, channel, None, rng, phase=phase)
    samples = [(signed(w, 12), signed(w >> 12, 12)) for w in words]
    out, status, beats, engine = run_burst(build, cfg, samples)
    return out, gen_cases.data_part(cfg, labels), status, engine


@pytest.mark.parametrize("est", [EST_FIXED, EST_LMS])
def test_noiseless_dfse_qpsk64(est):
    cfg = gen_cases.dfse_qpsk64()
    cfg.est = est
    gen_cases.set_taps(cfg, gen_cases.MULTIPATH5)
    out, sent, status, _ = noiseless_burst(cfg, 250, gen_cases.MULTIPATH5, 11)
    assert out == sent and len(out) == 250 - 15
    assert status["lock"]


def test_noiseless_dfse_qam16_small_channel_error_free():
    cfg = ContextConfig(m_log=4, n=4, k=4, z=4, l=2, est=EST_LMS, mu=gen_cases.mu_word(0.005),
                        bm_shift=4, pre_len=16, tail_len=1, tb_depth=16)
    channel = [1.0, 0.3 - 0.1j, 0.1]
    gen_cases.set_taps(cfg, channel)
    out, sent, _, _ = noiseless_burst(cfg, 200, channel, 12)
    assert out == sent


def test_noiseless_tcm_with_phase_offset():
    cfg = ContextConfig(m_log=3, n=2, k=1, z=2, nu=2, l=0, est=EST_FIXED, g1=gen_cases.g1_word(0.2),
                        pre_len=4, tail_len=2, tb_depth=20)
    cfg.subset[:8] = gen_cases.TCM4_SUBSET
    phase = ch.frequency_offset(300, 0.0005, 0.3)
    out, sent, status, _ = noiseless_burst(cfg, 300, [1.0], 13, phase=phase)
    assert out == sent
    # The loop follows the ramp, so the final phase is near the channel's
    final = status["theta"] / (1 << 24) * 2 * np.pi
    assert abs(np.angle(np.exp(1j * (final - phase[-1])))) < 0.1


def test_tcm_code_is_the_four_state_ungerboeck_code():
    """Branches leaving or entering a state share z0, and differ in z1"""
    sub = gen_cases.TCM4_SUBSET
    for s in range(4):
        assert sub[2 * s] & 1 == sub[2 * s + 1] & 1 and sub[2 * s] != sub[2 * s + 1]
    for d in range(4):
        preds = [(d >> 1) | (y << 1) for y in range(2)]
        labels = [sub[2 * p + (d & 1)] for p in preds]
        assert labels[0] & 1 == labels[1] & 1 and labels[0] != labels[1]


def test_tcm_code_is_invariant_to_a_half_turn_only():
    cfg = ContextConfig(m_log=3, n=2, k=1, z=2, nu=2, l=0, est=EST_FIXED)
    cfg.subset[:8] = gen_cases.TCM4_SUBSET
    assert gen_cases.invariant_rotations(cfg) == [0, 4]

    # A half turn flips only the uncoded bit, so the turned labels are a code path
    rng = np.random.default_rng(ch.SEED_DATA)
    x = [int(v) for v in rng.integers(0, 2, 50)]
    p = [int(v) for v in rng.integers(0, 2, 50)]
    labels = gen_cases.encode(cfg, x, p, start_state=2)
    assert gen_cases.encode(cfg, x, [1 - v for v in p], start_state=2) == [(v + 4) % 8 for v in labels]

    # Without the uncoded bit the same code sees every turn of QPSK
    qpsk = ContextConfig(m_log=2, n=2, k=1, z=2, nu=2, l=0, est=EST_FIXED)
    qpsk.subset[:8] = gen_cases.TCM4_SUBSET
    assert gen_cases.invariant_rotations(qpsk) == [0]


@pytest.mark.parametrize("m_log, rotations", [(1, [0, 1]), (2, [0, 1, 2, 3]), (3, list(range(8))),
                                              (4, [0, 4, 8, 12])])
def test_uncoded_constellations_are_invariant_to_their_symmetry(m_log, rotations):
    cfg = ContextConfig(m_log=m_log, n=2, k=m_log, z=m_log, nu=0, l=0, est=EST_FIXED)
    assert gen_cases.invariant_rotations(cfg) == rotations


def test_trained_start_recovers_the_preamble():
    """Trained steps allow only the known symbols, even when the samples say otherwise"""
    cfg = ContextConfig(m_log=2, n=4, k=2, z=2, l=1, est=EST_FIXED, pre_len=10, tail_len=2, tb_depth=16)
    gen_cases.set_taps(cfg, [1.0, 0.3])
    rng = np.random.default_rng(21)
    _, labels = gen_cases.make_labels(cfg, 80, rng)
    wrong = list(labels)
    wrong[:10] = [(l + 1) % 4 for l in labels[:10]]
    words = gen_cases.channel_words(2, wrong, [1.0, 0.3], 25, rng)
    samples = [(signed(w, 12), signed(w >> 12, 12)) for w in words]
    _, _, _, engine = run_burst("large", cfg, samples)
    end = engine.best_state[-1]
    path = engine.traceback(engine.steps - 1, 0, end)[0]
    assert list(path[:10]) == labels[:10]
    assert list(path[-2:]) == [0, 0]


# Ties
def test_tie_rules_on_equal_metrics():
    """Zero input with a one-tap channel: every QPSK candidate has the same metric"""
    cfg = ContextConfig(m_log=2, n=2, k=2, z=2, l=0, est=EST_FIXED, blind=True, bm_shift=2)
    engine = Engine(LARGE, cfg, 1, [(8192, 0)] + [(0, 0)] * 7, 0, 0)
    engine.step(0, 0, STEP_DATA, 0)
    assert np.all(engine.hist_win[0] == 0)
    assert np.all(engine.hist_ru[0] == 1)
    assert np.all(engine.hist_delta[0] == 0)
    assert int(engine.best_state[0][0]) == 0
    assert np.all(engine.metric[0] == 578 * 16 >> 2)


def test_tie_prefers_lower_digit_and_lower_parallel_index():
    cfg = ContextConfig(m_log=3, n=2, k=1, z=2, nu=2, l=0, est=EST_FIXED, blind=True, bm_shift=0)
    cfg.subset[:8] = gen_cases.TCM4_SUBSET
    engine = Engine(LARGE, cfg, 1, [(8192, 0)] + [(0, 0)] * 7, 0, 0)
    # Zero input makes both parallel symbols of every subset tie
    engine.step(0, 0, STEP_DATA, 0)
    labels = engine.hist_label[0][0]
    assert all(int(l) < 4 for l in labels)
    # Metric 100 below on predecessor digit 1 wins despite the higher digit
    engine.metric[0] = [5, 5, 5, 5]
    engine.metric[0, 2] = MET_MOD - 95
    engine.step(0, 0, STEP_DATA, 0)
    assert int(engine.hist_win[1][0, 0]) == 1 and int(engine.hist_delta[1][0, 0]) == 100


def test_best_state_tie_goes_to_lower_state():
    cfg = ContextConfig(m_log=1, n=3, k=1, z=1, l=0, est=EST_FIXED, blind=True, bm_shift=0)
    engine = Engine(LARGE, cfg, 1, [(8192, 0)] + [(0, 0)] * 7, 0, 0)
    # A sample on the imaginary axis is equally far from both BPSK points
    engine.step(0, 100, STEP_DATA, 0)
    assert int(engine.best_state[0][0]) == 0


def test_invalid_destination_keeps_digit_zero():
    """Trained start in state 1: only its successors are valid, every other destination
    has winner 0, no runner-up and the saturated delta"""
    cfg = ContextConfig(m_log=2, n=4, k=2, z=2, l=0, est=EST_FIXED, init_state=1, bm_shift=0)
    engine = Engine(LARGE, cfg, 1, [(8192, 0)] + [(0, 0)] * 7, 0, 0)
    engine.step(0, 0, STEP_DATA, 0)
    for d in range(16):
        assert bool(engine.valid[0, d]) == (d >> 2 == 1)
        if d >> 2 != 1:
            assert int(engine.hist_win[0][0, d]) == 0 and int(engine.hist_delta[0][0, d]) == DELTA_MAX


def test_register_fields_round_trip():
    cfg = ContextConfig(m_log=4, n=8, k=4, z=4, nu=8, l=7, init_state=255, est=3, bm_shift=15,
                        blind=True, from_saved=True, forget=0xFFFF, mu=0xFFFF, ff_mu=0xFFFF,
                        g1=0xFFFF, g2=0xFFFF, ff_mode=3, ff_taps=31, ff_base=63, pre_len=127,
                        tail_len=31, tb_depth=127, sova_win=127, lock_thr=4095, slot_base=511,
                        rls_base=255, init_phase=0xFFFFFF, init_freq=-(1 << 23))
    cfg.init_taps = [(-32768, 32767)] * 8
    cfg.known = [15] * 80
    cfg.subset = [i % 16 for i in range(256)]
    model = FmModel("large")
    for offset, value in cfg.words():
        model.write(ctx_addr(0, offset), value)
    assert ContextConfig.from_words(model.contexts[0].pending) == cfg


# Modulo metrics
def test_modulo_compare_over_a_long_run():
    """256-state BPSK at the largest D with saturating branch metrics: the metrics wrap
    many times and every decision equals the one on unbounded metrics"""
    cfg = ContextConfig(m_log=1, n=8, k=1, z=1, l=7, est=EST_FIXED, bm_shift=0)
    rng = np.random.default_rng(5)
    engine = Engine(LARGE, cfg, 1, [(8192, 0)] + [(1500, 0)] * 7, 0, 0, check_modulo=True)
    for _ in range(1500):
        engine.step(int(rng.integers(-1500, 1500)), int(rng.integers(-1500, 1500)), STEP_DATA, 0)
    assert int(engine.metric_abs[0].max()) > 4 * MET_MOD
    saturated = sum(int((d == DELTA_MAX).sum()) for d in engine.hist_delta)
    assert saturated > 0


# Build check
# Reason 15 for sova_win above 0 when SOVA is not among the features
SOVA_REFUSED = 0 if FEATURE_SOVA in RELEASE_FEATURES else REASON_RELEASE


@pytest.mark.parametrize("build,fields,reasons", [
    (LARGE, dict(m_log=0), 1 << 8),
    (LARGE, dict(m_log=5), 1 << 8),
    (SMALL, dict(m_log=4, z=4, k=2), 1 << 8),
    (LARGE, dict(n=9), 1 << 8),
    (LARGE, dict(k=0, z=0), 1 << 8),
    (LARGE, dict(n=3, k=4, z=4, m_log=4), 1 << 8),
    (LARGE, dict(nu=0, z=1), 1 << 8),
    (LARGE, dict(nu=5, n=4, z=1, k=2), 1 << 8),
    (LARGE, dict(m_log=3, n=4, k=2, z=1, nu=2), 1 << 8),
    (LARGE, dict(l=7), 0),
    (SMALL, dict(l=4), 1 << 9),
    (LARGE, dict(est=3), 1 << 10),
    (LARGE, dict(est=EST_RLS, forget=0xF800), 0),
    (LARGE, dict(est=EST_RLS, n=8, k=2, z=2), 1 << 10),
    (SMALL, dict(est=EST_RLS), 1 << 10),
    (LARGE, dict(ff_mode=3), 1 << 11),
    (LARGE, dict(ff_mode=FF_SURVIVOR, ff_taps=8), 0),
    (LARGE, dict(ff_mode=FF_SURVIVOR, n=6), 1 << 11),
    (SMALL, dict(ff_taps=9), 1 << 11),
    (LARGE, dict(pre_len=65), 1 << 12),
    (LARGE, dict(tail_len=17), 1 << 12),
    (LARGE, dict(tail_len=16), 0),
    (SMALL, dict(tail_len=17), 1 << 12),
    (SMALL, dict(tail_len=16), 0),
    (LARGE, dict(tb_depth=0), 1 << 12),
    (LARGE, dict(tb_depth=65), 1 << 12),
    (LARGE, dict(sova_win=65), (1 << 12) | SOVA_REFUSED),
    (LARGE, dict(sova_win=8), SOVA_REFUSED),
    (LARGE, dict(sova_win=64, tb_depth=64), SOVA_REFUSED),
    (SMALL, dict(sova_win=1), SOVA_REFUSED),
    (SMALL, dict(sova_win=127), (1 << 12) | SOVA_REFUSED),
    (LARGE, dict(m_log=3, n=8, k=2, z=2, nu=7), 1 << 13),
    (SMALL, dict(m_log=3, n=4, k=3, z=3, nu=4), 1 << 13),
    (SMALL, dict(m_log=3, n=4, k=2, z=2, nu=4), 0),
    (LARGE, dict(m_log=3, n=4, k=2, z=2, nu=4), 0),
    (LARGE, dict(m_log=3, n=6, k=2, z=3, nu=6), 0),
    (LARGE, dict(m_log=3, n=4, k=1, z=2, nu=4), 0),
    (LARGE, dict(m_log=4, n=4, k=4, z=4), 0),
    (LARGE, dict(slot_base=509), 1 << 14),
    (LARGE, dict(slot_base=508), 0),
    (SMALL, dict(slot_base=125), 1 << 14),
])
def test_build_check_reasons(build, fields, reasons):
    base = dict(m_log=2, n=4, k=2, z=2, l=2, tb_depth=16)
    base.update(fields)
    assert build_check(ContextConfig(**base), build) == reasons


def test_commit_sets_every_reason_and_keeps_the_active_configuration():
    model = FmModel("small")
    good = ContextConfig(m_log=2, n=4, k=2, z=2, l=1, tb_depth=8)
    model.configure(3, good)
    # The burst starts, and INIT takes the frozen copy, once its first place is queued
    model.beat(3, 0, 0)
    model.beat(3, 0, 0)
    active = model.contexts[3].active
    assert active is not None
    bad = ContextConfig(m_log=3, n=4, k=3, z=3, nu=4, l=1, tb_depth=8, tail_len=17)
    for offset, value in bad.words():
        model.write(ctx_addr(3, offset), value)
    model.write(ctx_addr(3, CTRL), 5)
    assert model.read(ctx_addr(3, STATUS))[0] & 0xFF00 == (1 << 12) | (1 << 13)
    assert model.read(ctx_addr(3, ERR))[0] == 1 and model.read(0x00C)[0] & 1
    assert model.contexts[3].active is active and model.contexts[3].frozen is None


# Ingress queue and room
def test_room_counts_places_and_the_input_register():
    """Room is P + K + 2 <= 32 in places. A sender that registers room gets 62 samples of
    one long burst into an empty queue, and one that ignores room 4 more before
    s_axis_tready holds a beat: the input register, the first sample beside the queue and
    the pair that fills place 32."""
    from fm_model import QUEUE_PLACES, RoomFill, room_fill, room_high
    assert QUEUE_PLACES == 32 and LARGE.queue == SMALL.queue == 2 * QUEUE_PLACES
    assert room_high(30, False) and not room_high(30, True) and not room_high(31, False)
    assert room_fill() == RoomFill(limit=60, stopped=62, beyond=4)


@pytest.mark.parametrize("build", [LARGE, SMALL])
def test_longest_accepted_lookahead_fits_below_the_room_limit(build):
    """A step never waits for more places than a sender that waits for room will fill"""
    from fm_model import lookahead_symbols, room_fill
    modes = [dict(), dict(ff_mode=FF_SURVIVOR, ff_taps=4), dict(ff_mode=FF_SHARED, ff_taps=4),
             dict(tim_on=True)]
    longest = 0
    for tail_len in range(32):
        for mode in modes:
            cfg = ContextConfig(m_log=2, n=4, k=2, z=2, l=2, tb_depth=16, tail_len=tail_len, **mode)
            if build_check(cfg, build) == 0:
                longest = max(longest, lookahead_symbols(cfg) + 1)
    assert longest == 17 and 2 * longest <= room_fill().stopped


def test_held_context_queues_its_burst_until_released():
    cfg = ContextConfig(m_log=2, n=4, k=2, z=2, l=1, est=EST_LMS, mu=gen_cases.mu_word(0.01),
                        pre_len=4, tail_len=2, tb_depth=8)
    gen_cases.set_taps(cfg, [1.0, 0.25])
    rng = np.random.default_rng(61)
    _, labels = gen_cases.make_labels(cfg, 40, rng)
    words = gen_cases.channel_words(2, labels, [1.0, 0.25], 25, rng)
    free = FmModel("small")
    free.configure(2, cfg)
    send(free, 2, words)
    expected = free.take_outputs(2)

    held = FmModel("small")
    held.configure(2, cfg)
    held.hold_steps(2, True)
    send(held, 2, words)
    assert held.take_outputs(2) == [] and held.contexts[2].runner.queued == 80
    held.hold_steps(2, False)
    assert held.take_outputs(2) == expected and held.contexts[2].runner is None

    # A reset while held drops the whole burst, which reports its INIT values
    held.hold_steps(2, True)
    send(held, 2, words[:65], last=False)
    held.write(ctx_addr(2, CTRL), 3)
    send(held, 2, words[65:])
    status = [b[0] for b in held.take_outputs(2)]
    assert status == [1 << 27, 0, 0, 0x2000, 0x800, 0, 0]
    assert held.read(ctx_addr(2, DROPPED))[0] == 80 and held.read(ctx_addr(2, ERR))[0] == 0x50
    assert held.read(0x014)[0] == 0 and held.read(0x00C)[0] == 0x08


# Drops of disable, reset and enable (Ingress flow control, section Drops)
def drop_cfg():
    """Bypass with pre_len = tail_len = 0, as in the example of section Drops"""
    cfg = ContextConfig(m_log=2, n=4, k=2, z=2, l=1, est=EST_LMS, mu=gen_cases.mu_word(0.01),
                        g1=gen_cases.g1_word(0.05), tb_depth=16)
    gen_cases.set_taps(cfg, [1.0, 0.25])
    return cfg


def drop_bursts(cfg, lengths, seed):
    rng = np.random.default_rng(seed)
    out = []
    for n in lengths:
        _, labels = gen_cases.make_labels(cfg, n, rng)
        out.append(gen_cases.channel_words(2, labels, [0.95, 0.25 + 0.05j], 20, rng))
    return out


def alone(cfg, words):
    """Beats of one burst decoded on a fresh context"""
    model = FmModel("small")
    model.configure(0, cfg)
    send(model, 0, words)
    return model.take_outputs(0)


def stopped_current_burst(model, cfg, words):
    """Burst A runs 48 steps while no traceback block starts, then its steps stop, as with
    the output held and every walker buffer full"""
    model.configure(0, cfg)
    model.hold_traceback(0, True)
    send(model, 0, words[:96], last=False)
    assert model.contexts[0].runner.steps == 48
    model.hold_steps(0, True)
    send(model, 0, words[96:])


def counters(model):
    return (model.read(ctx_addr(0, DROPPED))[0], model.read(0x014)[0],
            model.read(ctx_addr(0, ERR))[0], model.read(0x00C)[0])


def test_drops_example_of_the_specification():
    """Disable with A current and B open, the rest of B while disabled, enable, C"""
    cfg = drop_cfg()
    burst_a, burst_b, burst_c = drop_bursts(cfg, (58, 35, 80), 71)
    model = FmModel("small")
    stopped_current_burst(model, cfg, burst_a)
    send(model, 0, burst_b[:40], last=False)
    model.write(ctx_addr(0, CTRL), 0)
    model.hold_steps(0, False)
    assert counters(model) == (60, 0, 0x50, 0x08)
    send(model, 0, burst_b[40:])
    assert counters(model) == (90, 30, 0x50, 0x0A)
    model.write(ctx_addr(0, CTRL), 1)
    send(model, 0, burst_c)
    assert model.take_outputs(0) == []
    model.hold_traceback(0, False)
    beats = model.take_outputs(0)

    # Block 0 of A (symbols 0 to 31) was due at step 47, so it still leaves before A's status
    assert [b[1] for b in beats[:32]] == [0] * 32
    status = beats[32:39]
    assert [b[1] for b in status] == [1] * 7 and status[0][0] >> 24 == 1 << 3
    assert beats[39:] == alone(cfg, burst_c)
    assert counters(model) == (90, 30, 0x50, 0x0A)
    assert model.read(ctx_addr(0, 0x200))[0] == 2


def test_reset_keeps_the_open_burst():
    """A reset with A current and B open aborts A and drops its last 20 samples, and B is
    decoded whole. A reset with no current burst changes nothing."""
    cfg = drop_cfg()
    burst_a, burst_b, burst_c = drop_bursts(cfg, (58, 90, 40), 72)
    model = FmModel("small")
    stopped_current_burst(model, cfg, burst_a)
    send(model, 0, burst_b[:40], last=False)
    model.write(ctx_addr(0, CTRL), 3)
    model.hold_steps(0, False)
    send(model, 0, burst_b[40:])
    assert counters(model) == (20, 0, 0x50, 0x08)
    model.hold_traceback(0, False)
    beats = model.take_outputs(0)

    # Block 0 of A was due at step 47 and leaves ahead of A's status
    assert [b[1] for b in beats[:32]] == [0] * 32
    assert beats[32][0] >> 24 == 1 << 3 and beats[39:] == alone(cfg, burst_b)

    # Burst C waits for the traceback of the burst before it, so it is not current
    model.hold_traceback(0, True)
    send(model, 0, burst_b)
    send(model, 0, burst_c[:50], last=False)
    assert model.contexts[0].runner is None and len(model.contexts[0].queue) == 1
    model.write(ctx_addr(0, CTRL), 3)
    send(model, 0, burst_c[50:])
    model.hold_traceback(0, False)
    assert counters(model) == (20, 0, 0x50, 0x08)
    assert model.take_outputs(0) == alone(cfg, burst_b) + alone(cfg, burst_c)


def test_disable_keeps_complete_bursts_queued_until_enable():
    """A is aborted and the open burst E dropped whole, while D stays queued and runs once
    the context is enabled again"""
    cfg = drop_cfg()
    burst_a, burst_d, burst_e = drop_bursts(cfg, (58, 12, 20), 73)
    model = FmModel("small")
    stopped_current_burst(model, cfg, burst_a)
    send(model, 0, burst_d)
    send(model, 0, burst_e[:10], last=False)
    model.write(ctx_addr(0, CTRL), 0)
    model.hold_steps(0, False)
    send(model, 0, burst_e[10:])
    model.hold_traceback(0, False)
    assert counters(model) == (60, 30, 0x50, 0x0A)
    assert len(model.take_outputs(0)) == 32 + 7 and len(model.contexts[0].queue) == 1

    # A reset while disabled changes nothing
    model.write(ctx_addr(0, CTRL), 2)
    assert counters(model) == (60, 30, 0x50, 0x0A) and len(model.contexts[0].queue) == 1
    model.write(ctx_addr(0, CTRL), 1)
    assert model.take_outputs(0) == alone(cfg, burst_d)


@pytest.mark.parametrize("writes", [(0, 1), (3,)], ids=["disable_enable", "reset"])
def test_waiting_tlast_beat_arrived_before_the_write(writes):
    """B's TLAST beat was handshaked before the CTRL write and waits in the input register
    behind a full queue. It arrived before the write, so B is a complete burst queued behind
    the current burst A, and a disable or reset drops only A's 20 queued samples"""
    cfg = drop_cfg()
    burst_a, burst_b, burst_c = drop_bursts(cfg, (58, 23, 30), 75)
    model = FmModel("small")
    stopped_current_burst(model, cfg, burst_a)
    send(model, 0, burst_b)
    assert model.contexts[0].runner.queued + len(burst_b) == 66
    for value in writes:
        model.write(ctx_addr(0, CTRL), value)
    model.hold_steps(0, False)
    assert counters(model) == (20, 0, 0x50, 0x08)
    send(model, 0, burst_c)
    model.hold_traceback(0, False)
    beats = model.take_outputs(0)
    assert [b[1] for b in beats[:32]] == [0] * 32 and beats[32][0] >> 24 == 1 << 3
    assert beats[39:] == alone(cfg, burst_b) + alone(cfg, burst_c)
    assert counters(model) == (20, 0, 0x50, 0x08)
    assert model.read(ctx_addr(0, 0x200))[0] == 3


def test_waiting_beat_of_the_current_burst_counts_in_dropped_only():
    """66 samples of the current burst A are queued or wait (the last in the input register)
    when a disable comes. All of them arrived while the context accepted samples, so they
    count in DROPPED only, and DROP_COUNT and GLB_ERR bit 1 move only for the beats of A that
    are handshaked after the write"""
    cfg = drop_cfg()
    burst_a, burst_c = drop_bursts(cfg, (100, 30), 76)
    model = FmModel("small")
    model.configure(0, cfg)
    model.hold_traceback(0, True)
    send(model, 0, burst_a[:96], last=False)
    assert model.contexts[0].runner.steps == 48
    model.hold_steps(0, True)
    send(model, 0, burst_a[96:162], last=False)
    model.write(ctx_addr(0, CTRL), 0)
    model.hold_steps(0, False)
    assert counters(model) == (66, 0, 0x50, 0x08)
    send(model, 0, burst_a[162:])
    assert counters(model) == (104, 38, 0x50, 0x0A)
    model.write(ctx_addr(0, CTRL), 1)
    send(model, 0, burst_c)
    model.hold_traceback(0, False)
    beats = model.take_outputs(0)
    assert [b[1] for b in beats[:32]] == [0] * 32 and beats[32][0] >> 24 == 1 << 3
    assert beats[39:] == alone(cfg, burst_c)


def test_counters_of_each_kind_of_drop():
    """Beats for a context that does not accept samples count in DROP_COUNT as well, the
    rest of a burst dropped by an enable only in DROPPED, and the samples that short and odd
    bursts leave unused nowhere"""
    cfg = drop_cfg()
    (words,) = drop_bursts(cfg, (30,), 74)
    model = FmModel("small")

    # Enabled with no configuration: beats are dropped on arrival
    model.write(ctx_addr(0, CTRL), 1)
    send(model, 0, words[:12], last=False)
    assert counters(model) == (12, 12, 0x40, 0x02)

    # The commit that passes is the enable, and the rest of that burst goes to DROPPED only
    for offset, value in cfg.words():
        model.write(ctx_addr(0, offset), value)
    model.write(ctx_addr(0, CTRL), 5)
    send(model, 0, words[12:])
    assert counters(model) == (60, 12, 0x40, 0x02)
    send(model, 0, words)
    assert model.read(ctx_addr(0, 0x200))[0] == 1

    # Short and odd bursts remove samples without counting them
    model.write(ctx_addr(0, 0x008), 0x40)
    model.write(0x00C, 0x02)
    send(model, 0, words[:1])
    send(model, 0, words[:21])
    assert counters(model) == (60, 12, 0x0C, 0x04)

    # An aborted burst with an odd count has no odd flag
    model.hold_steps(0, True)
    send(model, 0, words[:21])
    model.write(ctx_addr(0, CTRL), 3)
    status = [b[0] for b in model.take_outputs(0) if b[1] == 1]
    assert status[-7] >> 24 == 1 << 3
    assert counters(model) == (81, 12, 0x5C, 0x0C)


def test_filter_init_after_an_abort_reads_zeros():
    """An INIT that issues after its burst was aborted reads every sample as 0, so large
    samples that saturate z_0 otherwise leave no saturation"""
    cfg = ContextConfig(m_log=2, n=2, k=2, z=2, l=0, est=EST_FIXED, tb_depth=8,
                        ff_mode=FF_SURVIVOR, ff_taps=4, ff_init=True,
                        ff_init_taps=[(0x7FFF, 0)] * 16)
    words = [gen_cases.sample_word(2047, 2047)] * 8
    for abort in (False, True):
        model = FmModel("small")
        model.configure(0, cfg)
        model.hold_steps(0, True)
        send(model, 0, words, last=False)
        model.write(ctx_addr(0, CTRL), 3 if abort else 1)
        model.hold_steps(0, False)
        if not abort:
            send(model, 0, words[:2])
        assert bool(model.read(ctx_addr(0, 0x20C))[0]) != abort


def test_subset_window_follows_the_build_table():
    stored = {"large": (0x11C, 0x120, 0x17C), "small": (0x11C,)}
    for build, offsets in stored.items():
        model = FmModel(build)
        for offset in (0x11C, 0x120, 0x17C):
            model.write(ctx_addr(2, offset), 0x76543210)
            expected = 0x76543210 if offset in offsets else 0
            assert model.read(ctx_addr(2, offset))[0] == expected


def test_pool_rows_follow_the_geometry():
    from fm_model import pool_rows
    assert len(pool_rows(ContextConfig(m_log=2, n=6, k=2, z=2), LARGE)) == 8
    assert len(pool_rows(ContextConfig(m_log=2, n=4, k=2, z=2), LARGE)) == 4
    assert len(pool_rows(ContextConfig(m_log=3, n=2, k=1, z=2, nu=2), LARGE)) == 1
    assert len(pool_rows(ContextConfig(m_log=4, n=8, k=4, z=4), LARGE)) == 128
    assert len(pool_rows(ContextConfig(m_log=2, n=4, k=2, z=2), SMALL)) == 16


# Registers and the configuration life cycle
def ctx_addr(ctx, offset):
    return CTX_BASE + ctx * CTX_SPAN + offset


def test_registers_life_cycle():
    model = FmModel("small")
    cfg = ContextConfig(m_log=2, n=4, k=2, z=2, l=1, pre_len=2, tail_len=2, tb_depth=8)
    for offset, value in cfg.words():
        assert model.write(ctx_addr(2, offset), value) == 0
    assert model.write(ctx_addr(2, CTRL), 4) == 0
    assert model.read(ctx_addr(2, STATUS))[0] & 0xFF0F == 1
    # Frozen: pending writes refused and unchanged
    before = model.read(ctx_addr(2, TRELLIS))[0]
    assert model.write(ctx_addr(2, TRELLIS), 0x12345678) == SLVERR
    assert model.read(ctx_addr(2, TRELLIS))[0] == before
    assert model.read(ctx_addr(2, ERR))[0] == 2 and model.read(0x00C)[0] == 1 << 5
    # Taken at the first INIT, which needs a whole place of the burst
    assert model.write(ctx_addr(2, CTRL), 1) == 0
    model.beat(2, 0, 0)
    assert model.read(ctx_addr(2, STATUS))[0] & 0xFF07 == 0b001
    model.beat(2, 0, 0)
    assert model.read(ctx_addr(2, STATUS))[0] & 0xFF07 == 0b110
    assert model.write(ctx_addr(2, TRELLIS), before) == 0
    # Contexts beyond the build
    assert model.read(ctx_addr(8, 0))[1] == SLVERR and model.write(ctx_addr(8, 0), 1) == SLVERR
    assert model.read(0x0FF0) == (0, 0)


def test_pool_overlap_refused_at_commit_and_enable():
    model = FmModel("large")
    first = ContextConfig(m_log=2, n=6, k=2, z=2, l=1, tb_depth=8, slot_base=0)
    model.configure(0, first)
    second = ContextConfig(m_log=2, n=4, k=2, z=2, l=1, tb_depth=8, slot_base=6)
    model.configure(1, second, enable=False)
    assert model.read(ctx_addr(1, STATUS))[0] == 1 << 14 and model.read(ctx_addr(1, ERR))[0] == 1
    # Context 0 takes its configuration, then is disabled and owns no rows
    for i in range(6):
        model.beat(0, 0, int(i == 5))
    model.write(ctx_addr(0, CTRL), 0)
    model.configure(1, second, enable=True)
    assert model.contexts[1].enabled and model.contexts[1].frozen is not None
    # Enabling context 0 again meets context 1's rows
    model.write(ctx_addr(0, ERR), 0xFF)
    model.write(ctx_addr(0, CTRL), 1)
    assert not model.contexts[0].enabled
    assert model.read(ctx_addr(0, STATUS))[0] & 0xFF00 == 1 << 14
    assert model.read(ctx_addr(0, ERR))[0] == 1


def test_disable_mid_burst_drops_to_tlast_and_keeps_the_next_burst():
    model = FmModel("large")
    cfg = ContextConfig(m_log=2, n=4, k=2, z=2, l=1, est=EST_FIXED, pre_len=2, tail_len=3, tb_depth=4)
    model.configure(5, cfg)
    for _ in range(40):
        model.beat(5, 0x011011, 0)
    # 20 symbols queued, 17 issued, so tail_len symbols stay queued
    model.write(ctx_addr(5, CTRL), 0)
    model.write(ctx_addr(5, CTRL), 1)
    beats = model.take_outputs(5)
    status = [b for b in beats if b[1] == 1]
    assert len(status) == 11 and status[0][0] >> 27 & 1 and status[-1][2] == 1
    for _ in range(9):
        model.beat(5, 0x011011, 0)
    model.beat(5, 0x011011, 1)
    assert model.read(ctx_addr(5, DROPPED))[0] == 6 + 10
    for i in range(20):
        model.beat(5, 0x011011, int(i == 19))
    beats = model.take_outputs(5)
    assert sum(1 for b in beats if b[1] == 0) == 10 - 2 - 3
    assert model.read(ctx_addr(5, ERR))[0] & 0x50 == 0x50


def lms_cfg(**fields):
    base = dict(m_log=2, n=4, k=2, z=2, l=2, est=EST_LMS, mu=gen_cases.mu_word(0.02),
                g1=gen_cases.g1_word(0.1), g2=gen_cases.g2_word(0.002), pre_len=6, tail_len=3,
                tb_depth=8, lock_thr=4095)
    base.update(fields)
    cfg = ContextConfig(**base)
    gen_cases.set_taps(cfg, [1.0, 0.3, 0.1])
    return cfg


def burst_words(cfg, n_symbols, seed):
    rng = np.random.default_rng(seed)
    _, labels = gen_cases.make_labels(cfg, n_symbols, rng)
    channel = [0.9 + 0.2j, 0.35 - 0.1j, 0.1j]
    return gen_cases.channel_words(2, labels, channel, 18, rng,
                                   phase=ch.frequency_offset(n_symbols, 0.002, 0.3))


def saved_registers(model, ctx):
    return [model.read(ctx_addr(ctx, offset))[0] for offset in [0x280, 0x284] +
            [0x288 + 4 * i for i in range(8)]]


def status_of(model, beats):
    words = [b[0] for b in beats if b[1] == 1]
    assert len(words) == 3 + model.build.taps
    return words


def test_aborted_burst_reports_lock_0_and_keeps_the_saved_state():
    """A disable and then a CTRL.reset in mid-burst: the status gives the best survivor
    after the last step that ran with lock 0, and the saved state of the first burst stays"""
    model = FmModel("large")
    cfg = lms_cfg()
    model.configure(9, cfg)
    for i, word in enumerate(burst_words(cfg, 60, 1)):
        model.beat(9, word, int(i == 119))
    first = status_of(model, model.take_outputs(9))
    assert first[0] >> 24 & 1
    saved = saved_registers(model, 9)
    assert saved[0] == first[1] and saved[1] == first[2] & 0xFFFFFF and saved[2:] == first[3:]

    for abort in (0, 3):
        for word in burst_words(cfg, 60, 2)[:80]:
            model.beat(9, word, 0)
        engine = model.contexts[9].runner.engine
        assert engine.steps == 40 - cfg.tail_len
        best = int(engine.best_state[-1][0])
        taps, theta, omega, metric = engine.survivor(0, best)
        if abort == 3:
            # A frozen configuration survives the reset as well
            model.write(ctx_addr(9, CTRL), 5)
        model.write(ctx_addr(9, CTRL), abort)
        status = status_of(model, model.take_outputs(9))
        assert status[0] == metric | 1 << 27
        assert status[1] == theta and status[2] == omega & 0xFFFFFFFF
        assert status[3:6] == [(re & 0xFFFF) | (im & 0xFFFF) << 16 for re, im in taps[:3]]
        assert status[1:] != first[1:]
        assert saved_registers(model, 9) == saved
        assert model.read(ctx_addr(9, 0x214))[0] == 1 << 3
        assert model.read(ctx_addr(9, ERR))[0] & 0x10
        assert model.contexts[9].enabled == bool(abort & 1)
        if abort == 0:
            model.write(ctx_addr(9, CTRL), 1)
        # The rest of the burst is dropped up to TLAST
        model.beat(9, 0, 1)
        assert model.contexts[9].runner is None and not model.take_outputs(9)
        assert saved_registers(model, 9) == saved
    assert model.contexts[9].frozen is not None and model.contexts[9].active is not None


@pytest.mark.parametrize("from_saved", [False, True])
def test_short_burst_after_train_steps_reports_the_init_values(from_saved):
    """TRAIN steps run before TLAST shows the burst is short: the status carries metric 0,
    the values INIT wrote and lock 0, and the saved state stays"""
    model = FmModel("small")
    cfg = lms_cfg(from_saved=from_saved, init_phase=0x345678, init_freq=-77)
    model.configure(2, cfg)
    for i, word in enumerate(burst_words(cfg, 60, 3)):
        model.beat(2, word, int(i == 119))
    first = status_of(model, model.take_outputs(2))
    saved = saved_registers(model, 2)
    init = first[1:]
    if not from_saved:
        init = [0x345678, -77 & 0xFFFFFFFF]
        init += [(re & 0xFFFF) | (im & 0xFFFF) << 16 for re, im in cfg.init_taps[:4]]
        assert init != first[1:]

    words = burst_words(cfg, 9, 4)
    for word in words[:-1]:
        model.beat(2, word, 0)
    engine = model.contexts[2].runner.engine
    assert engine.steps == 8 - cfg.tail_len
    best = int(engine.best_state[-1][0])
    assert engine.survivor(0, best)[1:3] != (init[0], signed(init[1], 32))
    model.beat(2, words[-1], 1)
    beats = model.take_outputs(2)
    assert all(b[1] == 1 for b in beats)
    status = status_of(model, beats)
    assert status[0] == 1 << 25
    assert status[1:] == init
    assert saved_registers(model, 2) == saved
    assert model.read(ctx_addr(2, 0x210))[0] == 0 and model.read(ctx_addr(2, 0x214))[0] == 1 << 1


# Status beats
def test_status_beats_of_a_constructed_burst():
    cfg = ContextConfig(m_log=2, n=2, k=2, z=2, l=1, est=EST_FIXED, pre_len=2, tail_len=2, tb_depth=4,
                        lock_thr=0, init_phase=0x123456, init_freq=-5, g1=0, g2=0)
    cfg.init_taps = [(8192, 0), (-100, 4000)] + [(0, 0)] * 6
    cfg.known[:2] = [1, 2]
    cfg.known[64:66] = [0, 0]
    labels = [1, 2, 3, 0, 1, 0, 0]
    channel = [1.0, complex(-100, 4000) / 8192]
    runner = BurstRunner(LARGE, cfg, cfg.init_taps, cfg.init_phase, cfg.init_freq)
    # Noiseless samples in the rotated frame of the loop: theta advances by omega every step
    rng = np.random.default_rng(0)
    words = []
    clean = ch.channel_output(2, labels, ch.static_taps(len(labels), channel))
    for j, v in enumerate(clean):
        theta = (0x123456 - 5 * j) / (1 << 24) * 2 * np.pi
        words += [ch.quantize(np.array([v * np.exp(1j * theta)]))[0], 0]
    for i, v in enumerate(words):
        runner.add((int(np.real(v)), int(np.imag(v))), i == len(words) - 1)
    data = [b for b in runner.beats if b[1] == 0]
    status = [b for b in runner.beats if b[1] == 1]
    assert [b[0] & 0xF for b in data] == [3, 0, 1]
    assert data[0][0] == 3 | (0x21 << 4) | (0x21 << 10)
    assert data[1][0] == 0 | (0x1F << 4) | (0x1F << 10)
    assert len(status) == 3 + 8 and [b[2] for b in status] == [0] * 10 + [1]
    word0 = status[0][0]
    assert word0 & 0x3FFFF == runner.status["metric"] and word0 >> 24 & 1 == 1
    assert word0 >> 25 == 0
    assert status[1][0] == (0x123456 - 5 * 7) & 0xFFFFFF
    assert status[2][0] == 0xFFFFFFFB
    assert status[3][0] == 8192 and status[4][0] == (-100 & 0xFFFF) | 4000 << 16
    assert all(b[0] == 0 for b in status[5:])


def test_short_and_odd_bursts():
    cfg = ContextConfig(m_log=2, n=2, k=2, z=2, l=1, pre_len=4, tail_len=4, tb_depth=4,
                        init_phase=77, init_freq=3)
    runner = BurstRunner(SMALL, cfg, cfg.init_taps[:4], 77, 3)
    for i in range(7):
        runner.add((100, 0), i == 6)
    status = [b for b in runner.beats if b[1] == 1]
    assert len(runner.beats) == len(status) == 7
    assert status[0][0] == (1 << 25) | (1 << 26)
    assert status[1][0] == 77 and status[2][0] == 3 and status[3][0] == 8192
    cfg = ContextConfig(m_log=2, n=2, k=2, z=2, l=0, pre_len=1, tail_len=1, tb_depth=4)
    runner = BurstRunner(SMALL, cfg, cfg.init_taps[:4], 0, 0)
    for i in range(9):
        runner.add((17 * 4, 17 * 4), i == 8)
    assert sum(1 for b in runner.beats if b[1] == 0) == 2
    assert [b for b in runner.beats if b[1] == 1][0][0] >> 26 & 1


@pytest.mark.parametrize("odd", [False, True])
def test_last_blocks_when_every_step_ran_before_tlast(odd):
    """In bypass with tail_len 0 every step of an odd burst issues before its TLAST sample,
    and the blocks whose traceback start is N - 1 fall due only when N is known"""
    cfg = ContextConfig(m_log=2, n=4, k=2, z=2, l=1, blind=True, pre_len=0, tail_len=0,
                        tb_depth=27)
    rng = np.random.default_rng(31)
    n_symbols = 66
    runner = BurstRunner(LARGE, cfg, cfg.init_taps, 0, 0)
    count = 2 * n_symbols + int(odd)
    for i in range(count):
        runner.add((int(rng.integers(-40, 40)), int(rng.integers(-40, 40))), i == count - 1)
    kinds = [b[1] for b in runner.beats]
    assert runner.done and kinds.count(0) == n_symbols
    assert kinds == [0] * n_symbols + [1] * (len(kinds) - n_symbols)
    assert runner.beats[n_symbols][0] >> 26 & 1 == int(odd)



# Aborts after the last symbol step (Errors: every block due when the abort took effect)
def due_cfg(**fields):
    """4-state QPSK DFSE with L = 1, LMS, bypass, pre_len = tail_len = 0 and tb_depth 8"""
    base = dict(m_log=2, n=2, k=2, z=2, l=1, est=EST_LMS, mu=gen_cases.mu_word(0.01),
                g1=gen_cases.g1_word(0.05), pre_len=0, tail_len=0, tb_depth=8)
    base.update(fields)
    cfg = ContextConfig(**base)
    gen_cases.set_taps(cfg, [1.0, 0.3])
    return cfg


def due_words(cfg, n_symbols, seed, odd=False):
    rng = np.random.default_rng(seed)
    _, labels = gen_cases.make_labels(cfg, n_symbols, rng)
    words = gen_cases.channel_words(2, labels, [1.0, 0.3], 22, rng)
    return words + words[-1:] if odd else words


def aborted_after_last_step(cfg, words, ctrl, build="large"):
    """Every symbol step issues while the FINAL step is held, then CTRL is written"""
    model = FmModel(build)
    model.configure(3, cfg)
    model.hold_final(3, True)
    send(model, 3, words)
    runner = model.contexts[3].runner
    assert runner is not None and runner.steps == len(words) // 2 and runner.status is None
    model.write(ctx_addr(3, CTRL), ctrl)
    assert model.contexts[3].runner is None
    model.hold_final(3, False)
    return model, model.take_outputs(3)


@pytest.mark.parametrize("ctrl", [3, 0], ids=["reset", "disable"])
@pytest.mark.parametrize("fields, n_symbols, blocks", [
    (dict(), 40, 2),                                  # both blocks start at e = N - 1 = 39
    (dict(tail_len=8, tb_depth=2), 40, 1),            # e = 33, six TAIL steps after it
    (dict(tb_depth=20), 80, 3),                       # e = 51, then 79 clamped twice
    (dict(tb_depth=8, sova_win=40), 80, 3),           # d = 39 from the SOVA window
], ids=["two_end_blocks", "tail_longer_than_depth", "clamped_block", "sova_window"])
def test_abort_before_final_sends_every_due_block(ctrl, fields, n_symbols, blocks):
    """Every block is due once step N - 1 has issued with TLAST queued, so the abort sends
    the data beats of a run that was not aborted and its status with the aborted flag"""
    cfg = due_cfg(**fields)
    words = due_words(cfg, n_symbols, 83 + n_symbols + cfg.tail_len)
    free = alone_large(cfg, words)
    model, beats = aborted_after_last_step(cfg, words, ctrl)
    data = n_symbols - cfg.tail_len
    assert data <= 32 * blocks and data > 32 * (blocks - 1)
    assert [b[1] for b in beats[:data]] == [0] * data and beats[:data] == free[:data]
    status = beats[data:]
    assert len(status) == len(free) - data and status[0][0] == free[data][0] & ~(1 << 24) | 1 << 27
    assert status[1:] == free[data + 1:]
    assert model.read(ctx_addr(3, 0x204))[0] == data and model.read(ctx_addr(3, 0x200))[0] == 1
    assert model.read(ctx_addr(3, ERR))[0] == 0x10 and model.read(ctx_addr(3, DROPPED))[0] == 0
    assert model.contexts[3].saved is None and model.contexts[3].enabled == bool(ctrl & 1)


def alone_large(cfg, words):
    model = FmModel("large")
    model.configure(3, cfg)
    send(model, 3, words)
    return model.take_outputs(3)


def test_abort_before_final_drops_the_odd_sample_without_the_odd_flag():
    cfg = due_cfg()
    words = due_words(cfg, 40, 97, odd=True)
    model, beats = aborted_after_last_step(cfg, words, 3)
    assert [b[1] for b in beats[:40]] == [0] * 40
    assert beats[40][0] >> 26 & 3 == 0b10
    assert model.read(ctx_addr(3, DROPPED))[0] == 1 and model.read(ctx_addr(3, ERR))[0] == 0x50


def test_final_hold_released_without_abort_changes_nothing():
    cfg = due_cfg(tb_depth=20)
    words = due_words(cfg, 80, 101)
    model = FmModel("large")
    model.configure(3, cfg)
    model.hold_final(3, True)
    send(model, 3, words)
    early = model.take_outputs(3)
    assert [b[1] for b in early] == [0] * 80
    model.hold_final(3, False)
    assert early + model.take_outputs(3) == alone_large(cfg, words)


def test_all_invalid_after_a_train_step_with_no_allowed_candidate():
    """4-state TCM 8-PSK, every SUBSET entry 0 and KNOWN entry 1 = 1: no subset holds a
    symbol whose low Z bits are 01, so the second TRAIN step has no valid candidate. The
    winner is then y = 0 at every destination and the best state is 0 from there on."""
    cfg = gen_cases.tcm4_cfg(pre_len=3, tail_len=0, tb_depth=8)
    cfg.subset[:8] = [0] * 8
    cfg.known[:3] = [0, 1, 0]
    rng = np.random.default_rng(5)
    samples = [(int(rng.integers(-30, 30)), int(rng.integers(-30, 30))) for _ in range(80)]
    engine = Engine(LARGE, cfg, 1, cfg.init_taps, 0, 0)
    engine.step(*samples[0], STEP_TRAIN, 0)
    # Both branches of state 0 carry subset 0, which holds the known label 0
    assert [bool(v) for v in engine.valid[0]] == [True, True, False, False]
    for j in range(1, 40):
        kind = STEP_TRAIN if j < 3 else STEP_DATA
        engine.step(*samples[2 * j], kind, cfg.known[j] if j < 3 else 0)
        assert not engine.valid[0].any()
        assert int(engine.best_state[j][0]) == 0
        assert [int(engine.hist_win[j][0, d]) for d in range(4)] == [0] * 4

    # The whole burst still sends its 37 data beats and a status record that is not short
    _, status, beats, _ = run_burst("large", cfg, samples)
    assert sum(1 for b in beats if b[1] == 0) == 37 and not status["short"]

# Traceback blocks
def test_traceback_block_rule():
    """Blocks of 32 DATA symbols leave when step min(j_last + tb_depth, N - 1) is done,
    traced from the best state after that step"""
    cfg = ContextConfig(m_log=1, n=3, k=1, z=1, l=2, est=EST_FIXED, blind=True, pre_len=5,
                        tail_len=0, tb_depth=1, bm_shift=0)
    cfg.init_taps = [(8192, 0), (7000, 0), (6000, 0)] + [(0, 0)] * 5
    rng = np.random.default_rng(2)
    n_symbols = 5 + 32 + 32 + 10
    runner = BurstRunner(LARGE, cfg, cfg.init_taps, 0, 0)
    counts = []
    for j in range(n_symbols):
        runner.add((int(rng.integers(-60, 60)), 0), False)
        runner.add((0, 0), j == n_symbols - 1)
        counts.append(sum(1 for b in runner.beats if b[1] == 0))
    # First block (symbols 5 .. 36) leaves after step 37, the second after 69
    assert counts[36] == 0 and counts[37] == 32
    assert counts[68] == 32 and counts[69] == 64
    assert counts[-1] == 74
    engine = runner.engine
    data = [b[0] & 1 for b in runner.beats if b[1] == 0]

    def walk(start, first, last):
        state = int(engine.best_state[start][0])
        out = {}
        for j in range(start, first - 1, -1):
            out[j] = int(engine.hist_label[j][0, state])
            state = (state >> 1) | (int(engine.hist_win[j][0, state]) << 2)
        return [out[j] for j in range(first, last + 1)]

    assert data[:32] == walk(37, 5, 36)
    assert data[32:64] == walk(69, 37, 68)
    assert data[64:] == walk(78, 69, 78)
    # The start step matters on this trellis: tracing from the end decides otherwise
    assert walk(78, 5, 36) != walk(37, 5, 36)


# Bit-exact against floating point
def test_bit_exact_agrees_with_float_at_high_snr():
    cfg = ContextConfig(m_log=2, n=4, k=2, z=2, l=2, est=EST_LMS, mu=gen_cases.mu_word(0.01),
                        g1=gen_cases.g1_word(0.05), pre_len=10, tail_len=2, tb_depth=24)
    channel = [0.9 + 0.1j, 0.35 - 0.2j, 0.1j]
    gen_cases.set_taps(cfg, [1.0, 0.3, 0.0])
    rng = np.random.default_rng(17)
    batch, n_symbols = 16, 200
    samples = np.zeros((batch, n_symbols), dtype=complex)
    sent = []
    for b in range(batch):
        _, labels = gen_cases.make_labels(cfg, n_symbols, rng)
        sent.append(gen_cases.data_part(cfg, labels))
        s = ch.burst_samples(2, labels, ch.static_taps(n_symbols, channel), 22, rng,
                             phase=ch.frequency_offset(n_symbols, 0.0003, 0.1))
        samples[b] = s[0::2]
    taps = np.array(cfg.init_taps[:8])
    exact = Engine(LARGE, cfg, batch, taps, 0, 0)
    floating = float_engine("large", cfg, batch, taps, 0, 0)
    out_exact = decode_batch(exact, samples)
    out_float = decode_batch(floating, samples)
    assert np.mean(out_exact == out_float) > 0.995
    assert np.mean(out_exact == np.array(sent)) > 0.995
    rel = np.abs(exact.best_metric[-1] - floating.best_metric[-1]) / np.maximum(floating.best_metric[-1], 1)
    assert np.median(rel) < 0.05


# Channels
def test_rayleigh_taps_statistics():
    rng = np.random.default_rng(ch.SEED_CHANNEL_A)
    taps = ch.rayleigh_taps(200000, ch.CHANNEL_A_STDS, ch.DOPPLER_250, rng)
    std = np.sqrt(np.mean(np.abs(taps) ** 2, axis=0))
    assert np.allclose(std, ch.CHANNEL_A_STDS, rtol=0.1)
    # Slow fading: neighbouring symbols nearly equal, distant ones uncorrelated
    c1 = np.abs(np.mean(taps[1:, 1] * np.conj(taps[:-1, 1]))) / std[1] ** 2
    c500 = np.abs(np.mean(taps[500:, 1] * np.conj(taps[:-500, 1]))) / std[1] ** 2
    assert c1 > 0.99 and c500 < 0.2


def test_wiener_phase_increment_variance():
    rng = np.random.default_rng(ch.SEED_WIENER_PHASE)
    phase = ch.wiener_phase(100000, rng)
    assert abs(np.var(np.diff(phase)) / ch.WIENER_VARIANCE - 1) < 0.03


def test_noise_level_and_quantization():
    rng = np.random.default_rng(ch.SEED_NOISE)
    std = ch.noise_std(2, 10)
    noise = ch.add_noise(np.zeros(100000, dtype=complex), std, rng)
    assert abs(np.mean(np.abs(noise) ** 2) / (578 / 10) - 1) < 0.03
    q = ch.quantize(np.array([3000 + 0.5j, -3000 - 2.5j, 1.49 - 1.5j]))
    assert list(q) == [2047 + 1j, -2048 - 2j, 1 - 1j]


# Generated cases
def _generate(name):
    return name, gen_cases.generate([name])[name]


def test_committed_cases_are_reproduced():
    names = sorted(gen_cases.CASES)
    committed = sorted(p.stem for p in gen_cases.CASE_DIR.glob("*.vec"))
    assert committed == names
    with ProcessPoolExecutor() as pool:
        for name, text in pool.map(_generate, names):
            assert (gen_cases.CASE_DIR / f"{name}.vec").read_text() == text, name


def test_case_files_follow_the_format():
    for path in gen_cases.CASE_DIR.glob("*.vec"):
        lines = path.read_text().splitlines()
        assert lines[0].startswith("# Generated by dv/model/gen_cases.py")
        commands = [l for l in lines if l and not l.startswith("#")]
        assert commands[0] in ("build large", "build small")
        words_per_line = dict(W=3, WE=4, R=4, RR=4, RE=3, S=4, O=5, SYNC=1, IDLE=2, RESET=2, QUICK=1,
                              HOLD=1, RELEASE=1, WAIT_OUTPUT=1, IGNORE_ROOM=3)
        if path.stem in gen_cases.ROOM_CASES:
            # The room testbench has FILL and OVERFILL, and no IGNORE_ROOM
            words_per_line.update(FILL=4, OVERFILL=3)
            del words_per_line["IGNORE_ROOM"]
        if path.stem.startswith("ant2_same_samples_"):
            words_per_line.update(CMP=3)
            del words_per_line["O"]
            assert commands[-1].startswith("CMP "), path.stem
        sample_digits = 12 if path.stem.startswith(("ant2_", "stats_ant2_")) else 6
        for line in commands[1:]:
            word = line.split()
            assert word[0] in words_per_line, line
            arity = words_per_line[word[0]]
            assert len(word) == arity, line
            if word[0] == "S":
                assert len(word[2]) == sample_digits, line


def test_room_cases_run_on_the_room_testbench():
    """FILL and OVERFILL are commands of fm_room_tb only, and every room case has a test"""
    tops = {}
    for line in (Path(__file__).resolve().parents[1] / "tests.list").read_text().splitlines():
        word = line.split()
        if len(word) >= 5 and word[0].startswith("top_"):
            for arg in word[4:]:
                if arg.startswith("+case="):
                    tops.setdefault(Path(arg[6:]).stem, set()).add(word[2])
    for name in gen_cases.ROOM_CASES:
        assert tops.get(name) == {"fm_room_tb"}, name
    assert {name for name, top in tops.items() if "fm_room_tb" in top} == gen_cases.ROOM_CASES


# RLS, written from the interface specification with Python integers
def scalar_recip(d):
    t = d.bit_length() - 1
    x = d >> (t - 23)
    i = (x >> 17) - 64
    y = ((2 * (1 << 23) + 129 + 2 * i) // (2 * (129 + 2 * i))) << 8
    for _ in range(2):
        h = (x * y + (1 << 22)) >> 23
        y = (y * ((1 << 25) - h) + (1 << 23)) >> 24
    return y, t


def scalar_rls(p, taps, regressor, e, forget, active):
    """p maps (i, j), i <= j, to (re, im). Returns the new p, taps and the saturation flag."""
    def entry(i, j):
        re, im = p[(i, j)] if i <= j else p[(j, i)]
        return (re, im) if i <= j else (re, -im)

    def rnd_int(x, shift):
        return (x + (1 << (shift - 1))) >> shift

    u = {}
    for i in active:
        re = im = 0
        for j in active:
            pr, pi = entry(i, j)
            ar, ai = regressor[j]
            re += pr * ar - pi * ai
            im += pr * ai + pi * ar
        u[i] = (re, im)
    s = sum(regressor[i][0] * u[i][0] + regressor[i][1] * u[i][1] for i in active)
    y, t = scalar_recip(forget * (1 << 20) + max(s, 0))
    v, _ = scalar_recip(forget * (1 << 20))
    uh = {i: (rnd_int(u[i][0], 8), rnd_int(u[i][1], 8)) for i in active}
    k = {i: (rnd_int(uh[i][0] * y, t - 12), rnd_int(uh[i][1] * y, t - 12)) for i in active}
    out = dict(p)
    hit = False
    for i in active:
        for j in active:
            if j < i:
                continue
            t_re = k[i][0] * uh[j][0] + k[i][1] * uh[j][1]
            t_im = k[i][1] * uh[j][0] - k[i][0] * uh[j][1]
            m_re = p[(i, j)][0] - rnd_int(t_re, 20)
            m_im = p[(i, j)][1] - rnd_int(t_im, 20)
            n_re, n_im = rnd_int(m_re * v, 23), rnd_int(m_im * v, 23)
            if i == j:
                c_re, c_im = min(max(n_re, 0), (1 << 31) - 1), 0
                hit |= c_re != n_re
            else:
                c_re = min(max(n_re, -(1 << 31)), (1 << 31) - 1)
                c_im = min(max(n_im, -(1 << 31)), (1 << 31) - 1)
                hit |= (c_re, c_im) != (n_re, n_im)
            out[(i, j)] = (c_re, c_im)
    taps = [list(tap) for tap in taps]
    for i in active:
        step_re = rnd_int(e[0] * k[i][0] + e[1] * k[i][1], 17)
        step_im = rnd_int(e[1] * k[i][0] - e[0] * k[i][1], 17)
        for c, step in ((0, step_re), (1, step_im)):
            raw = taps[i][c] + step
            taps[i][c] = min(max(raw, -32768), 32767)
            hit |= taps[i][c] != raw
    return out, taps, hit


def test_recip_worked_example():
    from fm_model import forget_reciprocal, recip
    y, t = recip(np.int64(858_238_484_480))
    assert (int(y), int(t)) == (10_746_863, 39)
    assert scalar_recip(858_238_484_480) == (10_746_863, 39)
    assert forget_reciprocal(0xE000) == 9_586_981 and forget_reciprocal(0xFFC0) == 8_396_808
    # Over the whole input range the result stays within 2 LSB of 2^47 / x
    for d in np.random.default_rng(3).integers(1 << 35, 1 << 48, 2000):
        got, t = scalar_recip(int(d))
        x = int(d) >> (t - 23)
        assert abs(got - (1 << 47) / x) <= 2


def test_rls_worked_example():
    """Two-tap BPSK, P = 0.01·I, forget 0xF800, a = (24, -24)"""
    p = {(0, 0): (687_210_496, 0), (0, 1): (0, 0), (1, 1): (687_210_496, 0)}
    for i in range(4):
        for j in range(i, 4):
            p.setdefault((i, j), (0, 0))
    p_new, taps, hit = scalar_rls(p, [(8192, 0), (0, 0)], [(24, 0), (-24, 0)], (40, 0), 0xF800, [0, 1])
    assert not hit
    # k_0 = 5,158,612, so the tap moves by rnd(40·k_0, 17)
    assert taps[0] == [8192 + ((40 * 5_158_612 + (1 << 16)) >> 17), 0]
    assert taps[1] == [-taps[0][0] + 8192, 0]


def random_hermitian(rng, size, scale):
    """Positive definite Hermitian matrices as (re, im) arrays of the full matrix"""
    g = rng.normal(size=(size, 4, 4)) + 1j * rng.normal(size=(size, 4, 4))
    h = np.einsum("sij,skj->sik", g, np.conj(g)) / 8 * scale
    return np.round(h.real).astype(np.int64), np.round(h.imag).astype(np.int64)


RLS_SCALAR_CONFIGS = [
    ("large", dict(m_log=2, n=4, k=2, z=2, l=3, forget=0xF800)),
    ("large", dict(m_log=1, n=3, k=1, z=1, l=2, forget=0xE000)),
    ("large", dict(m_log=3, n=2, k=1, z=2, nu=2, l=1, forget=0xFFC0)),
]


@pytest.mark.parametrize("build_name,fields", RLS_SCALAR_CONFIGS)
def test_rls_engine_matches_scalar_reference(build_name, fields):
    """The vectorized RLS update against the plain loop, from random P and taps, with some
    survivors near the clamps"""
    build = LARGE
    rng = np.random.default_rng(11)
    cfg = ContextConfig(est=EST_RLS, mu=20972, g1=9000, g2=3000, bm_shift=3, **fields)
    cfg.subset[:8] = gen_cases.TCM4_SUBSET
    engine = Engine(build, cfg, 1, np.zeros((build.taps, 2), dtype=np.int64), 0, 0)
    S = engine.S
    engine.theta[0] = rng.integers(0, 1 << 24, S)
    engine.f_re[0] = rng.integers(-32000, 32000, (S, build.taps))
    engine.f_im[0] = rng.integers(-32000, 32000, (S, build.taps))
    engine.tail[0] = rng.integers(0, 1 << 28, S) & int(
        sum(((1 << cfg.m_log) - 1) << (4 * i) for i in range(7)))
    engine.metric[0] = rng.integers(0, 3000, S)
    engine.valid[0] = rng.random(S) < 0.8
    p_re, p_im = random_hermitian(rng, S, 1 << 22)
    p_re[::3] *= 600
    p_im[::3] *= 600
    p_re = np.clip(p_re, -(1 << 31), (1 << 31) - 1)
    p_im = np.clip(p_im, -(1 << 31), (1 << 31) - 1)
    engine.p_re[0], engine.p_im[0] = p_re, p_im
    for kind, known in [(STEP_TRAIN, 1), (STEP_DATA, 0), (STEP_DATA, 0), (STEP_TAIL, 0)]:
        r = (int(rng.integers(-900, 900)), int(rng.integers(-900, 900)))
        expected, _ = scalar_step(engine_state(engine), cfg, build, r, kind, known)
        engine.step(r[0], r[1], kind, known)
        got = engine_state(engine)
        for d in range(S):
            if expected["p"][d] is None:
                expected["p"][d] = got["p"][d]
        assert got == expected
        # The lower triangle mirrors the upper
        assert np.array_equal(engine.p_re[0], np.swapaxes(engine.p_re[0], 1, 2))
        assert np.array_equal(engine.p_im[0], -np.swapaxes(engine.p_im[0], 1, 2))
    assert int(engine.saturation[0]) > 0


def test_rls_update_leaves_f0_out_while_the_filter_adapts():
    from fm_model import INT_ARITH, forget_reciprocal, rls_active
    cfg = ContextConfig(l=3, est=EST_RLS, ff_mode=FF_SURVIVOR, ff_taps=8, ff_mu=100)
    active = rls_active(cfg)
    assert list(active) == [False, True, True, True]
    cfg.ff_mu = 0
    assert list(rls_active(cfg)) == [True, True, True, True]
    rng = np.random.default_rng(13)
    p_re, p_im = random_hermitian(rng, 6, 1 << 24)
    f = rng.integers(-9000, 9000, (2, 6, 4))
    a = rng.choice([-17, 17], (2, 6, 4)) * active
    e = rng.integers(-300, 300, (2, 6))
    got = INT_ARITH.rls_update(p_re[None], p_im[None], f[0][None], f[1][None], a[0][None],
                               a[1][None], active, e[0][None], e[1][None], 0xF000,
                               forget_reciprocal(0xF000))
    for s in range(6):
        p = {(i, j): (int(p_re[s, i, j]), int(p_im[s, i, j])) for i in range(4) for j in range(i, 4)}
        want_p, want_taps, _ = scalar_rls(p, [(int(f[0, s, i]), int(f[1, s, i])) for i in range(4)],
                                          [(int(a[0, s, i]), int(a[1, s, i])) for i in range(4)],
                                          (int(e[0, s]), int(e[1, s])), 0xF000, [1, 2, 3])
        assert [[int(got[2][0, s, i]), int(got[3][0, s, i])] for i in range(4)] == want_taps
        assert {key: (int(got[0][0, s, key[0], key[1]]), int(got[1][0, s, key[0], key[1]]))
                for key in want_p} == want_p
        assert want_taps[0] == [int(f[0, s, 0]), int(f[1, s, 0])]


def rls_trained_batch(cfg, channel, n_symbols, batch, snr, seed):
    rng = np.random.default_rng(seed)
    path = None
    samples = np.zeros((batch, n_symbols), dtype=complex)
    sent = []
    for b in range(batch):
        path, labels = gen_cases.make_labels(cfg, n_symbols, rng, preamble=path)
        sent.append(gen_cases.data_part(cfg, labels))
        samples[b] = ch.burst_samples(cfg.m_log, labels, ch.static_taps(n_symbols, channel), snr,
                                      rng)[0::2]
    return samples, np.array(sent)


def test_rls_converges_on_a_known_channel_and_the_bit_exact_model_tracks_it():
    cfg = ContextConfig(m_log=2, n=4, k=2, z=2, l=3, est=EST_RLS, mu=20972, forget=0xF800,
                        pre_len=16, tail_len=2, tb_depth=24, bm_shift=4)
    gen_cases.set_taps(cfg, [1.0, 0.0, 0.0, 0.0])
    channel = np.array([0.8 + 0.1j, 0.4 - 0.2j, -0.2 + 0.1j, 0.1j])
    samples, sent = rls_trained_batch(cfg, channel, 200, 8, 25, 23)
    taps = np.array(cfg.init_taps[:8])
    exact = Engine(LARGE, cfg, 8, taps, 0, 0)
    floating = float_engine("large", cfg, 8, taps, 0, 0)
    errors = {}
    for name, engine in (("exact", exact), ("float", floating)):
        out = decode_batch(engine, samples)
        assert np.mean(out == sent) > 0.99, name
        best = engine.best_state[-1]
        f = (engine.f_re[np.arange(8), best, :4] + 1j * engine.f_im[np.arange(8), best, :4]) / 8192
        errors[name] = np.sum(np.abs(f - channel) ** 2, axis=1)
        assert np.all(errors[name] < 0.01), name
    # Bit-exact taps and P stay close to floating point along the whole burst
    assert np.max(np.abs(errors["exact"] - errors["float"])) < 0.002
    diag = np.diagonal(exact.p_re[0], axis1=1, axis2=2) / np.diagonal(floating.p_re[0], axis1=1, axis2=2)
    assert np.all(np.abs(diag - 1) < 0.02)
    assert int(exact.saturation.sum()) == 0


def test_rls_acquires_faster_than_lms():
    """Trained start from a zero channel: RLS reaches the channel well before LMS does"""
    base = dict(m_log=2, n=4, k=2, z=2, l=3, pre_len=60, tail_len=2, tb_depth=24, bm_shift=4)
    channel = np.array([0.8 + 0.1j, 0.4 - 0.2j, -0.2 + 0.1j, 0.1j])
    first = {}
    for est, fields in ((EST_RLS, dict(mu=20972, forget=0xF800)), (EST_LMS, dict(mu=gen_cases.mu_word(0.01)))):
        cfg = ContextConfig(est=est, **fields, **base)
        cfg.init_taps = [(0, 0)] * 8
        samples, _ = rls_trained_batch(cfg, channel, 100, 4, 25, 29)
        engine = float_engine("large", cfg, 4, np.array(cfg.init_taps), 0, 0)
        mse = []
        decode_batch(engine, samples, lambda eng, j: mse.append(np.sum(np.abs(
            (eng.f_re[:, 0, :4] + 1j * eng.f_im[:, 0, :4]) / 8192 - channel) ** 2, axis=1)))
        below = np.array(mse) < 0.01
        first[est] = np.where(below.any(axis=0), np.argmax(below, axis=0), 100)
    assert np.all(first[EST_RLS] < 20) and np.all(first[EST_LMS] > 2 * first[EST_RLS])


@pytest.mark.parametrize("fields,reasons", [
    (dict(est=EST_RLS, forget=0xF800), 0),
    (dict(est=EST_RLS, forget=0xDFFF), 1 << 10),
    (dict(est=EST_RLS, forget=0xFFC1), 1 << 10),
    (dict(est=EST_RLS, forget=0xFFC0, l=4), 1 << 10),
    (dict(est=EST_RLS, forget=0xE000, n=6, rls_base=240), 0),
    (dict(est=EST_RLS, forget=0xE000, n=6, rls_base=241), 1 << 14),
])
def test_rls_build_check(fields, reasons):
    base = dict(m_log=2, n=4, k=2, z=2, l=2, tb_depth=16)
    base.update(fields)
    assert build_check(ContextConfig(**base), LARGE) == reasons
    from fm_model import ALL_FEATURES
    assert build_check(ContextConfig(**base), LARGE, ALL_FEATURES) == reasons


def test_rls_pool_overlap_and_saved_p():
    from fm_model import ALL_FEATURES, pool_ranges
    cfg = ContextConfig(m_log=2, n=6, k=2, z=2, l=3, est=EST_RLS, mu=20972, forget=0xF800,
                        tb_depth=8, slot_base=0, rls_base=0)
    assert len(pool_ranges(cfg, LARGE)["rls"]) == 16 and len(pool_ranges(cfg, LARGE)["slot"]) == 16
    model = FmModel("large", ALL_FEATURES)
    model.configure(0, cfg)
    other = cfg.copy()
    other.slot_base, other.rls_base = 16, 15
    model.configure(1, other)
    assert model.read(ctx_addr(1, STATUS))[0] & 0xFF00 == 1 << 14
    other.rls_base = 16
    model.configure(1, other)
    assert model.contexts[1].enabled and model.contexts[1].frozen is not None
    # An LMS context on the same RLS rows owns none of them
    lms = ContextConfig(m_log=2, n=4, k=2, z=2, l=1, tb_depth=8, slot_base=40, rls_base=0)
    model.configure(2, lms)
    assert model.contexts[2].frozen is not None
    # The saved state carries P from an RLS burst only
    for i in range(40):
        model.beat(0, gen_cases.sample_word(17, 17), int(i == 39))
    assert model.contexts[0].saved[3] is not None
    for i in range(40):
        model.beat(2, gen_cases.sample_word(17, 17), int(i == 39))
    assert model.contexts[2].saved[3] is None


# Front filter, against the plain loop of the specification
FILTER_SCALAR_CONFIGS = [
    ("large", dict(m_log=2, n=4, k=2, z=2, l=2, est=EST_LMS, ff_taps=16, ff_mu=900)),
    ("small", dict(m_log=2, n=4, k=2, z=2, l=1, est=EST_LMS, ff_taps=8, ff_mu=2000)),
    ("large", dict(m_log=3, n=2, k=1, z=2, nu=2, l=0, est=EST_FIXED, ff_taps=5, ff_mu=65535)),
    ("small", dict(m_log=1, n=3, k=1, z=1, l=2, est=EST_LMS, ff_taps=2, ff_mu=0)),
]


def random_regressor(rng, nf, scale=2047):
    return [(int(rng.integers(-scale, scale + 1)), int(rng.integers(-scale, scale + 1))) for _ in range(nf)]


def engine_regressor(x):
    return (np.array([[v[0] for v in x]]), np.array([[v[1] for v in x]]))


@pytest.mark.parametrize("build_name,fields", FILTER_SCALAR_CONFIGS)
def test_per_survivor_filter_matches_scalar_reference(build_name, fields):
    build = {"large": LARGE, "small": SMALL}[build_name]
    rng = np.random.default_rng(19)
    cfg = ContextConfig(mu=3000, g1=9000, g2=3000, bm_shift=3, ff_mode=FF_SURVIVOR, **fields)
    cfg.subset[:8] = gen_cases.TCM4_SUBSET
    nf = cfg.ff_taps
    x_now = random_regressor(rng, nf)
    engine = Engine(build, cfg, 1, np.zeros((build.taps, 2), dtype=np.int64), 0, 0,
                    x0=engine_regressor(x_now))
    S = engine.S
    engine.theta[0] = rng.integers(0, 1 << 24, S)
    engine.f_re[0] = rng.integers(-12000, 12000, (S, build.taps))
    engine.f_im[0] = rng.integers(-12000, 12000, (S, build.taps))
    engine.metric[0] = rng.integers(0, 3000, S)
    engine.valid[0] = rng.random(S) < 0.8
    engine.b_re[0, :, :nf] = rng.integers(-32768, 32768, (S, nf))
    engine.b_im[0, :, :nf] = rng.integers(-32768, 32768, (S, nf))
    engine.z_re[0] = rng.integers(-2048, 2048, S)
    engine.z_im[0] = rng.integers(-2048, 2048, S)
    saturation = int(engine.saturation[0])
    for kind, known in [(STEP_TRAIN, 1), (STEP_DATA, 0), (STEP_DATA, 0), (STEP_TAIL, 0)]:
        x_next = random_regressor(rng, nf)
        state = engine_state(engine)
        expected, hist = scalar_step(state, cfg, build, state["z"], kind, known, (x_now, x_next))
        if cfg.est == EST_FIXED:
            for d in range(S):
                src = (d >> cfg.k) | (hist[d]["y"] << (cfg.n - cfg.k))
                saturation += sum(scalar_filter_update(state["b"][src], hist[d]["eps"], x_now, x_next,
                                                       cfg.ff_mu, nf)[2])
        engine.step(0, 0, kind, known, engine_regressor(x_now), engine_regressor(x_next))
        assert engine_state(engine) == expected
        x_now = x_next
    if cfg.est == EST_FIXED:
        assert int(engine.saturation[0]) == saturation and saturation > 0


def test_shared_filter_matches_scalar_reference():
    build = LARGE
    rng = np.random.default_rng(21)
    cfg = ContextConfig(m_log=2, n=6, k=2, z=2, l=3, est=EST_LMS, mu=3000, g1=9000, g2=3000,
                        bm_shift=3, ff_mode=FF_SHARED, ff_taps=12, ff_mu=3000)
    nf = cfg.ff_taps
    start = [(int(rng.integers(-9000, 9000)), int(rng.integers(-9000, 9000))) for _ in range(16)]
    x_now = random_regressor(rng, nf, 900)
    engine = Engine(build, cfg, 1, np.zeros((8, 2), dtype=np.int64), 0, 0, ff_start=start,
                    x0=engine_regressor(x_now))
    S = engine.S
    engine.theta[0] = rng.integers(0, 1 << 24, S)
    engine.metric[0] = rng.integers(0, 3000, S)
    clamp = lambda v, w: max(-(1 << (w - 1)), min((1 << (w - 1)) - 1, v))  # noqa: E731

    def output(taps, x):
        acc = [sum(taps[i][0] * x[i][0] - taps[i][1] * x[i][1] for i in range(nf)),
               sum(taps[i][0] * x[i][1] + taps[i][1] * x[i][0] for i in range(nf))]
        return tuple(clamp((v + 8192) >> 14, 12) for v in acc)

    taps = [tuple(t) if i < nf else (0, 0) for i, t in enumerate(start)]
    z = output(taps, x_now)
    last = None
    for step in range(6):
        assert (int(engine.z_re[0]), int(engine.z_im[0])) == z
        x_next = random_regressor(rng, nf, 900)
        state = engine_state(engine)
        expected, hist = scalar_step(state, cfg, build, z, STEP_DATA, 0)
        engine.step(0, 0, STEP_DATA, 0, engine_regressor(x_now), engine_regressor(x_next))
        assert {key: value for key, value in engine_state(engine).items()} == expected
        if last is not None:
            eps, x_old = last
            for i in range(nf):
                g_re = eps[0] * x_old[i][0] + eps[1] * x_old[i][1]
                g_im = eps[1] * x_old[i][0] - eps[0] * x_old[i][1]
                taps[i] = (clamp(taps[i][0] - ((cfg.ff_mu * g_re + (1 << 15)) >> 16), 16),
                           clamp(taps[i][1] - ((cfg.ff_mu * g_im + (1 << 15)) >> 16), 16))
        best = int(engine.best_state[-1][0])
        last = (hist[best]["eps"], x_now)
        z = output(taps, x_next)
        assert engine.survivor_filter(0, 0) == taps
        x_now = x_next
    assert (int(engine.z_re[0]), int(engine.z_im[0])) == z


def test_filter_and_channel_gain_hold_over_a_long_run():
    """Second review, case 3: 10,000 symbols at 10 dB on a one-tap channel with the filter and
    LMS both at step 0.01. f_0 stays at 1.0, and the gain of filter and channel together stays
    near it instead of decaying."""
    cfg = gen_cases.ff_gain_hold_cfg()
    rng = np.random.default_rng(ch.SEED_NOISE)
    n_symbols = 10000
    _, labels = gen_cases.make_labels(cfg, n_symbols, rng)
    half = ch.half_spaced_samples(2, labels, gen_cases.GAIN_HOLD_CHANNEL, 0.0, 10, rng)[None]
    gain = gen_cases.GAIN_HOLD_CHANNEL[0][1]
    response = gain * np.array([ch.raised_cosine((1 - i) / 2) for i in range(cfg.ff_taps)])
    engine = Engine(LARGE, cfg, 1, np.array(cfg.init_taps[:8]), 0, 0, history=False,
                    x0=half_regressor(half, 0, cfg.ff_taps))
    cascade = []
    errors = 0
    for j in range(n_symbols):
        kind, known = (STEP_TRAIN, cfg.known[j]) if j < cfg.pre_len else (STEP_DATA, 0)
        engine.step(0, 0, kind, known, half_regressor(half, j, cfg.ff_taps),
                    half_regressor(half, j + 1, cfg.ff_taps))
        best = int(engine.best_state[-1][0])
        errors += int(engine.hist_label[-1][0, best]) != labels[j]
        if j % 500 == 499:
            taps = np.array(engine.survivor_filter(0, best)[: cfg.ff_taps])
            cascade.append(np.sum((taps[:, 0] + 1j * taps[:, 1]) / 16384 * response))
            assert (int(engine.f_re[0, best, 0]), int(engine.f_im[0, best, 0])) == (8192, 0)
    cascade = np.array(cascade[3:])
    # At 10 dB the least-squares gain is about 10/11 of the channel's
    assert np.all(np.abs(cascade - 1) < 0.15), cascade
    assert abs(cascade[-1]) > abs(cascade[0]) - 0.05
    assert errors / n_symbols < 0.02
    assert int(engine.saturation[0]) == 0


def test_filter_converges_with_the_carrier_past_half_pi():
    """Review R8: the per-survivor filter case runs with a carrier offset of 3pi/4 and a
    frequency offset, and it decodes"""
    case = gen_cases.case_ff_survivor("large")
    errors, symbols = case.symbol_errors()[6]
    assert symbols > 400 and errors / symbols < 0.01


def test_bit_exact_filter_tracks_float():
    cfg = gen_cases.ff_qpsk16(taps=16)
    rng = np.random.default_rng(31)
    batch, n_symbols = 6, 300
    half = np.zeros((batch, 2 * n_symbols), dtype=complex)
    path = None
    sent = []
    for b in range(batch):
        path, labels = gen_cases.make_labels(cfg, n_symbols, rng, preamble=path)
        sent.append(gen_cases.data_part(cfg, labels))
        half[b] = ch.half_spaced_samples(2, labels, gen_cases.FF_PATHS, gen_cases.FF_TIMING, 22, rng)
    taps = np.array(cfg.init_taps[:8])
    results = {}
    for name, make in (("exact", lambda **kw: Engine(LARGE, cfg, batch, taps, 0, 0, **kw)),
                       ("float", lambda **kw: float_engine("large", cfg, batch, taps, 0, 0, **kw))):
        engine = make(x0=half_regressor(half, 0, 16))
        for j in range(n_symbols):
            kind, known = (STEP_TRAIN, cfg.known[j]) if j < cfg.pre_len else (STEP_DATA, 0)
            if j >= n_symbols - cfg.tail_len:
                kind, known = STEP_TAIL, 0
            engine.step(0, 0, kind, known, half_regressor(half, j, 16), half_regressor(half, j + 1, 16))
        best = engine.best_state[-1]
        rows = np.arange(batch)
        results[name] = (engine.b_re[rows, best, :16] + 1j * engine.b_im[rows, best, :16]) / 16384
        decoded = engine.traceback(n_symbols - 1, cfg.pre_len, best)
        decoded = decoded[:, : n_symbols - cfg.pre_len - cfg.tail_len]
        assert np.mean(decoded == np.array(sent)) > 0.99, name
    assert np.max(np.abs(results["exact"] - results["float"])) < 0.02


# Timing epoch, written from the interface specification with Python integers
def t_rnd(x, s):
    return (x + (1 << (s - 1))) >> s


def t_sat(x, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, x))


def t_sample(half, m):
    """s(m) of a burst of 2N samples, 0 outside it"""
    return half[m] if 0 <= m < len(half) else (0, 0)


def t_interp(half, j, tau, raw=False):
    """Sample and derivative for step j + 1 at epoch tau, and with raw the values before
    their saturation"""
    i = 2 * j + 2 + (tau >> 22)
    mu = (tau >> 10) % 4096
    sample, deriv, unclamped = [], [], []
    for c in range(2):
        xm, x0, x1, x2 = (t_sample(half, i + m)[c] for m in (-1, 0, 1, 2))
        a3 = -xm + 3 * x0 - 3 * x1 + x2
        a2 = 2 * xm - 5 * x0 + 4 * x1 - x2
        a1 = x1 - xm
        a0 = 2 * x0
        h2 = a2 + t_rnd(a3 * mu, 12)
        h1 = a1 + t_rnd(h2 * mu, 12)
        h0 = a0 + t_rnd(h1 * mu, 12)
        g1 = 2 * a2 + t_rnd(3 * a3 * mu, 12)
        g0 = a1 + t_rnd(g1 * mu, 12)
        sample.append(t_sat(t_rnd(h0, 1), 12))
        deriv.append(t_sat(g0, 16))
        unclamped.append((t_rnd(h0, 1), g0))
    if raw:
        return tuple(sample), tuple(deriv), unclamped
    return tuple(sample), tuple(deriv)


def t_predict(tau, drift, phi, g1, g2):
    raw = drift - t_rnd(g2 * phi, 8)
    drift_new = t_sat(raw, 24)
    t = tau + drift_new - g1 * phi
    tau_new = max(-(1 << 23), min((1 << 23) - 1, t))
    return tau_new, drift_new, drift_new != raw or tau_new != t


def t_detector(eps, deriv):
    return t_sat(t_rnd(eps[0] * deriv[0] + eps[1] * deriv[1], 2), 16)


def t_window(half, j):
    """The seven samples s(2j - 1) .. s(2j + 5) of step j as engine rows"""
    w = [t_sample(half, 2 * j - 1 + i) for i in range(7)]
    return np.array([[v[0] for v in w]]), np.array([[v[1] for v in w]])


def random_half(rng, n_symbols, scale=2048):
    return [(int(a), int(b)) for a, b in rng.integers(-scale, scale, (2 * n_symbols, 2))]


def timing_state(engine):
    state = engine_state(engine)
    S = engine.S
    state.update(
        tau=[int(v) for v in engine.tau[0]], drift=[int(v) for v in engine.drift[0]],
        tphi=[int(v) for v in engine.tim_phi[0]],
        r=[(int(engine.tr_re[0, s]), int(engine.tr_im[0, s])) for s in range(S)],
        d=[(int(engine.td_re[0, s]), int(engine.td_im[0, s])) for s in range(S)])
    return state


@pytest.mark.parametrize("part", [-2, -1, 0, 1])
def test_timing_interpolator_is_exact_at_mu_zero(part):
    """μ = 0 gives s(i) and twice the central difference, for every integer part, at INIT
    (step -1) and at later steps"""
    from fm_model import INT_ARITH
    rng = np.random.default_rng(40 + part)
    half = random_half(rng, 6)
    for j in range(-1, 6):
        for low in (0, 1, 1023):
            tau = (part << 22) + low
            i = 2 * j + 2 + part
            want_r = t_sample(half, i)
            want_d = tuple(t_sample(half, i + 1)[c] - t_sample(half, i - 1)[c] for c in range(2))
            assert t_interp(half, j, tau) == (want_r, want_d)
            w_re, w_im = t_window(half, j)
            got = INT_ARITH.tim_interp(w_re, w_im, np.array([[tau]]))
            assert tuple(int(v[0, 0]) for v in got) == want_r + want_d
    cfg = ContextConfig(m_log=2, n=2, k=2, z=2, l=0, tim_on=True)
    tau0 = (part << 22) + 5
    engine = Engine(LARGE, cfg, 1, cfg.init_taps, 0, 0, timing=(tau0, -9, *t_window(half, -1)))
    state = timing_state(engine)
    assert state["r"] == [t_sample(half, part)] * 4 and state["tau"] == [tau0] * 4
    assert state["drift"] == [-9] * 4 and state["tphi"] == [0] * 4


def test_timing_interpolator_matches_the_reference_and_saturates():
    """Random epochs over the whole range on random and full-scale windows. The sample
    reaches its clamp. The derivative of 12-bit samples stays within 12285, so its 16-bit
    clamp never acts."""
    from fm_model import INT_ARITH
    rng = np.random.default_rng(41)
    clamps = [0, 0]
    for trial in range(60):
        if trial % 2:
            half = [(int(a), int(b)) for a, b in rng.choice([-2048, 2047, 0], (18, 2))]
        else:
            half = random_half(rng, 9)
        j = int(rng.integers(-1, 9))
        taus = rng.integers(-(1 << 23), 1 << 23, (1, 40))
        taus[0, :4] = [-(1 << 23), (1 << 23) - 1, -1, 0]
        w_re, w_im = t_window(half, j)
        r_re, r_im, d_re, d_im = INT_ARITH.tim_interp(w_re, w_im, taus)
        for n, tau in enumerate(taus[0]):
            r, d, raw = t_interp(half, j, int(tau), raw=True)
            assert (int(r_re[0, n]), int(r_im[0, n]), int(d_re[0, n]), int(d_im[0, n])) == r + d
            clamps[0] += any(raw[c][0] != r[c] for c in range(2))
            clamps[1] += any(raw[c][1] != d[c] for c in range(2))
    assert clamps[0] > 0 and clamps[1] == 0


def test_timing_prediction_clamps_and_drift_saturation():
    from fm_model import INT_ARITH
    top, bottom = (1 << 23) - 1, -(1 << 23)
    cases = [
        (0, 5, 3, 7, 9, False),
        (top - 10, 100, 0, 0, 0, True),
        (bottom + 10, -100, 0, 0, 0, True),
        (0, 0, -30000, 65535, 0, True),
        (0, 0, 30000, 65535, 0, True),
        (0, top, -1000, 0, 65535, True),
        (0, bottom, 1000, 0, 65535, True),
        (top, top, -1000, 1, 65535, True),
        (top - 100, 100, 0, 0, 0, False),
        (12345, -1, 1, 65535, 65535, False),
    ]
    rng = np.random.default_rng(42)
    for _ in range(300):
        cases.append((int(rng.integers(bottom, top + 1)), int(rng.integers(bottom, top + 1)),
                      int(rng.integers(-32768, 32768)), int(rng.integers(0, 65536)),
                      int(rng.integers(0, 65536)), None))
    tau, drift, phi, g1, g2, hit = (np.array(v) for v in zip(*cases))
    tau_new, drift_new, events = INT_ARITH.tim_predict(tau, drift, phi, g1, g2)
    for n, case in enumerate(cases):
        want = t_predict(*case[:5])
        assert (int(tau_new[n]), int(drift_new[n]), bool(events[n])) == want
        if case[5] is not None:
            assert want[2] == case[5], case
    assert tau_new[1] == top and tau_new[2] == bottom and drift_new[5] == top and drift_new[6] == bottom


TIMING_ENGINE_CONFIGS = [
    ("large", dict(m_log=2, n=4, k=2, z=2, l=2), 362, 1851, 5000),
    ("large", dict(m_log=3, n=2, k=1, z=2, nu=2, l=0), 65535, 65535, 1 << 23),
    ("small", dict(m_log=1, n=3, k=1, z=1, l=2), 3000, 40000, 1 << 23),
    ("large", dict(m_log=4, n=4, k=4, z=4, l=1), 20000, 500, 1 << 20),
]


@pytest.mark.parametrize("build_name,fields,tim_g1,tim_g2,drift_span", TIMING_ENGINE_CONFIGS)
def test_timing_engine_matches_scalar_reference(build_name, fields, tim_g1, tim_g2, drift_span):
    """INIT, then random survivor states over TRAIN, DATA and TAIL steps with random winners:
    prediction and its events for every source, the winner's values at every destination
    and the detector from the winner's ε and derivative, then FINAL's δ' of every survivor"""
    build = {"large": LARGE, "small": SMALL}[build_name]
    rng = np.random.default_rng(43)
    cfg = ContextConfig(est=EST_FIXED, g1=9000, g2=3000, bm_shift=3, tim_on=True, tim_g1=tim_g1,
                        tim_g2=tim_g2, **fields)
    cfg.subset[:8] = gen_cases.TCM4_SUBSET
    steps = [(STEP_TRAIN, 3), (STEP_DATA, 0), (STEP_DATA, 0), (STEP_DATA, 0), (STEP_TAIL, 1),
             (STEP_TAIL, 0)]
    half = random_half(rng, len(steps), 700)
    tau0, drift0 = int(rng.integers(-(1 << 23), 1 << 23)), int(rng.integers(-5000, 5000))
    engine = Engine(build, cfg, 1, np.zeros((build.taps, 2), dtype=np.int64), 0, 0,
                    timing=(tau0, drift0, *t_window(half, -1)))
    S = engine.S
    r0, d0 = t_interp(half, -1, tau0)
    state = timing_state(engine)
    assert (state["tau"], state["drift"], state["tphi"]) == ([tau0] * S, [drift0] * S, [0] * S)
    assert state["r"] == [r0] * S and state["d"] == [d0] * S
    assert int(engine.saturation[0]) == 0

    engine.theta[0] = rng.integers(0, 1 << 24, S)
    engine.omega[0] = rng.integers(-20000, 20000, S)
    engine.f_re[0] = rng.integers(-12000, 12000, (S, build.taps))
    engine.f_im[0] = rng.integers(-12000, 12000, (S, build.taps))
    engine.metric[0] = rng.integers(0, 3000, S)
    engine.valid[0] = rng.random(S) < 0.7
    engine.tau[0] = rng.integers(-(1 << 23), 1 << 23, S)
    engine.drift[0] = rng.integers(-drift_span, drift_span, S)
    engine.tim_phi[0] = rng.integers(-32768, 32768, S)
    engine.tr_re[0], engine.tr_im[0] = rng.integers(-2048, 2048, (2, S))
    engine.td_re[0], engine.td_im[0] = rng.integers(-32768, 32768, (2, S))
    total = moved = 0
    for j, (kind, known) in enumerate(steps):
        st = timing_state(engine)
        expected, hist = scalar_step(st, cfg, build, st["r"], kind, known)
        predicted = [t_predict(st["tau"][s], st["drift"][s], st["tphi"][s], tim_g1, tim_g2)
                     for s in range(S)]
        events = sum(p[2] for p in predicted)
        for d in range(S):
            w = (d >> cfg.k) | (hist[d]["y"] << (cfg.n - cfg.k))
            moved += w != d
            tau, drift, _ = predicted[w]
            r, deriv = t_interp(half, j, tau)
            expected["tau"][d], expected["drift"][d] = tau, drift
            expected["r"][d], expected["d"][d] = r, deriv
            expected["tphi"][d] = t_detector(hist[d]["eps"], st["d"][w])
        before = int(engine.saturation[0])
        engine.step(0, 0, kind, known, window=t_window(half, j))
        assert timing_state(engine) == expected, f"step {j}"
        assert int(engine.saturation[0]) - before == events, f"step {j}"
        total += events
    assert moved > 0 and total > 0
    for s in range(S):
        drift = t_sat(int(engine.drift[0, s]) - t_rnd(tim_g2 * int(engine.tim_phi[0, s]), 8), 24)
        assert engine.survivor_timing(0, s) == (int(engine.tau[0, s]), drift)


def test_timing_batch_matches_single_bursts():
    """Bursts of a batch run exactly as they do alone, and timing_window gives the
    samples of the specification, 0 outside the burst"""
    from fm_model import timing_window
    rng = np.random.default_rng(44)
    cfg = ContextConfig(m_log=2, n=4, k=2, z=2, l=2, mu=800, g1=3000, g2=300, tim_on=True,
                        tim_g1=2000, tim_g2=3000, blind=True)
    n_symbols, batch = 30, 3
    halves = [random_half(rng, n_symbols, 300) for _ in range(batch)]
    half_re = np.array([[v[0] for v in h] for h in halves])
    half_im = np.array([[v[1] for v in h] for h in halves])
    for j in (-1, 0, 5, n_symbols - 3, n_symbols - 1):
        w_re, w_im = timing_window(half_re, half_im, j)
        for b in range(batch):
            ref = t_window(halves[b], j)
            assert (w_re[b] == ref[0][0]).all() and (w_im[b] == ref[1][0]).all()
    taus = rng.integers(-(1 << 23), 1 << 23, batch)
    taps = np.array(cfg.init_taps)
    engines = [Engine(LARGE, cfg, batch, taps, 0, 0,
                      timing=(taus, 7, *timing_window(half_re, half_im, -1)))]
    engines += [Engine(LARGE, cfg, 1, taps, 0, 0, timing=(int(taus[b]), 7, *t_window(halves[b], -1)))
                for b in range(batch)]
    for j in range(n_symbols):
        engines[0].step(0, 0, STEP_DATA, 0, window=timing_window(half_re, half_im, j))
        for b in range(batch):
            engines[b + 1].step(0, 0, STEP_DATA, 0, window=t_window(halves[b], j))
    for b in range(batch):
        for name in ("tau", "drift", "tim_phi", "tr_re", "tr_im", "td_re", "td_im", "theta", "metric"):
            assert (getattr(engines[0], name)[b] == getattr(engines[b + 1], name)[0]).all(), name
        assert engines[0].saturation[b] == engines[b + 1].saturation[0]


def test_timing_interpolator_follows_a_slow_sinusoid():
    """A sinusoid of 1/32 cycle per T/2 sample and amplitude 1500. The floating-point
    Catmull-Rom cubic stays within 0.2 of it and its derivative within 0.007·Aω, so we
    allow the integer sample 2 LSB and the derivative (r'/2) 2% of Aω plus 2 LSB."""
    from fm_model import INT_ARITH
    rng = np.random.default_rng(45)
    amp, omega = 1500.0, 2 * np.pi / 32
    worst = [0.0, 0.0]
    for trial in range(20):
        phase = rng.uniform(0, 2 * np.pi)
        m = np.arange(16)
        wave = amp * np.exp(1j * (omega * m + phase))
        half = [(int(round(v.real)), int(round(v.imag))) for v in wave]
        for j in range(1, 5):
            taus = rng.integers(-(1 << 23), 1 << 23, (1, 50))
            w_re, w_im = t_window(half, j)
            r_re, r_im, d_re, d_im = INT_ARITH.tim_interp(w_re, w_im, taus)
            point = 2 * (j + 1) + taus[0] / (1 << 22)
            # The fraction holds 12 bits, so the point is taken where μ puts it
            point = np.floor(point * 4096) / 4096
            true = amp * np.exp(1j * (omega * point + phase))
            slope = 1j * omega * true
            worst[0] = max(worst[0], np.abs(r_re[0] - true.real).max(), np.abs(r_im[0] - true.imag).max())
            worst[1] = max(worst[1], np.abs(d_re[0] / 2 - slope.real).max(),
                           np.abs(d_im[0] / 2 - slope.imag).max())
    assert worst[0] <= 2
    assert worst[1] <= 0.02 * amp * omega + 2


# Band-limited BPSK: raised-cosine pulses with roll-off 0.5 at two samples per symbol
def rc_pulse(t, beta=0.5):
    t = np.asarray(t, dtype=float) / 2
    den = 1 - (2 * beta * t) ** 2
    edge = np.abs(den) < 1e-9
    value = np.sinc(t) * np.cos(np.pi * beta * t) / np.where(edge, 1, den)
    return np.where(edge, np.pi / 4 * np.sinc(1 / (2 * beta)), value)


def bpsk_wave(labels, delay, amp, rate=0.0):
    """s(m) = x(m·(1 + rate) - delay), so a positive delay puts every symbol late"""
    t = np.arange(2 * len(labels)) * (1 + rate) - delay
    x = sum((1 - 2 * int(l)) * rc_pulse(t - 2 * j) for j, l in enumerate(labels))
    return [(int(v), 0) for v in np.round(amp * x)]


def timing_cfg(**fields):
    base = dict(m_log=1, n=1, k=1, z=1, l=0, est=EST_FIXED, init_taps=[(16384, 0)] + [(0, 0)] * 7,
                tim_on=True, tim_g1=362, tim_g2=1851, pre_len=64, tail_len=2, tb_depth=16)
    base.update(fields)
    return ContextConfig(**base)


def timing_labels(cfg, n_symbols, seed):
    rng = np.random.default_rng(seed)
    labels = [int(v) for v in rng.integers(0, 2, n_symbols)]
    labels[n_symbols - cfg.tail_len:] = [0] * cfg.tail_len
    cfg.known[: cfg.pre_len] = labels[: cfg.pre_len]
    return labels


@pytest.mark.parametrize("delay", [0.4, -0.4, 0.1, -0.1])
def test_timing_detector_sign(delay):
    """With the loop open, a sampling instant after the symbol's (a signal early by |delay|)
    gives φ > 0 and one before it (a delayed signal) gives φ < 0, as the gradient of |ε|²/2
    in τ that the loop descends"""
    cfg = timing_cfg(tim_g1=0, tim_g2=0, pre_len=64, tail_len=0)
    labels = timing_labels(cfg, 64, 50)
    half = bpsk_wave(labels, delay, 48)
    engine = Engine(LARGE, cfg, 1, cfg.init_taps, 0, 0, timing=(0, 0, *t_window(half, -1)))
    phis = []
    for j in range(64):
        engine.step(0, 0, STEP_TRAIN, labels[j], window=t_window(half, j))
        phis.append(int(engine.tim_phi[0, int(engine.best_state[-1][0])]))
    assert np.sign(np.median(phis)) == -np.sign(delay)
    assert np.mean(np.sign(phis) == -np.sign(delay)) > 0.6
    assert int(engine.tau[0].max()) == int(engine.tau[0].min()) == 0


@pytest.mark.parametrize("delay", [0.4, -0.4, 0.9])
def test_timing_loop_follows_a_fixed_delay(delay):
    cfg = timing_cfg()
    labels = timing_labels(cfg, 400, 51)
    decided, status, _, _ = run_burst("large", cfg, bpsk_wave(labels, delay, 48))
    assert decided == labels[cfg.pre_len: len(labels) - cfg.tail_len]
    tau, drift = status["timing"]
    assert abs(tau / (1 << 22) - delay) < 0.05 and abs(drift) < 0.002 * (1 << 22)


@pytest.mark.parametrize("rate", [0.0005, -0.0005])
def test_timing_loop_tracks_a_clock_offset(rate):
    """The drift follows a sampling clock off by 500 ppm, and the epoch the symbols"""
    cfg = timing_cfg()
    n_symbols = 400
    labels = timing_labels(cfg, n_symbols, 52)
    decided, status, _, _ = run_burst("large", cfg, bpsk_wave(labels, 0.0, 48, rate))
    assert decided == labels[cfg.pre_len: n_symbols - cfg.tail_len]
    tau, drift = (v / (1 << 22) for v in status["timing"])
    assert abs(tau + 2 * (n_symbols - 1) * rate) < 0.05
    assert abs(drift + 2 * rate) < 0.5 * abs(2 * rate)


def timing_words(half):
    from fm_model import sample_word
    return [sample_word(re, im) for re, im in half]


def send(model, ctx, words, last=True):
    for i, word in enumerate(words):
        model.beat(ctx, word, int(last and i == len(words) - 1))


def timing_status(model, beats, timed=True):
    words = [b[0] for b in beats if b[1] == 1]
    T = model.build.taps
    assert len(words) == 3 + T + 2 * timed
    assert [b[2] for b in beats if b[1] == 1] == [0] * (len(words) - 1) + [1]
    return words


def saved_timing(model, ctx):
    from fm_model import SAVED_DRIFT, SAVED_EPOCH, SAVED_TIMING
    return [model.read(ctx_addr(ctx, offset))[0] for offset in (SAVED_EPOCH, SAVED_DRIFT, SAVED_TIMING)]


@pytest.mark.parametrize("build", ["large", "small"])
def test_timing_status_beats_saved_state_and_init_choice(build):
    """FINAL reports τ and δ' of the best survivor sign-extended after the taps, and saves
    them with SAVED_TIMING set. A later burst starts from the saved epoch only when it has
    one: a bypass burst in between saves 0, 0 with the flag clear."""
    model = FmModel(build)
    T = model.build.taps
    cfg = timing_cfg(init_epoch=-(3 << 19), init_drift=-77, pre_len=16, tail_len=2)
    labels = timing_labels(cfg, 60, 53)
    half = bpsk_wave(labels, -0.3, 48)
    model.configure(1, cfg)
    assert saved_timing(model, 1) == [0, 0, 0]
    send(model, 1, timing_words(half))
    status = timing_status(model, model.take_outputs(1))

    # The same burst alone, with the terminal survivor's δ' formed here
    runner = BurstRunner(model.build, cfg, cfg.init_taps[:T], 0, 0)
    for i, sample in enumerate(half):
        runner.add(sample, i == len(half) - 1)
    engine = runner.engine
    best = int(engine.best_state[-1][0])
    tau = int(engine.tau[0, best])
    drift = t_sat(int(engine.drift[0, best]) - t_rnd(cfg.tim_g2 * int(engine.tim_phi[0, best]), 8), 24)
    assert tau < 0 and tau != cfg.init_epoch
    assert status[3 + T:] == [tau & 0xFFFFFFFF, drift & 0xFFFFFFFF]
    assert status[3 + T] >> 24 == 0xFF
    assert saved_timing(model, 1) == [tau & 0xFFFFFF, drift & 0xFFFFFF, 1]
    assert status[:3 + T] == [b[0] for b in runner.beats if b[1] == 1][:3 + T]

    # From the saved epoch: a short burst reports the INIT values, and nothing is saved
    follow = timing_cfg(init_epoch=1 << 20, init_drift=5, pre_len=16, tail_len=2, from_saved=True)
    follow.known = list(cfg.known)
    model.configure(1, follow)
    send(model, 1, timing_words(half[:20]))
    short = timing_status(model, model.take_outputs(1))
    assert short[0] == 1 << 25 and short[3 + T:] == [tau & 0xFFFFFFFF, drift & 0xFFFFFFFF]
    assert short[1:3 + T] == status[1:3 + T]
    assert saved_timing(model, 1) == [tau & 0xFFFFFF, drift & 0xFFFFFF, 1]

    # Without from_saved the INIT registers decide
    fresh = timing_cfg(init_epoch=-(1 << 23), init_drift=(1 << 23) - 1, pre_len=16, tail_len=2)
    model.configure(1, fresh)
    send(model, 1, timing_words(half[:20]))
    short = timing_status(model, model.take_outputs(1))
    assert short[3 + T:] == [0xFF800000, 0x007FFFFF]

    # A bypass burst saves no epoch, and the next timing burst takes INIT_EPOCH
    bypass = timing_cfg(tim_on=False, tim_g1=0, tim_g2=0, pre_len=16, tail_len=2)
    bypass.known = list(cfg.known)
    model.configure(1, bypass)
    assert ContextConfig.from_words(model.contexts[1].pending).tim_on is False
    send(model, 1, timing_words(bpsk_wave(labels, 0.0, 48)))
    plain = timing_status(model, model.take_outputs(1), timed=False)
    assert saved_timing(model, 1) == [0, 0, 0]
    model.configure(1, follow)
    send(model, 1, timing_words(half[:20]))
    short = timing_status(model, model.take_outputs(1))
    assert short[3 + T:] == [1 << 20, 5]
    assert short[1:3 + T] == plain[1:3 + T]


def test_timing_init_waits_for_two_pairs_or_tlast():
    """INIT reads s(0) .. s(3), so it waits for four samples, or takes zeros past the end of
    a burst shorter than that (an odd last sample included)"""
    cfg = timing_cfg(pre_len=0, tail_len=0, init_epoch=(1 << 22) + (1 << 21))
    half = [(100, -50), (200, 30), (-300, 10), (400, 0), (7, 7)]
    runner = BurstRunner(LARGE, cfg, cfg.init_taps, 0, 0)
    for sample in half[:3]:
        runner.add(sample, False)
    assert runner.engine is None
    runner.add(half[3], False)
    assert runner.engine is not None and runner.steps == 0
    state = timing_state(runner.engine)
    assert state["r"] == [t_interp(half[:4], -1, cfg.init_epoch)[0]] * 2
    for count in (1, 2, 3):
        runner = BurstRunner(LARGE, cfg, cfg.init_taps, 0, 0)
        for i, sample in enumerate(half[:count]):
            runner.add(sample, i == count - 1)
        kept = half[: 2 * (count // 2)]
        assert [w.tolist() for w in runner.window(-1)] == [w.tolist() for w in t_window(kept, -1)]
        assert runner.done and runner.steps == count // 2


@pytest.mark.parametrize("tail_len,odd", [(0, False), (3, False), (1, True)])
def test_timing_short_burst_counts_the_steps_that_ran(tail_len, odd):
    """Every step predicts past the top of the range in every source, valid or not, so the
    SATURATION counter gives S events per step. A short burst runs the TRAIN steps that its
    queue allowed before TLAST, max(tail_len, 2) symbols behind the queue. Its events set
    ERR bit 5 but not status bit 28."""
    model = FmModel("large")
    top = (1 << 23) - 1
    cfg = timing_cfg(m_log=2, n=4, k=2, z=2, l=1, tim_g1=0, tim_g2=0, init_epoch=top, init_drift=top,
                     pre_len=12, tail_len=tail_len)
    model.configure(0, cfg)
    n_symbols = 10
    half = random_half(np.random.default_rng(54), n_symbols, 100) + [(1, 1)] * odd
    send(model, 0, timing_words(half[:-1]), last=False)
    pairs = (len(half) - 1) // 2
    ran = max(0, pairs - max(tail_len, 2))
    assert model.contexts[0].runner.steps == ran
    send(model, 0, timing_words(half[-1:]))
    status = timing_status(model, model.take_outputs(0))
    assert status[0] == 1 << 25 | int(odd) << 26
    assert status[-2:] == [top, top]
    assert model.read(ctx_addr(0, 0x20C))[0] == 16 * ran
    assert model.read(ctx_addr(0, ERR))[0] >> 5 & 1 and model.read(0x00C)[0] >> 4 & 1


def test_timing_aborted_burst_reports_the_last_step():
    """A disable in mid-burst: the status gives τ and δ' of the best survivor after the
    last step that ran, and the saved state keeps the first burst's epoch"""
    model = FmModel("large")
    cfg = timing_cfg(pre_len=16, tail_len=3)
    labels = timing_labels(cfg, 80, 55)
    half = bpsk_wave(labels, 0.35, 48)
    model.configure(4, cfg)
    send(model, 4, timing_words(half))
    model.take_outputs(4)
    saved = saved_timing(model, 4)
    assert saved[2] == 1
    send(model, 4, timing_words(bpsk_wave(labels, -0.35, 48)[:61]), last=False)
    engine = model.contexts[4].runner.engine
    assert engine.steps == 30 - 3
    best = int(engine.best_state[-1][0])
    expected = engine.survivor_timing(0, best)
    model.write(ctx_addr(4, CTRL), 0)
    status = timing_status(model, [b for b in model.take_outputs(4) if b[1] == 1])
    assert status[0] >> 27 & 1 and status[-2:] == [v & 0xFFFFFFFF for v in expected]
    assert expected[0] < 0 and saved_timing(model, 4) == saved


@pytest.mark.parametrize("mode,reasons", [(0, 0), (FF_SURVIVOR, 1 << 16), (FF_SHARED, 1 << 16)])
def test_timing_build_check_reason_16(mode, reasons):
    from fm_model import ALL_FEATURES, FEATURE_TIMING
    fields = dict(m_log=2, n=4, k=2, z=2, l=2, tb_depth=16, ff_mode=mode, ff_taps=8)
    assert build_check(ContextConfig(**fields, tim_on=True), LARGE) == reasons
    assert build_check(ContextConfig(**fields, tim_on=False, tim_g1=5, init_epoch=3), LARGE) == 0
    assert build_check(ContextConfig(**fields, tim_on=True), SMALL) == reasons
    without = ALL_FEATURES - {FEATURE_TIMING}
    assert build_check(ContextConfig(**fields, tim_on=True), LARGE, without) == reasons | REASON_RELEASE
    model = FmModel("small")
    model.configure(6, ContextConfig(**fields, tim_on=True))
    value = model.read(ctx_addr(6, STATUS))[0]
    assert value & 0x1FF00 == reasons and bool(model.read(ctx_addr(6, ERR))[0] & 1) == bool(reasons)
    assert (model.contexts[6].frozen is None) == bool(reasons)


def test_timing_registers():
    from fm_model import INIT_DRIFT, INIT_EPOCH, TIMING, TIMING_GAIN, REG_BUILD1
    assert (TIMING, TIMING_GAIN, INIT_EPOCH, INIT_DRIFT) == (0x038, 0x03C, 0x060, 0x064)
    for build in ("large", "small"):
        assert FmModel(build).read(REG_BUILD1)[0] >> 25 & 1
    plain = ContextConfig()
    assert not {TIMING, TIMING_GAIN, INIT_EPOCH, INIT_DRIFT} & {o for o, _ in plain.words()}
    cfg = ContextConfig(tim_on=True, tim_g1=0xFFFF, tim_g2=0x1234, init_epoch=-(1 << 23),
                        init_drift=-1)
    words = dict(cfg.words())
    assert words[TIMING] == 1 and words[TIMING_GAIN] == 0x1234FFFF
    assert words[INIT_EPOCH] == 0x800000 and words[INIT_DRIFT] == 0xFFFFFF
    assert dict(ContextConfig(init_epoch=5).words())[TIMING] == 0
    model = FmModel("large")
    for offset, value in cfg.words():
        model.write(ctx_addr(0, offset), value)
    assert ContextConfig.from_words(model.contexts[0].pending) == cfg
    model.write(ctx_addr(0, TIMING), 0xFFFFFFFF)
    model.write(ctx_addr(0, INIT_EPOCH), 0xFFFFFFFF)
    assert model.read(ctx_addr(0, TIMING))[0] == 1 and model.read(ctx_addr(0, INIT_EPOCH))[0] == 0xFFFFFF
    model.write(ctx_addr(0, CTRL), 4)
    assert model.write(ctx_addr(0, INIT_DRIFT), 0) == SLVERR
