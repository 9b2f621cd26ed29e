#!/usr/bin/env python3
"""Statistical targets of the requirements, measured on the bit-exact and floating-point models.

Acquisition figures need the estimator state after every step, which the status beats
do not carry, so they are model-level figures. Exits non-zero on a miss or on a figure
that could not be measured.
"""

from __future__ import annotations

import argparse
import sys
import time
from dataclasses import dataclass

import numpy as np

import channels as ch
from fm_float import FLOAT_ARITH, decode_batch
from fm_model import (EST_FIXED, EST_LMS, INT_ARITH, LARGE, ContextConfig, Engine)
from gen_cases import TCM4_SUBSET, encode, g1_word, mu_word, phase_word, q13

SER_TARGET = 1e-3
SER_GAP_DB = 0.3
ACQUISITION_MARGIN = 1.2
PHASE_OFFSET = np.deg2rad(60)


@dataclass
class Figure:
    name: str
    value: str
    target: str
    passed: bool | None  # None when it could not be measured


def batch_samples(clean: np.ndarray, std: float, rng: np.random.Generator) -> np.ndarray:
    """Symbol-spaced samples in the 12-bit input format; the odd T/2 samples are unused"""
    return ch.quantize(ch.add_noise(clean, std, rng))


def run_engine(arith, cfg, samples, init_taps, init_theta, trace=None):
    engine = Engine(LARGE, cfg, samples.shape[0], init_taps, init_theta, 0, arith=arith)
    return decode_batch(engine, samples, trace), engine


# SER setups
def tcm_setup(n_bursts: int, n_symbols: int, rng: np.random.Generator):
    cfg = ContextConfig(m_log=3, n=2, k=1, z=2, nu=2, l=0, est=EST_FIXED, g1=g1_word(0.2),
                        pre_len=0, tail_len=2, tb_depth=32, bm_shift=3)
    cfg.subset[:8] = TCM4_SUBSET
    labels = np.zeros((n_bursts, n_symbols), dtype=np.int64)
    clean = np.zeros((n_bursts, n_symbols), dtype=complex)
    start = np.zeros(n_bursts, dtype=np.int64)
    for b in range(n_bursts):
        x = list(rng.integers(0, 2, n_symbols - 2)) + [0, 0]
        p = list(rng.integers(0, 2, n_symbols))
        labels[b] = encode(cfg, [int(v) for v in x], [int(v) for v in p])
        phase = ch.wiener_phase(n_symbols, rng, start=rng.uniform(-np.pi, np.pi))
        clean[b] = ch.symbols(3, labels[b]) * np.exp(1j * phase)
        start[b] = phase_word(phase[0])
    taps = np.tile(np.array([(8192, 0)] + [(0, 0)] * 7), (n_bursts, 1, 1))
    return cfg, labels, clean, taps, start, 1.0


def dfse_setup(n_bursts: int, n_symbols: int, rng: np.random.Generator):
    cfg = ContextConfig(m_log=2, n=2, k=2, z=2, l=2, est=EST_LMS, mu=mu_word(0.125), pre_len=0,
                        tail_len=1, tb_depth=32, bm_shift=3)
    labels = rng.integers(0, 4, (n_bursts, n_symbols))
    labels[:, -1] = 0
    clean = np.zeros((n_bursts, n_symbols), dtype=complex)
    taps = np.zeros((n_bursts, 8, 2), dtype=np.int64)
    for b in range(n_bursts):
        fading = ch.rayleigh_taps(n_symbols, ch.DECAYING_STDS, ch.DOPPLER_SLOW, rng, warmup=3000)
        clean[b] = ch.channel_output(2, labels[b], fading)
        for i in range(3):
            taps[b, i] = q13(fading[0, i])
    return cfg, labels, clean, taps, np.zeros(n_bursts, dtype=np.int64), 1.0


def ser_point(setup, es_n0_db, n_bursts, n_symbols, seed):
    rng = np.random.default_rng(seed)
    cfg, labels, clean, taps, start, energy = setup(n_bursts, n_symbols, rng)
    std = ch.noise_std(cfg.m_log, es_n0_db, energy)
    samples = batch_samples(clean, std, rng)
    data = labels[:, cfg.pre_len: n_symbols - cfg.tail_len]
    out = {}
    for name, arith in (("exact", INT_ARITH), ("float", FLOAT_ARITH)):
        decided, _ = run_engine(arith, cfg, samples, taps, start)
        out[name] = (int(np.sum(decided != data)), data.size)
    return out


def crossing(snrs, sers, target):
    """Es/N0 where the SER curve crosses the target, interpolating log10(SER) in dB"""
    for i in range(len(snrs) - 1):
        a, b = sers[i], sers[i + 1]
        if a >= target > b and b > 0:
            la, lb, lt = np.log10(a), np.log10(b), np.log10(target)
            return snrs[i] + (snrs[i + 1] - snrs[i]) * (la - lt) / (la - lb)
    return None


def ser_figure(name, setup, snrs, n_bursts, n_symbols, seed) -> Figure:
    exact, floating = [], []
    for i, snr in enumerate(snrs):
        point = ser_point(setup, snr, n_bursts, n_symbols, seed + i)
        exact.append(point["exact"][0] / point["exact"][1])
        floating.append(point["float"][0] / point["float"][1])
        print(f"  {name} Es/N0 {snr:5.1f} dB: SER exact {exact[-1]:.2e}, float {floating[-1]:.2e}"
              f" ({point['exact'][1]} symbols)", flush=True)
    at_exact = crossing(snrs, exact, SER_TARGET)
    at_float = crossing(snrs, floating, SER_TARGET)
    target = f"bit-exact within {SER_GAP_DB} dB of float at SER {SER_TARGET:g}"
    if at_exact is None or at_float is None:
        return Figure(name, "SER 1e-3 not bracketed by the Es/N0 grid", target, None)
    gap = at_exact - at_float
    value = f"float {at_float:.2f} dB, bit-exact {at_exact:.2f} dB, gap {gap:+.2f} dB"
    return Figure(name, value, target, bool(gap <= SER_GAP_DB))


# Acquisition
def phase_acquisition(n_bursts, n_symbols, seed) -> Figure:
    rng = np.random.default_rng(seed)
    cfg = ContextConfig(m_log=3, n=2, k=1, z=2, nu=2, l=0, est=EST_FIXED, blind=True,
                        g1=g1_word(0.1), pre_len=0, tail_len=0, tb_depth=32, bm_shift=3)
    cfg.subset[:8] = TCM4_SUBSET
    labels = np.zeros((n_bursts, n_symbols), dtype=np.int64)
    true_phase = np.zeros((n_bursts, n_symbols))
    for b in range(n_bursts):
        x = [int(v) for v in rng.integers(0, 2, n_symbols)]
        p = [int(v) for v in rng.integers(0, 2, n_symbols)]
        labels[b] = encode(cfg, x, p, start_state=int(rng.integers(0, 4)))
        true_phase[b] = ch.wiener_phase(n_symbols, rng, start=PHASE_OFFSET)
    clean = ch.symbols(3, labels.reshape(-1)).reshape(labels.shape) * np.exp(1j * true_phase)
    samples = batch_samples(clean, ch.noise_std(3, 15), rng)
    taps = np.tile(np.array([(8192, 0)] + [(0, 0)] * 7), (n_bursts, 1, 1))
    times = {}
    for name, arith in (("exact", INT_ARITH), ("float", FLOAT_ARITH)):
        error = np.zeros((n_bursts, n_symbols))

        def trace(engine, j):
            best = engine.best_state[-1]
            theta = engine.theta[np.arange(n_bursts), best] * 2 * np.pi / (1 << 24)
            error[:, j] = np.angle(np.exp(1j * (theta - true_phase[:, j])))

        run_engine(arith, cfg, samples, taps, np.zeros(n_bursts, dtype=np.int64), trace)
        inside = np.abs(error) < ch.PHASE_ACQUISITION_THRESHOLD
        acquired = inside.any(axis=1)
        first = np.where(acquired, np.argmax(inside, axis=1) + 1, n_symbols)
        times[name] = (float(first.mean()), float(acquired.mean()))
    return acquisition_figure("blind phase acquisition, 4-state TCM 8-PSK, 15 dB, step 0.1",
                              times, n_bursts)


def lms_acquisition(n_bursts, n_symbols, es_n0_db, seed) -> Figure:
    rng = np.random.default_rng(seed)
    cfg = ContextConfig(m_log=4, n=8, k=4, z=4, l=4, est=EST_LMS, blind=True, mu=mu_word(0.01),
                        pre_len=0, tail_len=0, tb_depth=32, bm_shift=4)
    true = np.array(ch.ACQUISITION_TAPS)
    labels = rng.integers(0, 16, (n_bursts, n_symbols))
    clean = np.zeros((n_bursts, n_symbols), dtype=complex)
    for b in range(n_bursts):
        prefix = [int(v) for v in rng.integers(0, 16, 4)]
        clean[b] = ch.channel_output(4, labels[b], ch.static_taps(n_symbols, true), prefix)
    energy = float(np.sum(true ** 2))
    samples = batch_samples(clean, ch.noise_std(4, es_n0_db, energy), rng)
    start = np.zeros((8, 2), dtype=np.int64)
    start[2] = (8192, 0)
    times = {}
    for name, arith in (("exact", INT_ARITH), ("float", FLOAT_ARITH)):
        mse = np.zeros((n_bursts, n_symbols))

        def trace(engine, j):
            best = engine.best_state[-1]
            rows = np.arange(n_bursts)
            f = (engine.f_re[rows, best, :5] + 1j * engine.f_im[rows, best, :5]) / 8192
            mse[:, j] = np.sum(np.abs(f - true) ** 2, axis=1)

        run_engine(arith, cfg, samples, np.tile(start, (n_bursts, 1, 1)),
                   np.zeros(n_bursts, dtype=np.int64), trace)
        inside = mse < ch.ACQUISITION_MSE
        acquired = inside.any(axis=1)
        first = np.where(acquired, np.argmax(inside, axis=1) + 1, n_symbols)
        times[name] = (float(first.mean()), float(acquired.mean()))
    return acquisition_figure(f"LMS acquisition, 16-QAM DFSE K=2, {es_n0_db:g} dB, step 0.01",
                              times, n_bursts)


def acquisition_figure(name, times, n_bursts) -> Figure:
    exact, floating = times["exact"], times["float"]
    value = (f"float {floating[0]:.1f} symbols ({100 * floating[1]:.0f}% acquired), bit-exact "
             f"{exact[0]:.1f} symbols ({100 * exact[1]:.0f}% acquired), {n_bursts} bursts")
    target = f"bit-exact mean at most {ACQUISITION_MARGIN:.1f} x float"
    if floating[1] == 0:
        return Figure(name, value + ", float model never acquired", target, None)
    return Figure(name, value, target, bool(exact[0] <= ACQUISITION_MARGIN * floating[0]))


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--quick", action="store_true", help="fewer bursts, a few minutes")
    args = parser.parse_args()
    quick = args.quick
    started = time.time()
    figures = []
    jobs = [
        lambda: ser_figure("SER, 4-state TCM 8-PSK, Wiener phase 0.00125 rad^2, step 0.2",
                           tcm_setup, [6.0, 7.0, 8.0, 9.0, 10.0, 11.0],
                           200 if quick else 1000, 300, ch.SEED_WIENER_PHASE * 100),
        lambda: ser_figure("SER, 4-state DFSE QPSK, Rayleigh 3 taps, fD T 0.001, LMS 0.125",
                           dfse_setup, [16.0, 19.0, 22.0, 25.0, 28.0, 31.0],
                           1000 if quick else 5000, 61, ch.SEED_CHANNEL_B * 100),
        lambda: phase_acquisition(100, 600, ch.SEED_ACQUISITION * 100),
        lambda: lms_acquisition(10 if quick else 100, 3000 if quick else 5000, 30,
                                ch.SEED_ACQUISITION * 100 + 1),
    ]
    for job in jobs:
        try:
            figures.append(job())
        except Exception as error:  # a figure that cannot run is a miss
            figures.append(Figure(getattr(job, "__name__", "figure"), f"could not run: {error!r}", "", None))
        print(f"  ({time.time() - started:.0f} s)", flush=True)

    print()
    print(f"{'figure':<62} {'result'}")
    failed = False
    for fig in figures:
        verdict = {True: "PASS", False: "MISS", None: "NOT RUN"}[fig.passed]
        failed |= fig.passed is not True
        print(f"{verdict:<8} {fig.name}")
        print(f"         {fig.value}")
        print(f"         target: {fig.target}")
    print(f"mode: {'quick' if quick else 'full'}, {time.time() - started:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
