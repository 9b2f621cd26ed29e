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
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass

import numpy as np

import channels as ch
from fm_float import EPOCH_ONE, FLOAT_ARITH, decode_batch, float_engine, half_regressor
from fm_model import (BLOCK_LEN, EST_FIXED, EST_LMS, EST_RLS, INT_ARITH, LARGE, LLR_MAX,
                      STEP_DATA, STEP_TRAIN, ContextConfig, Engine, sova_reliability,
                      timing_window)
from gen_cases import (FF_PATHS, FF_TIMING, MULTIPATH5, RLS_DELTA, TCM4_SUBSET, blind_tcm4_bursts,
                       encode, ff_qpsk16, g1_word, invariant_rotations, make_labels, mu_word,
                       phase_word, q13)

SER_TARGET = 1e-3
SER_GAP_DB = 0.3
ACQUISITION_MARGIN = 1.2
# Long enough for every burst of the acquisition run to acquire in the floating-point model
LMS_ACQUISITION_SYMBOLS = 60000
# The slowest of 4,000 blind bursts on other seeds acquired after 2,716 symbols, and the
# figure wants the slowest float burst within half the burst
PHASE_ACQUISITION_SYMBOLS = 6000


@dataclass
class Figure:
    name: str
    value: str
    target: str
    passed: bool | None  # None when it could not be measured
    informative: bool = False  # printed for comparison, with no target of its own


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


# Two antennas
def ant2_dfse_setup(n_bursts: int, n_symbols: int, rng: np.random.Generator):
    """The DFSE workload on two independent Rayleigh channels, with bm_shift one higher.
    Antenna a's taps start at slot tap 4a."""
    cfg, _, _, _, _, energy = dfse_setup(0, n_symbols, rng)
    cfg.two_antennas, cfg.bm_shift = True, cfg.bm_shift + 1
    labels = rng.integers(0, 4, (n_bursts, n_symbols))
    labels[:, -1] = 0
    clean = np.zeros((n_bursts, 2, n_symbols), dtype=complex)
    taps = np.zeros((n_bursts, 8, 2), dtype=np.int64)
    for b in range(n_bursts):
        for a in range(2):
            fading = ch.rayleigh_taps(n_symbols, ch.DECAYING_STDS, ch.DOPPLER_SLOW, rng,
                                      warmup=3000)
            clean[b, a] = ch.channel_output(2, labels[b], fading)
            for i in range(3):
                taps[b, 4 * a + i] = q13(fading[0, i])
    return cfg, labels, clean, taps, np.zeros(n_bursts, dtype=np.int64), energy


def ant2_tcm_setup(n_bursts: int, n_symbols: int, rng: np.random.Generator):
    """The TCM workload on two antennas with one Wiener phase, bm_shift one higher and half
    the phase gain, because the summed detector has twice the slope"""
    cfg, labels, clean, _, start, energy = tcm_setup(n_bursts, n_symbols, rng)
    cfg.two_antennas, cfg.bm_shift, cfg.g1 = True, cfg.bm_shift + 1, g1_word(0.1)
    clean = np.repeat(clean[:, None, :], 2, axis=1)
    taps = np.tile(np.array([(8192, 0)] + [(0, 0)] * 3), (n_bursts, 2, 1))
    return cfg, labels, clean, taps, start, energy


def one_antenna(cfg):
    """The context that antenna 0 alone would use: bm_shift one lower and twice the phase
    gains, since the summed metric and detector have twice the scale of one antenna's"""
    out = cfg.copy()
    out.two_antennas, out.bm_shift = False, cfg.bm_shift - 1
    out.g1, out.g2 = 2 * cfg.g1, 2 * cfg.g2
    return out


def ant2_ser_point(setup, es_n0_db, n_bursts, n_symbols, seed):
    """Symbol errors of the two-antenna context in both models, and of antenna 0 alone in
    the bit-exact model"""
    rng = np.random.default_rng(seed)
    cfg, labels, clean, taps, start, energy = setup(n_bursts, n_symbols, rng)
    std = ch.noise_std(cfg.m_log, es_n0_db, energy)
    samples = batch_samples(clean, std, rng)
    data = labels[:, cfg.pre_len: n_symbols - cfg.tail_len]
    out = {}
    for name, arith in (("exact", INT_ARITH), ("float", FLOAT_ARITH)):
        decided, _ = run_engine(arith, cfg, samples, taps, start)
        out[name] = (int(np.sum(decided != data)), data.size)
    decided, _ = run_engine(INT_ARITH, one_antenna(cfg), samples[:, 0], taps, start)
    out["one"] = (int(np.sum(decided != data)), data.size)
    return out


def ant2_ser_figure(name, setup, snrs, n_bursts, n_symbols, seed) -> Figure:
    """The SER figure of two antennas, with the diversity gain over antenna 0 alone"""
    single, double = [], []

    def measure(*args):
        point = ant2_ser_point(*args)
        single.append(point["one"][0] / point["one"][1])
        double.append(point["exact"][0] / point["exact"][1])
        print(f"  {name} Es/N0 {args[1]:5.1f} dB: one antenna, SER exact {single[-1]:.2e}",
              flush=True)
        return point

    figure = ser_figure(name, setup, snrs, n_bursts, n_symbols, seed, measure)
    at_two, _ = crossing_fit(snrs, double, SER_TARGET)
    at_one, _ = crossing_fit(snrs, single, SER_TARGET)
    if at_one is None or at_two is None:
        figure.value += "; one antenna does not cross SER 1e-3 on this grid"
    else:
        figure.value += (f"; one antenna (bit-exact) {at_one:.2f} dB, diversity gain "
                         f"{at_one - at_two:.2f} dB per antenna Es/N0")
    return figure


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


def crossing_fit(snrs, sers, target, span=20.0):
    """Es/N0 where a least-squares line through log10(SER) of the points within a factor of
    span of the target crosses it. On a slow Rayleigh slope the points next to the target
    differ by less than their scatter, so interpolating between two of them is unstable."""
    used = [(snr, ser) for snr, ser in zip(snrs, sers) if target / span <= ser <= target * span]
    if len(used) < 2:
        return None, 0
    x = np.array([snr for snr, _ in used])
    y = np.log10([ser for _, ser in used])
    slope, offset = np.polyfit(x, y, 1)
    if slope >= 0:
        return None, len(used)
    return (np.log10(target) - offset) / slope, len(used)


def ser_figure(name, setup, snrs, n_bursts, n_symbols, seed, measure=ser_point) -> Figure:
    exact, floating = [], []
    for i, snr in enumerate(snrs):
        point = measure(setup, snr, n_bursts, n_symbols, seed + i)
        exact.append(point["exact"][0] / point["exact"][1])
        floating.append(point["float"][0] / point["float"][1])
        print(f"  {name} Es/N0 {snr:5.1f} dB: SER exact {exact[-1]:.2e}, float {floating[-1]:.2e}"
              f" ({point['exact'][0]} and {point['float'][0]} errors in {point['exact'][1]} symbols)",
              flush=True)
    at_exact, used = crossing_fit(snrs, exact, SER_TARGET)
    at_float, _ = crossing_fit(snrs, floating, SER_TARGET)
    near_exact = crossing(snrs, exact, SER_TARGET)
    near_float = crossing(snrs, floating, SER_TARGET)
    target = f"bit-exact within {SER_GAP_DB} dB of float at SER {SER_TARGET:g}"
    if at_exact is None or at_float is None or near_exact is None or near_float is None:
        return Figure(name, "SER 1e-3 not bracketed by the Es/N0 grid", target, None)
    gap = at_exact - at_float
    value = (f"float {at_float:.2f} dB, bit-exact {at_exact:.2f} dB, gap {gap:+.2f} dB"
             f" (line through {used} points); between neighbouring points"
             f" {near_float:.2f} and {near_exact:.2f} dB")
    return Figure(name, value, target, bool(abs(gap) <= SER_GAP_DB))


# Acquisition
def phase_acquisition(n_bursts, n_symbols, seed) -> Figure:
    cfg, _, true_phase, samples = blind_tcm4_bursts(n_bursts, n_symbols, seed)
    taps = np.tile(np.array([(8192, 0)] + [(0, 0)] * 7), (n_bursts, 1, 1))

    # Phase error modulo the smallest rotation the code cannot see
    m = 1 << cfg.m_log
    turns = [r for r in invariant_rotations(cfg) if r]
    ambiguity = 2 * np.pi * (min(turns) if turns else m) / m

    times, rotated = {}, {}
    for name, arith in (("exact", INT_ARITH), ("float", FLOAT_ARITH)):
        error = np.zeros((n_bursts, n_symbols))

        def trace(engine, j):
            best = engine.best_state[-1]
            theta = engine.theta[np.arange(n_bursts), best] * 2 * np.pi / (1 << 24)
            error[:, j] = np.angle(np.exp(1j * (theta - true_phase[:, j])))

        run_engine(arith, cfg, samples, taps, np.zeros(n_bursts, dtype=np.int64), trace)
        reduced = np.mod(error + ambiguity / 2, ambiguity) - ambiguity / 2
        inside = np.abs(reduced) < ch.PHASE_ACQUISITION_THRESHOLD
        times[name] = np.where(inside.any(axis=1), np.argmax(inside, axis=1) + 1, 0)
        at_lock = error[np.arange(n_bursts), np.maximum(times[name] - 1, 0)]
        rotated[name] = int(np.sum((times[name] > 0) & (np.abs(at_lock) > ambiguity / 2)))

    title = (f"blind phase acquisition modulo {np.rad2deg(ambiguity):g} degrees, 4-state TCM "
             "8-PSK, 15 dB, step 0.1")
    figure = acquisition_figure(title, times, n_symbols)
    figure.value += (f", locked a rotation away: float {rotated['float']}, bit-exact "
                     f"{rotated['exact']}")
    # A float burst near the end would leave the mean at the mercy of the burst length
    if figure.passed is not None and times["float"].max() > n_symbols // 2:
        figure.value += ", slowest float burst past half the burst, bursts too short"
        figure.passed = None
    return figure


class OpenLoop:
    """Arithmetic that keeps every survivor's phase and records the detector output"""

    def __init__(self, arith):
        self.arith = arith
        self.phi = None

    def __getattr__(self, name):
        return getattr(self.arith, name)

    def phase_step(self, theta, omega, phi, g1, g2):
        self.phi = phi
        return theta, omega


def phase_detector_curve(offsets_deg, n_bursts, n_symbols, seed) -> Figure:
    """Mean detector output of the best survivor, in degrees (phi / 144), with the loop
    held open at a fixed channel phase offset"""
    cfg, labels, _, _ = blind_tcm4_bursts(n_bursts, n_symbols, seed)
    rng = np.random.default_rng([seed, 1])
    clean = ch.symbols(3, labels.reshape(-1)).reshape(labels.shape)
    noise = ch.add_noise(np.zeros(labels.shape, dtype=complex), ch.noise_std(3, 15), rng)
    taps = np.tile(np.array([(8192, 0)] + [(0, 0)] * 7), (n_bursts, 1, 1))
    # The start of every burst is left out while the blind survivors settle
    settle = 50
    rows, gap = [], 0.0
    for offset in offsets_deg:
        samples = ch.quantize(clean * np.exp(1j * np.deg2rad(offset)) + noise)
        means = {}
        for name, arith in ARITH.items():
            loop = OpenLoop(arith)
            total = []

            def trace(engine, j):
                if j >= settle:
                    best = engine.best_state[-1]
                    total.append(loop.phi[np.arange(n_bursts), best])

            run_engine(loop, cfg, samples, taps, np.zeros(n_bursts, dtype=np.int64), trace)
            means[name] = float(np.rad2deg(np.mean(total) / 144))
        gap = max(gap, abs(means["exact"] - means["float"]))
        rows.append(f"{offset:g}: {means['exact']:+.2f} {means['float']:+.2f}")
    return Figure(f"phase detector with the loop open, 4-state TCM 8-PSK, 15 dB, offset in "
                  f"degrees: mean output bit-exact, float ({n_bursts} bursts of {n_symbols})",
                  "; ".join(rows) + f"; largest difference {gap:.2f} degrees",
                  "none, for comparison", True, True)


def acquisition_times(arith, cfg, samples, init_taps, error, threshold, kinds=None):
    """First step (counted from 1) after which error(engine) is below the threshold, per
    burst, or 0 for a burst that never gets there. Bursts leave the batch once they are in.
    samples is complex (bursts, symbols) or integer (bursts, symbols, 2)."""
    n_bursts, n_symbols = samples.shape[:2]
    engine = Engine(LARGE, cfg, n_bursts, init_taps, np.zeros(n_bursts, dtype=np.int64), 0,
                    arith=arith, history=False)
    first = np.zeros(n_bursts, dtype=np.int64)
    alive = np.arange(n_bursts)
    for j in range(n_symbols):
        kind, known = (STEP_DATA, 0) if kinds is None else kinds(j)
        column = samples[alive, j]
        if samples.ndim == 3:
            re, im = column[:, 0], column[:, 1]
        else:
            re, im = column.real, column.imag
        engine.step(re.astype(arith.dtype), im.astype(arith.dtype), kind, known)
        inside = error(engine, alive) < threshold
        first[alive[inside]] = j + 1
        if np.any(inside):
            alive = alive[~inside]
            if not len(alive):
                break
            engine.keep(np.nonzero(~inside)[0])
    return first


def best_taps(engine, count):
    rows = np.arange(engine.batch)
    best = engine.best_state[-1]
    return (engine.f_re[rows, best, :count] + 1j * engine.f_im[rows, best, :count]) / 8192


def tap_mse(true):
    """Mean square difference between the best survivor's taps and the channel, over the
    taps. true is one channel, or one per burst."""
    true = np.asarray(true)

    def error(engine, alive):
        channel = true if true.ndim == 1 else true[alive]
        return np.mean(np.abs(best_taps(engine, channel.shape[-1]) - channel) ** 2, axis=-1)

    return error


def both_models(job, *args):
    """Run job(arith, *args) for the bit-exact and floating-point arithmetic in parallel"""
    with ProcessPoolExecutor(max_workers=2) as pool:
        runs = {name: pool.submit(job, name, *args) for name in ("exact", "float")}
        return {name: run.result() for name, run in runs.items()}


ARITH = {"exact": INT_ARITH, "float": FLOAT_ARITH}


def lms_acquisition_samples(n_bursts, n_symbols, es_n0_db, seed):
    """Bursts whose first symbols do not depend on n_symbols, so a longer run extends the
    same bursts. Samples are kept as int16 to hold long runs."""
    true = np.array(ch.ACQUISITION_TAPS)
    std = ch.noise_std(4, es_n0_db, float(np.sum(true ** 2)))
    samples = np.zeros((n_bursts, n_symbols, 2), dtype=np.int16)
    for b in range(n_bursts):
        rng = np.random.default_rng([seed, b])
        prefix = [int(v) for v in rng.integers(0, 16, 4)]
        labels = rng.integers(0, 16, n_symbols)
        clean = ch.channel_output(4, labels, ch.static_taps(n_symbols, true), prefix)
        noise = np.random.default_rng([seed, b, 1]).standard_normal((n_symbols, 2)) * std / np.sqrt(2)
        noisy = ch.quantize(clean + noise[:, 0] + 1j * noise[:, 1])
        samples[b, :, 0], samples[b, :, 1] = noisy.real, noisy.imag
    return samples


def lms_acquisition_run(name, n_bursts, n_symbols, es_n0_db, seed):
    cfg = ContextConfig(m_log=4, n=8, k=4, z=4, l=4, est=EST_LMS, blind=True, mu=mu_word(0.01),
                        pre_len=0, tail_len=0, tb_depth=32, bm_shift=4)
    samples = lms_acquisition_samples(n_bursts, n_symbols, es_n0_db, seed)
    start = np.zeros((8, 2), dtype=np.int64)
    start[2] = (8192, 0)
    return acquisition_times(ARITH[name], cfg, samples, np.tile(start, (n_bursts, 1, 1)),
                             tap_mse(ch.ACQUISITION_TAPS), ch.ACQUISITION_MSE)


def lms_acquisition(n_bursts, n_symbols, es_n0_db, seed) -> Figure:
    first = both_models(lms_acquisition_run, n_bursts, n_symbols, es_n0_db, seed)
    return acquisition_figure(f"LMS acquisition, 16-QAM DFSE K=2, {es_n0_db:g} dB, step 0.01, "
                              f"bursts of {n_symbols} symbols", first, n_symbols)


def acquisition_figure(name, first, n_symbols) -> Figure:
    """Mean acquisition time of every burst. A floating-point burst that never acquires
    leaves the figure unmeasured, because the burst was too short for the comparison."""
    exact, floating = first["exact"], first["float"]
    n_bursts = len(floating)
    value = (f"float {floating[floating > 0].mean() if np.any(floating > 0) else 0:.1f} symbols "
             f"({np.sum(floating > 0)}/{n_bursts} acquired), bit-exact "
             f"{exact[exact > 0].mean() if np.any(exact > 0) else 0:.1f} symbols "
             f"({np.sum(exact > 0)}/{n_bursts} acquired), slowest float burst "
             f"{floating.max()} of {n_symbols}")
    target = f"bit-exact mean at most {ACQUISITION_MARGIN:.1f} x float, every burst acquired"
    if np.any(floating == 0):
        return Figure(name, value + ", bursts too short for the float model", target, None)
    passed = bool(np.all(exact > 0) and exact.mean() <= ACQUISITION_MARGIN * floating.mean())
    return Figure(name, value, target, passed)


# RLS against LMS on the same channels
RLS_PROFILE = np.array([0.8, 0.45, 0.3, 0.2]) / np.sqrt(0.8 ** 2 + 0.45 ** 2 + 0.3 ** 2 + 0.2 ** 2)
ESTIMATORS = {"RLS": dict(est=EST_RLS, mu=RLS_DELTA, forget=0xFC00),
              "LMS": dict(est=EST_LMS, mu=mu_word(0.01))}


def estimator_cfg(name) -> ContextConfig:
    cfg = ContextConfig(m_log=2, n=6, k=2, z=2, l=3, pre_len=64, tail_len=0, tb_depth=32,
                        bm_shift=4, **ESTIMATORS[name])
    cfg.init_taps = [(8192, 0)] + [(0, 0)] * 7
    return cfg


def estimator_setup(n_bursts, n_symbols, es_n0_db, seed):
    """Static channels of four taps with the magnitudes of RLS_PROFILE and random phases,
    one per burst, and one preamble for every burst"""
    rng = np.random.default_rng(seed)
    channels = RLS_PROFILE * np.exp(2j * np.pi * rng.random((n_bursts, 4)))
    cfg = estimator_cfg("RLS")
    path = None
    clean = np.zeros((n_bursts, n_symbols), dtype=complex)
    for b in range(n_bursts):
        path, labels = make_labels(cfg, n_symbols, rng, preamble=path)
        clean[b] = ch.channel_output(2, labels, ch.static_taps(n_symbols, channels[b]))
    samples = batch_samples(clean, ch.noise_std(2, es_n0_db), rng)
    return samples, channels, cfg.known[: cfg.pre_len]


def estimator_run(job, n_bursts, n_symbols, es_n0_db, seed):
    name, arith = job.split()
    samples, channels, preamble = estimator_setup(n_bursts, n_symbols, es_n0_db, seed)
    cfg = estimator_cfg(name)

    def kinds(j):
        return (STEP_TRAIN, preamble[j]) if j < cfg.pre_len else (STEP_DATA, 0)

    taps = np.tile(np.array(cfg.init_taps), (n_bursts, 1, 1))
    return acquisition_times(ARITH[arith], cfg, samples, taps, tap_mse(channels),
                             ch.ACQUISITION_MSE, kinds)


def rls_against_lms(n_bursts, n_symbols, es_n0_db, seed) -> Figure:
    jobs = [f"{name} {arith}" for name in ESTIMATORS for arith in ARITH]
    with ProcessPoolExecutor(max_workers=2) as pool:
        runs = {job: pool.submit(estimator_run, job, n_bursts, n_symbols, es_n0_db, seed)
                for job in jobs}
        first = {job: run.result() for job, run in runs.items()}
    parts = []
    for job in jobs:
        done = first[job] > 0
        mean = first[job][done].mean() if np.any(done) else 0
        parts.append(f"{job} {mean:.1f} symbols ({np.sum(done)}/{n_bursts})")
    return Figure(f"RLS against LMS acquisition to MSE {ch.ACQUISITION_MSE:g}, 64-state QPSK, "
                  f"4 static taps, {es_n0_db:g} dB, 64 training symbols from one tap",
                  ", ".join(parts), "none, for comparison", True, True)


# Front filter against bypass
def filter_ser(arith, cfg, half, taps):
    if cfg.ff_mode:
        engine = Engine(LARGE, cfg, half.shape[0], taps, 0, 0, arith=arith,
                        x0=half_regressor(half, 0, cfg.ff_taps))
        return decode_batch(engine, half)
    engine = Engine(LARGE, cfg, half.shape[0], taps, 0, 0, arith=arith)
    return decode_batch(engine, half[:, 0::2])


def filter_point(es_n0_db, n_bursts, n_symbols, seed):
    rng = np.random.default_rng(seed)
    cfg = ff_qpsk16()
    half = np.zeros((n_bursts, 2 * n_symbols), dtype=complex)
    sent = []
    path = None
    for b in range(n_bursts):
        path, labels = make_labels(cfg, n_symbols, rng, preamble=path)
        sent.append(labels[cfg.pre_len: n_symbols - cfg.tail_len])
        half[b] = ch.half_spaced_samples(2, labels, FF_PATHS, FF_TIMING, es_n0_db, rng)
    bypass = cfg.copy()
    bypass.ff_mode, bypass.ff_mu = 0, 0
    taps = np.array(cfg.init_taps[:8])
    out = {}
    for name, arith, run_cfg in (("filter", INT_ARITH, cfg), ("filter float", FLOAT_ARITH, cfg),
                                 ("bypass", INT_ARITH, bypass)):
        decided = filter_ser(arith, run_cfg, half, taps)
        out[name] = float(np.mean(decided != np.array(sent)))
    return out


def filter_against_bypass(snrs, n_bursts, n_symbols, seed) -> Figure:
    rows = []
    for i, snr in enumerate(snrs):
        point = filter_point(snr, n_bursts, n_symbols, seed + i)
        rows.append(f"{snr:g} dB: " + ", ".join(f"{name} {ser:.2e}" for name, ser in point.items()))
        print(f"  filter {rows[-1]}", flush=True)
    return Figure("SER, 16-tap per-survivor filter adapting against bypass, 16-state QPSK, two "
                  f"paths sampled {FF_TIMING:g} symbol late, {n_bursts} bursts of {n_symbols}",
                  "; ".join(rows), "none, for comparison", True, True)


# LLR calibration of the soft output
LLR_BIN_EDGES = (0, 4, 8, 12, 16, 20, 24, 28, 31, 32)


def llr_qam16_setup(window: int = 32):
    cfg = ContextConfig(m_log=4, n=4, k=4, z=4, l=2, est=EST_FIXED, bm_shift=5, pre_len=8,
                        tail_len=2, tb_depth=16, sova_win=window, llr_shift=3)
    return cfg, [0.9 + 0.1j, 0.35 - 0.15j, 0.15j]


def llr_qpsk_setup(window: int = 32):
    cfg = ContextConfig(m_log=2, n=4, k=2, z=2, l=4, est=EST_FIXED, bm_shift=4, pre_len=8,
                        tail_len=2, tb_depth=16, sova_win=window, llr_shift=6)
    return cfg, MULTIPATH5


def soft_samples(cfg, channel, es_n0_db, n_bursts, n_symbols, seed):
    """Labels (bursts, symbols), quantized symbol-spaced samples and the channel as start
    taps, for bursts on a static channel known to the receiver"""
    rng = np.random.default_rng(seed)
    channel = np.asarray(channel)
    labels = np.zeros((n_bursts, n_symbols), dtype=np.int64)
    clean = np.zeros((n_bursts, n_symbols), dtype=complex)
    path = None
    for b in range(n_bursts):
        path, sent = make_labels(cfg, n_symbols, rng, preamble=path)
        labels[b] = sent
        clean[b] = ch.channel_output(cfg.m_log, sent, ch.static_taps(n_symbols, channel))
    std = ch.noise_std(cfg.m_log, es_n0_db, float(np.sum(np.abs(channel) ** 2)))
    taps = np.zeros((n_bursts, 8, 2), dtype=np.int64)
    taps[:, : len(channel)] = [q13(tap) for tap in channel]
    return labels, batch_samples(clean, std, rng), taps


def soft_decode(cfg, samples, taps):
    """Bit-exact decisions (bursts, DATA symbols) and reliabilities R (bursts, DATA symbols,
    bits), with the block traceback and windows of the interface specification"""
    n_bursts, n_symbols = samples.shape
    engine = Engine(LARGE, cfg, n_bursts, taps, np.zeros(n_bursts, dtype=np.int64), 0)
    decided = decode_batch(engine, samples)

    end = n_symbols - cfg.tail_len
    depth = max(cfg.tb_depth, cfg.sova_win - 1)
    reliability = np.zeros((n_bursts, end - cfg.pre_len, cfg.m_log), dtype=np.int64)
    first = cfg.pre_len
    while first < end:
        last = min(first + BLOCK_LEN - 1, end - 1)
        start = min(last + depth, n_symbols - 1)
        for b in range(n_bursts):
            reliability[b, first - cfg.pre_len: last - cfg.pre_len + 1] = sova_reliability(
                engine, b, first, last, start, int(engine.best_state[start][b]), cfg.sova_win)
        first += BLOCK_LEN
    return decided, reliability


def soft_bursts(cfg, channel, es_n0_db, n_bursts, n_symbols, seed):
    """Sent and decided DATA labels and their reliabilities"""
    labels, samples, taps = soft_samples(cfg, channel, es_n0_db, n_bursts, n_symbols, seed)
    decided, reliability = soft_decode(cfg, samples, taps)
    return labels[:, cfg.pre_len: n_symbols - cfg.tail_len], decided, reliability


def llr_counts(sent, decided, reliability):
    """Bit errors and bits per |LLR| value 0 .. 31"""
    bits = reliability.shape[2]
    wrong = ((sent ^ decided)[..., None] >> np.arange(bits)) & 1
    errors = np.bincount(reliability.reshape(-1), weights=wrong.reshape(-1),
                         minlength=LLR_MAX + 1)
    totals = np.bincount(reliability.reshape(-1), minlength=LLR_MAX + 1)
    return errors.astype(np.int64), totals


def llr_row(errors, totals) -> str:
    cells = []
    for low, high in zip(LLR_BIN_EDGES[:-1], LLR_BIN_EDGES[1:]):
        count = int(totals[low:high].sum())
        name = f"{low}" if high == low + 1 else f"{low}-{high - 1}"
        ber = f"{errors[low:high].sum() / count:.1e}" if count else "-"
        cells.append(f"{name}: {ber} ({count})")
    return ", ".join(cells)


def llr_calibration(setups, n_bursts, n_symbols, seed) -> Figure:
    parts = []
    for i, (title, setup, snrs) in enumerate(setups):
        cfg, channel = setup()
        for k, snr in enumerate(snrs):
            sent, decided, reliability = soft_bursts(cfg, channel, snr, n_bursts, n_symbols,
                                                     seed + 10 * i + k)
            errors, totals = llr_counts(sent, decided, reliability)
            print(f"  {title} {snr:g} dB, BER by |LLR|: {llr_row(errors, totals)}", flush=True)
            low, high = errors[:8].sum() / max(totals[:8].sum(), 1), errors[24:].sum() / max(
                totals[24:].sum(), 1)
            parts.append(f"{title} {snr:g} dB: |LLR| < 8 {low:.1e}, |LLR| >= 24 {high:.1e}")
    return Figure(f"LLR calibration, bit error rate by |LLR| with SOVA window 32, {n_bursts} "
                  f"bursts of {n_symbols}", "; ".join(parts), "none, for comparison", True, True)


LLR_SETUPS = [
    ("16-state 16-QAM DFSE (K=1, L=2), llr_shift 3,", llr_qam16_setup, [12.0, 14.0, 16.0]),
    ("16-state QPSK DFSE (K=2, L=4) on five taps, llr_shift 6,", llr_qpsk_setup, [5.0, 7.0, 9.0]),
]


# Timing epoch on a drifting channel
# The example gains of the interface specification. This channel's mean |r'|^2 is about 260,
# so they make a proportional step of about 0.045 and an integral step of about 0.0009.
TIMING_G1 = 362
TIMING_G2 = 1851
TIMING_DRIFT = 0.002
TIMING_SER_SPREAD = 0.5
TIMING_ACQUISITION_SPREAD = 1.0
TIMING_PREAMBLE = 32
TIMING_THRESHOLD = 0.1
TIMING_ACQUISITION_SYMBOLS = 600
TIMING_SER_SEED = ch.SEED_TIMING * 100
TIMING_SER_SNRS = [8.0, 9.0, 10.0, 11.0, 12.0]


def epoch_word(samples) -> np.ndarray:
    return np.round(np.asarray(samples) * EPOCH_ONE).astype(np.int64)


def timing_cfg(pre_len: int = 0) -> ContextConfig:
    return ContextConfig(m_log=2, n=2, k=2, z=2, l=2, est=EST_LMS, mu=mu_word(0.01),
                         pre_len=pre_len, tail_len=2, tb_depth=32, bm_shift=3, tim_on=True,
                         tim_g1=TIMING_G1, tim_g2=TIMING_G2)


def timing_setup(n_bursts, n_symbols, es_n0_db, spread, seed, pre_len=0):
    """QPSK bursts on three static paths one symbol apart, with the magnitudes of the DFSE
    workload's profile and random phases, sampled by a clock whose epoch starts uniform
    within ±spread and drifts by up to ±TIMING_DRIFT T/2 samples per symbol. Returns the
    configuration with its preamble, the labels, the T/2 samples, the channel as taps and
    the true epoch ε_j (bursts, symbols + 1). Each burst is drawn whole before the next, so
    the first bursts of a seed do not depend on n_bursts."""
    rng = np.random.default_rng(seed)
    cfg = timing_cfg(pre_len)
    start = np.zeros(n_bursts)
    drift = np.zeros(n_bursts)
    labels = np.zeros((n_bursts, n_symbols), dtype=np.int64)
    half = np.zeros((n_bursts, 2 * n_symbols), dtype=complex)
    taps = np.zeros((n_bursts, 8, 2), dtype=np.int64)
    path = None
    for b in range(n_bursts):
        start[b] = rng.uniform(-spread, spread)
        drift[b] = rng.uniform(-TIMING_DRIFT, TIMING_DRIFT)
        path, labels[b] = make_labels(cfg, n_symbols, rng, preamble=path)
        gains = np.array(ch.DECAYING_STDS) * np.exp(2j * np.pi * rng.random(3))
        half[b] = ch.drifting_samples(2, labels[b], list(enumerate(gains)), start[b], drift[b],
                                      es_n0_db, rng)
        taps[b, :3] = [q13(gain) for gain in gains]
    epoch = start[:, None] + drift[:, None] * np.arange(n_symbols + 1)
    return cfg, labels, half, taps, epoch


def timing_run(arith, cfg, half, taps, start_epoch, trace=None):
    """Decisions and engine of a batch of T/2 bursts that start at their own epochs"""
    start = (start_epoch, cfg.init_drift, *timing_window(half.real, half.imag, -1))
    engine = Engine(LARGE, cfg, half.shape[0], taps, np.zeros(half.shape[0], dtype=np.int64), 0,
                    arith=arith, timing=start)
    return decode_batch(engine, half, trace), engine


def timing_ser_run(name, setup, n_bursts, n_symbols, es_n0_db, seed):
    """Symbol errors of bursts that start on the true epoch with zero drift"""
    cfg, labels, half, taps, epoch = setup(n_bursts, n_symbols, es_n0_db, TIMING_SER_SPREAD, seed)
    decided, _ = timing_run(ARITH[name], cfg, half, taps, epoch_word(epoch[:, 0]))
    data = labels[:, cfg.pre_len: n_symbols - cfg.tail_len]
    return int(np.sum(decided != data)), data.size


def timing_ser_point(setup, es_n0_db, n_bursts, n_symbols, seed):
    return both_models(timing_ser_run, setup, n_bursts, n_symbols, es_n0_db, seed)


def timing_errors(name, n_bursts, n_symbols, es_n0_db, seed):
    """Epoch of the best survivor minus the true epoch after every step, for bursts that start
    at epoch 0 with a preamble"""
    cfg, _, half, taps, epoch = timing_setup(n_bursts, n_symbols, es_n0_db,
                                             TIMING_ACQUISITION_SPREAD, seed, TIMING_PREAMBLE)
    error = np.zeros((n_bursts, n_symbols))
    rows = np.arange(n_bursts)

    # The epoch stored by step j is the one that step j + 1 samples at
    def trace(engine, j):
        best = engine.best_state[-1]
        error[:, j] = engine.tau[rows, best] / EPOCH_ONE - epoch[:, j + 1]

    timing_run(ARITH[name], cfg, half, taps, np.zeros(n_bursts, dtype=np.int64), trace)
    return error


def timing_acquisition(n_bursts, n_symbols, es_n0_db, seed) -> Figure:
    errors = both_models(timing_errors, n_bursts, n_symbols, es_n0_db, seed)
    first = {}
    for name, error in errors.items():
        inside = np.abs(error) < TIMING_THRESHOLD
        first[name] = np.where(inside.any(axis=1), np.argmax(inside, axis=1) + 1, 0)
    figure = acquisition_figure(
        f"timing acquisition to |epoch error| < {TIMING_THRESHOLD:g} T/2 sample, 4-state DFSE "
        f"QPSK on three drifting paths, {es_n0_db:g} dB, start within ±"
        f"{TIMING_ACQUISITION_SPREAD:g} sample, drift within ±{TIMING_DRIFT:g}, "
        f"{TIMING_PREAMBLE} training symbols", first, n_symbols)
    settled = {name: np.sqrt(np.mean(error[:, n_symbols // 2:] ** 2))
               for name, error in errors.items()}
    figure.value += (f", rms epoch error over the second half of the bursts: float "
                     f"{settled['float']:.3f}, bit-exact {settled['exact']:.3f} T/2 sample")
    if figure.passed is not None and first["float"].max() > n_symbols // 2:
        figure.value += ", slowest float burst past half the burst, bursts too short"
        figure.passed = None
    figure.target += ", as for phase and LMS acquisition"
    return figure


FIGURES = {
    "tcm_ser": lambda quick: ser_figure(
        "SER, 4-state TCM 8-PSK, Wiener phase 0.00125 rad^2, step 0.2", tcm_setup,
        [6.0, 7.0, 8.0, 9.0, 10.0, 11.0], 200 if quick else 3000, 300, ch.SEED_WIENER_PHASE * 100),
    "dfse_ser": lambda quick: ser_figure(
        "SER, 4-state DFSE QPSK, Rayleigh 3 taps, fD T 0.001, LMS 0.125", dfse_setup,
        [16.0, 19.0, 22.0, 25.0, 28.0, 31.0] if quick else
        [22.0, 24.0, 26.0, 27.0, 28.0, 29.0, 30.0, 31.0, 32.0], 1000 if quick else 20000, 61,
        ch.SEED_CHANNEL_B * 100),
    "phase_acquisition": lambda quick: phase_acquisition(100, PHASE_ACQUISITION_SYMBOLS,
                                                         ch.SEED_ACQUISITION * 100),
    "phase_detector_curve": lambda quick: phase_detector_curve(
        range(0, 95, 5), 50 if quick else 200, 300, ch.SEED_ACQUISITION * 100 + 3),
    "lms_acquisition": lambda quick: lms_acquisition(
        20 if quick else 100, LMS_ACQUISITION_SYMBOLS, 30, ch.SEED_ACQUISITION * 100 + 1),
    "rls_against_lms": lambda quick: rls_against_lms(
        30 if quick else 100, 2000, 20, ch.SEED_ACQUISITION * 100 + 2),
    "filter_against_bypass": lambda quick: filter_against_bypass(
        [10.0, 13.0, 16.0], 12 if quick else 60, 300, ch.SEED_CHANNEL_A * 100),
    "llr_calibration": lambda quick: llr_calibration(
        LLR_SETUPS, 20 if quick else 100, 300, ch.SEED_NOISE * 100),
    "timing_ser": lambda quick: ser_figure(
        "SER, 4-state DFSE QPSK, LMS 0.01, timing epoch on three paths with a drifting clock",
        timing_setup, TIMING_SER_SNRS, 300 if quick else 5000, 300, TIMING_SER_SEED,
        timing_ser_point),
    "ant2_dfse_ser": lambda quick: ant2_ser_figure(
        "SER, two antennas, 4-state DFSE QPSK, two independent Rayleigh 3-tap channels, fD T "
        "0.001, LMS 0.125", ant2_dfse_setup,
        [8.0, 10.0, 12.0, 14.0, 16.0, 18.0, 20.0, 22.0, 24.0, 26.0, 28.0, 30.0] if quick else
        [9.0, 10.0, 11.0, 12.0, 13.0, 14.0, 15.0, 16.0, 18.0, 20.0, 22.0, 24.0, 25.0, 26.0,
         27.0, 28.0, 29.0, 30.0, 32.0], 2000 if quick else 20000, 61, ch.SEED_CHANNEL_B * 100 + 50),
    "ant2_tcm_ser": lambda quick: ant2_ser_figure(
        "SER, two antennas, 4-state TCM 8-PSK, Wiener phase 0.00125 rad^2 common to both, "
        "step 0.1", ant2_tcm_setup,
        [5.0, 6.0, 6.5, 7.0, 7.5, 8.0, 8.5, 9.0, 9.5, 10.0, 11.0] if quick else
        [4.0, 5.0, 5.5, 6.0, 6.5, 7.0, 7.5, 8.0, 8.5, 9.0, 9.5, 10.0, 10.5, 11.0],
        200 if quick else 3000, 300,
        ch.SEED_WIENER_PHASE * 100 + 50),
    "timing_acquisition": lambda quick: timing_acquisition(
        100, TIMING_ACQUISITION_SYMBOLS, 15, ch.SEED_TIMING * 100 + 10),
}


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--quick", action="store_true", help="fewer bursts, a few minutes")
    parser.add_argument("--only", action="append", choices=FIGURES, help="run this figure only")
    args = parser.parse_args()
    quick = args.quick
    started = time.time()
    figures = []
    jobs = [(name, FIGURES[name]) for name in FIGURES if not args.only or name in args.only]
    for name, job in jobs:
        try:
            figures.append(job(quick))
        except Exception as error:  # a figure that cannot run is a miss
            figures.append(Figure(name, f"could not run: {error!r}", "", None))
        print(f"  ({time.time() - started:.0f} s)", flush=True)

    print()
    print(f"{'figure':<62} {'result'}")
    failed = False
    for fig in figures:
        verdict = {True: "PASS", False: "MISS", None: "NOT RUN"}[fig.passed]
        if fig.informative and fig.passed:
            verdict = "INFO"
        failed |= fig.passed is not True
        print(f"{verdict:<8} {fig.name}")
        print(f"         {fig.value}")
        print(f"         target: {fig.target}")
    print(f"mode: {'quick' if quick else 'full'}, {time.time() - started:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
