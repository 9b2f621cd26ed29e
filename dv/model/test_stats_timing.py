"""Checks of the floating-point timing epoch, its drifting channel and its workload."""

from __future__ import annotations

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import channels as ch  # noqa: E402
import gen_cases  # noqa: E402
import stats  # noqa: E402
from fm_float import EPOCH_LIMIT, EPOCH_ONE, FLOAT_ARITH  # noqa: E402
from fm_model import EST_FIXED, EST_LMS, INT_ARITH  # noqa: E402


def quadratic_window(c2, c1, c0):
    """Seven samples s(2j - 1) .. s(2j + 5) of a quadratic in the epoch, whose sample at
    τ = 0 is s(2j + 2)"""
    position = np.arange(7) - 3.0
    return c2 * position ** 2 + c1 * position + c0


# Interpolator
def test_interpolator_is_exact_at_integer_points():
    rng = np.random.default_rng(11)
    window_re = rng.integers(-2048, 2048, (5, 7)).astype(float)
    window_im = rng.integers(-2048, 2048, (5, 7)).astype(float)
    for whole in (-2, -1, 0, 1):
        tau = np.full((5, 3), whole * EPOCH_ONE, dtype=float)
        r_re, r_im, slope_re, slope_im = FLOAT_ARITH.tim_interp(window_re, window_im, tau)
        here = 3 + whole
        assert np.array_equal(r_re, np.repeat(window_re[:, here: here + 1], 3, axis=1))
        assert np.array_equal(r_im, np.repeat(window_im[:, here: here + 1], 3, axis=1))
        # r' is twice the derivative, the central difference at an integer point
        difference = window_re[:, here + 1] - window_re[:, here - 1]
        assert np.array_equal(slope_re, np.repeat(difference[:, None], 3, axis=1))
        difference = window_im[:, here + 1] - window_im[:, here - 1]
        assert np.array_equal(slope_im, np.repeat(difference[:, None], 3, axis=1))


def test_interpolator_reproduces_quadratics():
    c2, c1, c0 = 0.7, -3.0, 5.0
    window = quadratic_window(c2, c1, c0)[None, :]
    epochs = np.array([[-2.0, -1.5, -0.3, 0.0, 0.25, 0.999, 1.5, 1.9999]])
    r_re, r_im, slope_re, slope_im = FLOAT_ARITH.tim_interp(window, 2 * window,
                                                               epochs * EPOCH_ONE)
    assert np.allclose(r_re, c2 * epochs ** 2 + c1 * epochs + c0, atol=1e-12)
    assert np.allclose(r_im, 2 * r_re, atol=1e-12)
    assert np.allclose(slope_re, 2 * (2 * c2 * epochs + c1), atol=1e-12)
    assert np.allclose(slope_im, 2 * slope_re, atol=1e-12)


def test_interpolator_is_a_cubic_between_points():
    """Halfway between two samples the four-point cubic weighs them -1/16, 9/16, 9/16, -1/16"""
    window = np.array([[0.0, 0.0, 16.0, 0.0, 0.0, 0.0, 0.0]])
    r_re, _, _, _ = FLOAT_ARITH.tim_interp(window, window,
                                              np.array([[-1.5, -0.5, 0.5]]) * EPOCH_ONE)
    assert np.allclose(r_re, [[9.0, 9.0, -1.0]])


# Loop arithmetic
def test_prediction_applies_drift_then_proportional_step():
    tau = np.array([1000.0, -5000.0])
    drift = np.array([300.0, 0.0])
    phi = np.array([8.0, -2.0])
    new_tau, new_drift, clamped = FLOAT_ARITH.tim_predict(tau, drift, phi, 362, 1851)
    assert np.allclose(new_drift, drift - 1851 * phi / 256)
    assert np.allclose(new_tau, tau + new_drift - 362 * phi)
    assert not clamped.any()


def test_prediction_clamps_at_two_samples():
    tau = np.array([EPOCH_LIMIT - 10.0, -EPOCH_LIMIT + 10.0])
    drift = np.array([100.0, -100.0])
    new_tau, _, clamped = FLOAT_ARITH.tim_predict(tau, drift, np.zeros(2), 362, 1851)
    assert list(new_tau) == [EPOCH_LIMIT - 1, -EPOCH_LIMIT]
    assert clamped.all()


def test_detector_has_the_scale_of_the_specification():
    """An error of ε = 4·d·Δτ against a slope r' = 2·d gives φ = 2·|d|²·Δτ"""
    slope = np.array([3.0 + 4.0j])
    error = 4 * (slope / 2) * 0.25
    phi = FLOAT_ARITH.tim_detector(error.real, error.imag, slope.real, slope.imag)
    assert np.allclose(phi, 2 * abs(slope / 2) ** 2 * 0.25)


# Drifting channel
def test_drifting_channel_puts_each_pulse_on_its_epoch():
    """A single path of one symbol, sampled where the epoch says, gives the point itself"""
    labels = [0] * 20 + [1] + [0] * 20
    points = ch.symbols(2, labels)
    epoch, drift = 0.4, 0.01
    spaced = ch.drifting_multipath(2, labels, [(0.0, 1.0)], epoch, drift)
    ones = ch.drifting_multipath(2, [0] * 41, [(0.0, 1.0)], epoch, drift)
    pulse = spaced - ones
    times = (np.arange(len(pulse)) - epoch) / (2 + drift)
    # Pulses reach over the symbols within 8 of the sampling time
    near = np.abs(np.floor(times) - 20) <= 8
    assert np.allclose(pulse[near], (points[20] - points[19]) * ch.raised_cosine(times[near] - 20))
    assert np.all(pulse[~near] == 0)
    # Symbol j peaks at sample 2j + ε_0 + δ·j, here exactly sample 41
    peak = ch.drifting_multipath(2, labels, [(0.0, 1.0)], 0.8, 0.01)
    peak = peak - ch.drifting_multipath(2, [0] * 41, [(0.0, 1.0)], 0.8, 0.01)
    assert np.isclose(peak[41], points[20] - points[19])
    assert abs(peak[40]) < 0.9 * abs(peak[41]) and abs(peak[42]) < 0.9 * abs(peak[41])


# Floating-point loop in the engine
def clean_bursts(start, drift, n_symbols=300, seed=5, est=EST_FIXED):
    """Noiseless bursts of the timing workload with the given start epochs and drifts. The
    estimator is fixed by default, so that the taps cannot take up part of the offset."""
    cfg = stats.timing_cfg()
    cfg.est = est
    rng = np.random.default_rng(seed)
    half = np.zeros((len(start), 2 * n_symbols), dtype=complex)
    taps = np.zeros((len(start), 8, 2), dtype=np.int64)
    labels = np.zeros((len(start), n_symbols), dtype=np.int64)
    for b in range(len(start)):
        _, labels[b] = gen_cases.make_labels(cfg, n_symbols, rng)
        gains = np.array(ch.DECAYING_STDS) * np.exp(2j * np.pi * rng.random(3))
        half[b] = ch.drifting_samples(2, labels[b], list(enumerate(gains)), start[b], drift[b],
                                      None, rng)
        taps[b, :3] = [gen_cases.q13(gain) for gain in gains]
    epoch = np.asarray(start)[:, None] + np.asarray(drift)[:, None] * np.arange(n_symbols + 1)
    return cfg, labels, half, taps, epoch


def best_track(arith, cfg, half, taps, start_epoch):
    """Decisions and the best survivor's epoch and drift after every step, in T/2 samples"""
    n_bursts, n_symbols = half.shape[0], half.shape[1] // 2
    tau = np.zeros((n_bursts, n_symbols))
    drift = np.zeros((n_bursts, n_symbols))
    rows = np.arange(n_bursts)

    def trace(engine, j):
        best = engine.best_state[-1]
        tau[:, j] = engine.tau[rows, best] / EPOCH_ONE
        drift[:, j] = engine.drift[rows, best] / EPOCH_ONE

    decided, _ = stats.timing_run(arith, cfg, half, taps, start_epoch, trace)
    return decided, tau, drift


def test_float_loop_acquires_a_fixed_offset():
    start = np.array([0.8, -0.7, 0.45])
    cfg, labels, half, taps, epoch = clean_bursts(start, np.zeros(3))
    decided, tau, _ = best_track(FLOAT_ARITH, cfg, half, taps, np.zeros(3, dtype=np.int64))
    # τ stored by step j is the epoch of step j + 1
    error = tau - epoch[:, 1:]
    assert np.all(np.abs(error[:, 0]) > 0.4)
    assert np.all(np.abs(error[:, 150:]) < 0.05)
    assert np.array_equal(decided[:, 100:], labels[:, 100: 300 - cfg.tail_len])


def test_float_loop_acquires_a_drift():
    drift = np.array([0.002, -0.0015, 0.001])
    start = np.array([0.3, 0.1, -0.5])
    cfg, labels, half, taps, epoch = clean_bursts(start, drift)
    decided, tau, found = best_track(FLOAT_ARITH, cfg, half, taps, stats.epoch_word(start))
    assert np.all(np.abs(tau[:, 200:] - epoch[:, 201:]) < 0.05)
    assert np.all(np.abs(found[:, 250:].mean(axis=1) - drift) < 0.2 * np.abs(drift))
    assert np.array_equal(decided, labels[:, : 300 - cfg.tail_len])


def test_models_agree_on_a_short_clean_burst():
    start = np.array([0.6, -0.3])
    drift = np.array([0.0015, -0.002])
    cfg, labels, half, taps, epoch = clean_bursts(start, drift, n_symbols=120, seed=9,
                                                  est=EST_LMS)
    runs = {name: best_track(arith, cfg, half, taps, stats.epoch_word(start))
            for name, arith in (("exact", INT_ARITH), ("float", FLOAT_ARITH))}
    assert np.array_equal(runs["exact"][0], runs["float"][0])
    assert np.array_equal(runs["exact"][0], labels[:, : 120 - cfg.tail_len])
    assert np.max(np.abs(runs["exact"][1] - runs["float"][1])) < 0.02
    # The drift of either model moves by up to about 5e-4 in one step on this burst, from the
    # data pattern alone
    assert np.max(np.abs(runs["exact"][2] - runs["float"][2])) < 4e-4
