"""The two-antenna worked examples of the interface specification, on the reference model."""

from __future__ import annotations

import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parent))

from fm_model import (EST_LMS, EST_RLS, FF_BYPASS, FF_SHARED, FF_SURVIVOR, INT_ARITH,  # noqa: E402
                      LARGE, REASON_ANTENNAS, REASON_FILTER, RLS_TAPS, SMALL, ContextConfig,
                      build_check, forget_reciprocal, point, run_burst, sample_word)

# Values of the examples, as the specification prints them
EXAMPLE_Y = [(30, 50), (-63, 6)]
EXAMPLE_TAPS = [[(7373, 1229), (2458, -819)], [(-2458, 5734), (1638, 1638)]]
EXAMPLE_E = [(6, -8), (5, 6)]


def i64(*values):
    return tuple(np.int64(v) for v in values)


def cmul(a, b):
    return (a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0])


def example_errors():
    a, tail = point(2, 0), point(2, 2)
    errors = []
    for (f0, f1), y in zip(EXAMPLE_TAPS, EXAMPLE_Y):
        isi, f0a = cmul(f1, tail), cmul(f0, a)
        errors.append(tuple(int(INT_ARITH.error(*i64(y[c], isi[c], f0a[c]))) for c in range(2)))
    return errors


def test_branch_metric_sums_before_the_shift():
    errors = example_errors()
    assert errors == EXAMPLE_E
    assert int(INT_ARITH.metric_sum([i64(*e) for e in errors], 4)) == 10
    assert sum(int(INT_ARITH.branch_metric(*i64(*e), 4)) for e in errors) == 9


def test_lms_updates_each_antenna_with_its_own_error():
    a, tail = point(2, 0), point(2, 2)
    expected = [[(7372, 1221), (2459, -811)], [(-2451, 5735), (1631, 1637)]]
    for antenna, e in enumerate(example_errors()):
        for i, regressor in enumerate((a, tail)):
            prod = (e[0] * regressor[0] + e[1] * regressor[1], e[1] * regressor[0] - e[0] * regressor[1])
            new = tuple(int(INT_ARITH.tap_step(*i64(EXAMPLE_TAPS[antenna][i][c], 583, prod[c]))[0])
                        for c in range(2))
            assert new == expected[antenna][i]


def test_phase_detector_sums_before_its_rounding():
    terms = [i64(y[0], y[1], y[0] - e[0], y[1] - e[1]) for y, e in zip(EXAMPLE_Y, example_errors())]
    assert int(INT_ARITH.detector_sum(terms)) == -15
    assert [int(INT_ARITH.detector(*t)) for t in terms] == [-8, -6]


def test_timing_detector_sums_before_its_rounding():
    derivatives = [(-35, 14), (21, 9)]
    eps = [tuple(int(v) for v in INT_ARITH.ff_error(*i64(*e), np.int64(0))) for e in EXAMPLE_E]
    assert eps == EXAMPLE_E
    terms = [i64(*e, *d) for e, d in zip(eps, derivatives)]
    assert int(INT_ARITH.tim_detector_sum(terms)) == -41
    assert [int(INT_ARITH.tim_detector(*t)) for t in terms] == [-80, 40]


def test_rls_gain_is_shared_and_each_antenna_takes_its_error():
    forget = 0xF800
    p_re = np.zeros((1, 1, RLS_TAPS, RLS_TAPS), dtype=np.int64)
    p_re[0, 0, 0, 0] = p_re[0, 0, 1, 1] = 687_210_496
    p_im = np.zeros_like(p_re)
    a_re = np.array([[[24, -24, 0, 0]]], dtype=np.int64)
    a_im = np.zeros_like(a_re)
    active = np.array([True, True, False, False])
    _, _, k_re, k_im, _ = INT_ARITH.rls_gain(p_re, p_im, a_re, a_im, active, forget,
                                             forget_reciprocal(forget))
    assert k_re[0, 0].tolist() == [5_158_612, -5_158_612, 0, 0] and not k_im.any()
    taps = {0: ([8192, 0, 0, 0], [0, 0, 0, 0], (40, -12), [(9766, -472), (-1574, 472)]),
            1: ([4096, 0, 0, 0], [2048, 0, 0, 0], (-20, 32), [(3309, 3307), (787, -1259)])}
    for f_re, f_im, e, expected in taps.values():
        out_re, out_im, _ = INT_ARITH.rls_taps(np.array([[f_re]]), np.array([[f_im]]), k_re, k_im,
                                               active, np.array([[e[0]]]), np.array([[e[1]]]))
        assert list(zip(out_re[0, 0, :2].tolist(), out_im[0, 0, :2].tolist())) == expected


@pytest.mark.parametrize("build,l,mode,nf,reasons", [
    (LARGE, 3, FF_BYPASS, 0, 0),
    (LARGE, 4, FF_BYPASS, 0, REASON_ANTENNAS),
    (LARGE, 3, FF_SURVIVOR, 8, 0),
    (LARGE, 3, FF_SURVIVOR, 9, REASON_ANTENNAS),
    (LARGE, 3, FF_BYPASS, 16, 0),
    (LARGE, 3, FF_BYPASS, 17, REASON_FILTER),
    (SMALL, 1, FF_BYPASS, 0, 0),
    (SMALL, 2, FF_BYPASS, 0, REASON_ANTENNAS),
    (SMALL, 1, FF_SHARED, 4, 0),
    (SMALL, 1, FF_SHARED, 5, REASON_ANTENNAS),
])
def test_reason_17_examples(build, l, mode, nf, reasons):
    cfg = ContextConfig(m_log=2, n=2, k=1, z=1, l=l, est=EST_LMS, two_antennas=True,
                        ff_mode=mode, ff_taps=nf, tb_depth=16)
    assert build_check(cfg, build) == reasons


def test_rls_two_antennas_keeps_its_own_limit():
    cfg = ContextConfig(m_log=2, n=2, k=1, z=1, l=3, est=EST_RLS, forget=0xF000, two_antennas=True)
    assert build_check(cfg, LARGE) == 0


def test_input_beat_example():
    assert sample_word(3, -2, -1, 4) == 0x004FFFFFE003


def test_status_record_of_the_two_antenna_filter_example():
    """Large build, L = 2, filter mode 1 with N_f = 6: 27 beats in the documented order"""
    rng = np.random.default_rng(5)
    start = [(8000, 100), (500, -300), (-200, 90), (111, 222),
             (7000, -400), (-600, 250), (150, 60), (333, 444)]
    cfg = ContextConfig(m_log=2, n=2, k=2, z=2, l=2, est=EST_LMS, mu=600, two_antennas=True,
                        ff_mode=FF_SURVIVOR, ff_taps=6, ff_mu=200, tb_depth=16, bm_shift=5)
    cfg.init_taps = start
    samples = [tuple(int(v) for v in row) for row in rng.integers(-600, 600, (80, 4))]
    beats = run_burst(LARGE, cfg, samples)[2]
    status = [b for b in beats if b[1] == 1]
    assert len(status) == 27 and status[-1][2] == 1 and all(b[2] == 0 for b in status[:-1])
    words = [b[0] for b in status]
    assert words[6] == 111 | 222 << 16 and words[10] == 333 | 444 << 16
    assert words[17] == words[18] == words[25] == words[26] == 0
    assert any(words[11:17]) and any(words[19:25])


@pytest.mark.parametrize("build,taps_base,ff_base,unit", [(LARGE, 0x050, 0x0E0, 9), (SMALL, 0x048, 0x0D0, 5)])
def test_antenna_1_start_addresses(build, taps_base, ff_base, unit):
    """A short burst reports its INIT values: antenna 1's taps from INIT_TAPS at taps_base and
    its filter taps from FF_INIT_TAPS at ff_base, or the unit tap at entry unit"""
    from fm_model import CTX_BASE, CTX_SPAN, FmModel
    for ff_init in (True, False):
        model = FmModel(build.name)
        cfg = ContextConfig(m_log=2, n=2, k=1, z=1, l=1, est=EST_LMS, two_antennas=True,
                            ff_mode=FF_SHARED, ff_taps=3, ff_init=ff_init, pre_len=8, tail_len=2)
        cfg.init_taps = [(100 + i, -i) for i in range(8)]
        cfg.ff_init_taps = [(200 + i, i) for i in range(16)]
        writes = model.configure(2, cfg)
        assert all(bresp == 0 for _, _, bresp in writes)
        base = CTX_BASE + 2 * CTX_SPAN
        assert model.read(base + taps_base)[0] == ((100 + build.taps // 2) | (0x10000 - build.taps // 2) << 16)
        for i in range(6):
            model.beat(2, sample_word(i, -i, 2 * i, 3), i == 5)
        status = [b[0] for b in model.take_outputs(2) if b[1] == 1]
        assert status[0] >> 25 & 1
        assert status[3 + build.taps // 2] == model.read(base + taps_base)[0]
        filters = status[3 + build.taps: 3 + build.taps + build.ff_taps]
        if ff_init:
            assert filters[build.ff_taps // 2] == model.read(base + ff_base)[0] != 0
        else:
            assert filters[unit] == 16384 and filters[1] == 16384
            assert sum(1 for word in filters if word) == 2
