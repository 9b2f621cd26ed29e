"""Floating-point variant of the Fennimore-MLSE recursion.

Every quantity keeps the scale of its fixed-point counterpart (y' and e in quarter units,
taps with 1.0 at 8192, phase in 2^24 per turn, epochs in 2^22 per T/2 sample), but
nothing is rounded, saturated or wrapped, and the rotation uses exact trigonometry.
Decisions and the traceback are those of fm_model.Engine, so the two models differ only
in arithmetic.
"""

from __future__ import annotations

import numpy as np

from fm_model import (BUILDS, Build, ContextConfig, Engine, STEP_DATA, STEP_TAIL, STEP_TRAIN,
                      KNOWN_TAIL_BASE, BLOCK_LEN, timing_window)


class FloatArith:
    exact = False
    dtype = np.float64

    def rotate(self, r_re, r_im, theta):
        angle = 2 * np.pi * theta / (1 << 24)
        c, s = np.cos(angle), np.sin(angle)
        return 4 * (r_re * c + r_im * s), 4 * (r_im * c - r_re * s)

    def error(self, y, isi, f0a):
        return (y * 2048 - isi - f0a) / 2048

    def branch_metric(self, e_re, e_im, bm_shift):
        return (e_re * e_re + e_im * e_im) / (1 << bm_shift)

    def metric_sum(self, errors, bm_shift):
        return sum(e_re * e_re + e_im * e_im for e_re, e_im in errors) / (1 << bm_shift)

    def tap_step(self, f, mu, prod):
        return f + mu * prod / (1 << 14), np.zeros(np.shape(f), dtype=bool)

    def detector(self, y_re, y_im, s_re, s_im):
        return (y_im * s_re - y_re * s_im) / 64

    def detector_sum(self, terms):
        return sum(y_im * s_re - y_re * s_im for y_re, y_im, s_re, s_im in terms) / 64

    def phase_step(self, theta, omega, phi, g1, g2):
        return theta + omega + g1 * phi / 4, omega + g2 * phi / 1024

    def add_metric(self, metric, bm):
        return metric + bm

    def forget_factor(self, forget):
        return forget / (1 << 16)

    def rls_update(self, p_re, p_im, f_re, f_im, a_re, a_im, active, e_re, e_im, forget, w):
        p_re, p_im, k_re, k_im, hit = self.rls_gain(p_re, p_im, a_re, a_im, active, forget, w)
        f_re, f_im, _ = self.rls_taps(f_re, f_im, k_re, k_im, active, e_re, e_im)
        return p_re, p_im, f_re, f_im, hit

    def rls_gain(self, p_re, p_im, a_re, a_im, active, forget, w):
        """P in stored units and the gain k as a plain number"""
        p = (p_re + 1j * p_im) / 2.0 ** 36
        a = a_re + 1j * a_im
        u = np.einsum("bsij,bsj->bsi", p, a)
        d = w + np.real(np.sum(np.conj(a) * u, axis=2))
        k = np.where(active, u / d[..., None], 0)
        update = active[:, None] & active[None, :]
        p = np.where(update, (p - k[..., :, None] * np.conj(u[..., None, :])) / w, p)
        p = p * 2.0 ** 36
        return p.real, p.imag, k.real, k.imag, np.zeros(np.shape(d), dtype=bool)

    def rls_taps(self, f_re, f_im, k_re, k_im, active, e_re, e_im):
        f = (f_re + 1j * f_im) / 8192
        e = (e_re + 1j * e_im) / 4
        f = np.where(active, f + e[..., None] * np.conj(k_re + 1j * k_im), f) * 8192
        return f.real, f.imag, np.zeros(np.shape(e_re), dtype=bool)

    def ff_sum(self, b_re, b_im, x_re, x_im):
        return ((b_re * x_re - b_im * x_im).sum(axis=-1),
                (b_re * x_im + b_im * x_re).sum(axis=-1))

    def ff_output(self, b_re, b_im, x_re, x_im):
        p_re, p_im = self.ff_sum(b_re, b_im, x_re, x_im)
        return p_re / (1 << 14), p_im / (1 << 14), np.zeros(np.shape(p_re), dtype=bool)

    def ff_lag(self, next_re, next_im, x_re, x_im):
        return ((next_re * x_re + next_im * x_im).sum(axis=-1) / 256,
                (next_im * x_re - next_re * x_im).sum(axis=-1) / 256)

    def ff_error(self, e_re, e_im, theta):
        angle = 2 * np.pi * theta / (1 << 24)
        c, s = np.cos(angle), np.sin(angle)
        return e_re * c - e_im * s, e_im * c + e_re * s

    def ff_tap_step(self, b_re, b_im, alpha, eps_re, eps_im, x_re, x_im):
        eps_re, eps_im = eps_re[..., None], eps_im[..., None]
        out_re = b_re - alpha * (eps_re * x_re + eps_im * x_im) / (1 << 16)
        out_im = b_im - alpha * (eps_im * x_re - eps_re * x_im) / (1 << 16)
        return out_re, out_im, np.zeros(np.shape(out_re)[:-1], dtype=bool)

    def ff_lookahead(self, p_re, p_im, alpha, eps_re, eps_im, c_re, c_im):
        z_re = (p_re * 256 - alpha * (eps_re * c_re - eps_im * c_im)) / (1 << 22)
        z_im = (p_im * 256 - alpha * (eps_re * c_im + eps_im * c_re)) / (1 << 22)
        return z_re, z_im, np.zeros(np.shape(z_re), dtype=bool)

    # Timing epoch, with τ and δ in units of 2^-22 T/2 samples
    def tim_drift(self, drift, phi, g2):
        out = drift - g2 * phi / 256
        return out, np.zeros(np.shape(out), dtype=bool)

    def tim_predict(self, tau, drift, phi, g1, g2):
        drift_new, _ = self.tim_drift(drift, phi, g2)
        raw = tau + drift_new - g1 * phi
        tau_new = np.clip(raw, -EPOCH_LIMIT, EPOCH_LIMIT - 1)
        return tau_new, drift_new, tau_new != raw

    def tim_interp(self, w_re, w_im, tau):
        """Sample and derivative at epoch tau (batch, S) from the seven samples
        s(2j - 1) .. s(2j + 5) of each burst (batch, 7)"""
        whole = np.floor(tau / EPOCH_ONE)
        mu = tau / EPOCH_ONE - whole
        first = (whole + 2).astype(np.int64)
        out = []
        for window in (w_re, w_im):
            window = np.asarray(window, dtype=np.float64)
            x = [np.take_along_axis(window, first + m, axis=1) for m in range(4)]
            a3, a2, a1, a0 = catmull_rom(*x)
            out.append((a0 + mu * (a1 + mu * (a2 + mu * a3))) / 2)
            out.append(a1 + mu * (2 * a2 + 3 * a3 * mu))
        return out[0], out[2], out[1], out[3]

    def tim_detector(self, eps_re, eps_im, d_re, d_im):
        return (eps_re * d_re + eps_im * d_im) / 4

    def tim_detector_sum(self, terms):
        return sum(eps_re * d_re + eps_im * d_im for eps_re, eps_im, d_re, d_im in terms) / 4

    def relative(self, value, ref):
        return value - ref

    def delta(self, c_ru, c_win):
        return c_ru - c_win


FLOAT_ARITH = FloatArith()

# Epoch unit and range, 22 fraction bits of a T/2 sample and τ from -2 up to 2
EPOCH_ONE = 1 << 22
EPOCH_LIMIT = 1 << 23


def catmull_rom(before, here, after, later):
    """Coefficients a_3 .. a_0 of the four-point cubic, twice the usual ones, from the
    samples at -1, 0, 1 and 2"""
    return (-before + 3 * here - 3 * after + later,
            2 * before - 5 * here + 4 * after - later,
            after - before,
            2 * here)


def float_engine(build: str | Build, cfg: ContextConfig, batch: int, init_taps, init_theta,
                 init_omega, **options) -> Engine:
    build = BUILDS[build] if isinstance(build, str) else build
    return Engine(build, cfg, batch, init_taps, init_theta, init_omega, arith=FLOAT_ARITH,
                  **options)


def half_regressor(half: np.ndarray, j: int, taps: int):
    """x_j of a batch of T/2 bursts (batch, 2N) as (re, im); samples past the burst read 0"""
    index = 2 * j + 1 - np.arange(taps)
    inside = (index >= 0) & (index < half.shape[1])
    values = half[:, np.clip(index, 0, half.shape[1] - 1)] * inside
    return values.real.astype(np.int64), values.imag.astype(np.int64)


def decode_batch(engine: Engine, samples: np.ndarray, keep_trace=None) -> np.ndarray:
    """Run whole bursts through an engine of either kind.

    samples holds symbol-spaced samples (B, N), or T/2 samples (B, 2N) for a context in a
    filter mode or with the timing epoch, whose engine must have been built with x0 or the
    INIT window from them. A two-antenna context takes samples (B, 2, N) or (B, 2, 2N),
    antenna 0 first. Returns the decided labels of the DATA symbols
    (B, N - pre_len - tail_len), using the same block traceback as the block.
    keep_trace(engine, j) is called after every step.
    """
    cfg = engine.cfg
    second = None
    if cfg.two_antennas:
        samples, second = samples[:, 0], samples[:, 1]
    filtered = cfg.ff_mode != 0
    half = filtered or cfg.tim_on
    n_symbols = samples.shape[1] // 2 if half else samples.shape[1]
    for j in range(n_symbols):
        if j >= n_symbols - cfg.tail_len:
            kind, known = STEP_TAIL, cfg.known[KNOWN_TAIL_BASE + j - (n_symbols - cfg.tail_len)]
        elif j < cfg.pre_len:
            kind, known = STEP_TRAIN, cfg.known[j]
        else:
            kind, known = STEP_DATA, 0
        if filtered:
            ant1 = None if second is None else (half_regressor(second, j, cfg.ff_taps),
                                                half_regressor(second, j + 1, cfg.ff_taps))
            engine.step(0, 0, kind, known, half_regressor(samples, j, cfg.ff_taps),
                        half_regressor(samples, j + 1, cfg.ff_taps), ant1=ant1)
        elif cfg.tim_on:
            ant1 = None if second is None else timing_window(second.real, second.imag, j)
            engine.step(0, 0, kind, known, window=timing_window(samples.real, samples.imag, j),
                        ant1=ant1)
        else:
            kind_of = (lambda v: v.astype(np.int64)) if engine.arith.exact else (lambda v: v)
            ant1 = None if second is None else (kind_of(second[:, j].real),
                                                kind_of(second[:, j].imag))
            engine.step(kind_of(samples[:, j].real), kind_of(samples[:, j].imag), kind, known,
                        ant1=ant1)
        if keep_trace is not None:
            keep_trace(engine, j)
    end = n_symbols - cfg.tail_len
    out = []
    first = cfg.pre_len
    while first < end:
        last = min(first + BLOCK_LEN - 1, end - 1)
        start = min(last + max(cfg.tb_depth, cfg.sova_win - 1), n_symbols - 1)
        out.append(engine.traceback(start, first, engine.best_state[start])[:, : last - first + 1])
        first += BLOCK_LEN
    return np.concatenate(out, axis=1) if out else np.zeros((engine.batch, 0), dtype=np.int64)
