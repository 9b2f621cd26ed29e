"""Checks of the floating-point timing epoch, its drifting channel and its workload."""

from __future__ import annotations

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import channels as ch  # noqa: E402
from fm_float import EPOCH_LIMIT, EPOCH_ONE, FLOAT_ARITH  # noqa: E402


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
        r_re, r_im, slope_re, slope_im = FLOAT_ARITH.timing_sample(window_re, window_im, tau)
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
    r_re, r_im, slope_re, slope_im = FLOAT_ARITH.timing_sample(window, 2 * window,
                                                               epochs * EPOCH_ONE)
    assert np.allclose(r_re, c2 * epochs ** 2 + c1 * epochs + c0, atol=1e-12)
    assert np.allclose(r_im, 2 * r_re, atol=1e-12)
    assert np.allclose(slope_re, 2 * (2 * c2 * epochs + c1), atol=1e-12)
    assert np.allclose(slope_im, 2 * slope_re, atol=1e-12)


def test_interpolator_is_a_cubic_between_points():
    """Halfway between two samples the four-point cubic weighs them -1/16, 9/16, 9/16, -1/16"""
    window = np.array([[0.0, 0.0, 16.0, 0.0, 0.0, 0.0, 0.0]])
    r_re, _, _, _ = FLOAT_ARITH.timing_sample(window, window,
                                              np.array([[-1.5, -0.5, 0.5]]) * EPOCH_ONE)
    assert np.allclose(r_re, [[9.0, 9.0, -1.0]])


# Loop arithmetic
def test_prediction_applies_drift_then_proportional_step():
    tau = np.array([1000.0, -5000.0])
    drift = np.array([300.0, 0.0])
    phi = np.array([8.0, -2.0])
    new_tau, new_drift, clamped = FLOAT_ARITH.timing_predict(tau, drift, phi, 362, 1851)
    assert np.allclose(new_drift, drift - 1851 * phi / 256)
    assert np.allclose(new_tau, tau + new_drift - 362 * phi)
    assert not clamped.any()


def test_prediction_clamps_at_two_samples():
    tau = np.array([EPOCH_LIMIT - 10.0, -EPOCH_LIMIT + 10.0])
    drift = np.array([100.0, -100.0])
    new_tau, _, clamped = FLOAT_ARITH.timing_predict(tau, drift, np.zeros(2), 362, 1851)
    assert list(new_tau) == [EPOCH_LIMIT - 1, -EPOCH_LIMIT]
    assert clamped.all()


def test_detector_has_the_scale_of_the_specification():
    """An error of ε = 4·d·Δτ against a slope r' = 2·d gives φ = 2·|d|²·Δτ"""
    slope = np.array([3.0 + 4.0j])
    error = 4 * (slope / 2) * 0.25
    phi = FLOAT_ARITH.timing_detector(error.real, error.imag, slope.real, slope.imag)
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
