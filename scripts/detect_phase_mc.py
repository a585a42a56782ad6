#!/usr/bin/env python3
"""Detection rate of the UW detector against the sampling phase of the UW, in
full precision on a matched-filter stream: RRC pulses on both sides, random
QPSK symbols around the UW, a frequency offset within plus or minus 1% of Rs,
a random carrier phase and AWGN. The samples of either phase lie the given
number of symbols from the symbol instants, so 0 is the unit bench's stream
and 0.25 the worst case of two samples per symbol.

usage: detect_phase_mc.py [UW_LENGTH] [ES_N0_DB] [TRIALS]
"""
import sys

import numpy as np

OVERSAMPLE = 16
SPAN = 8  # RRC half length, symbols
ALPHA = 0.2
SEG = 16
GUARD = 24  # random symbols on either side of the UW
REACH = 6  # positions either side of the UW end that may pass


def rrc(t, alpha):
    t = np.asarray(t, float)
    out = np.empty_like(t)
    zero = np.abs(t) < 1e-9
    edge = np.abs(np.abs(4 * alpha * t) - 1) < 1e-9
    rest = ~(zero | edge)
    x = t[rest]
    out[rest] = (np.sin(np.pi * x * (1 - alpha)) + 4 * alpha * x * np.cos(np.pi * x * (1 + alpha))) / (
        np.pi * x * (1 - (4 * alpha * x) ** 2))
    out[zero] = 1 - alpha + 4 * alpha / np.pi
    out[edge] = alpha / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * alpha)) +
                                      (1 - 2 / np.pi) * np.cos(np.pi / (4 * alpha)))
    return out


def threshold(length):
    # the reference model's T (unsigned 4.12) for the UW length
    x = {64: 5.17, 48: 6.16}.get(length, 8.03)
    return int(np.floor(2.0 * x / length * 4096.0 + 0.5))


def burst(length, esn0_db, residual, rng, pulse):
    """Whether the burst passes, the vertex of its metric from the nearest
    sample as detect_split.py measures it, its frequency offset and the peak
    C / (L P) near the UW."""
    limit = threshold(length) / 4096.0 * length
    symbols = GUARD + length + GUARD
    data = (rng.choice([-1, 1], symbols) + 1j * rng.choice([-1, 1], symbols)) / np.sqrt(2)
    points = data[GUARD:GUARD + length] * np.sqrt(2)
    train = np.zeros(symbols * OVERSAMPLE, complex)
    train[::OVERSAMPLE] = data
    sent = np.convolve(train, pulse)
    t = np.arange(len(sent)) / OVERSAMPLE
    freq = rng.uniform(-0.01, 0.01)
    sent *= np.exp(1j * (2 * np.pi * freq * t + rng.uniform(0, 2 * np.pi)))
    noise_var = OVERSAMPLE / 10 ** (esn0_db / 10)
    noise = (rng.standard_normal(len(sent)) + 1j * rng.standard_normal(len(sent))) * np.sqrt(noise_var / 2)
    stream = np.convolve(sent + noise, pulse) / OVERSAMPLE
    end = GUARD + length - 1
    passed = False
    ratio = {}
    for offset in range(-REACH, REACH + 1):
        instant = (2 * end + offset) / 2.0 + residual - np.arange(length - 1, -1, -1)
        index = 2 * SPAN * OVERSAMPLE + instant * OVERSAMPLE
        low = np.floor(index).astype(int)
        frac = index - low
        samples = stream[low] * (1 - frac) + stream[low + 1] * frac
        terms = samples * np.conj(points)
        c = np.sum(np.abs(terms.reshape(-1, SEG).sum(axis=1)) ** 2)
        p = np.sum(np.abs(samples) ** 2)
        passed |= c >= limit * p
        ratio[offset] = c / (length * p)
    best = max(range(-3, 4), key=lambda k: ratio[k])
    early, peak, late = ratio[best - 1], ratio[best], ratio[best + 1]
    curve = early - 2 * peak + late
    vertex = 0.5 * (early - late) / curve if curve < 0 else 0.0
    return passed, 0.5 * abs(vertex), abs(freq), peak


def pulse_shape():
    pulse = rrc(np.arange(-SPAN * OVERSAMPLE, SPAN * OVERSAMPLE + 1) / OVERSAMPLE, ALPHA)
    return pulse / np.sqrt(np.sum(pulse ** 2) / OVERSAMPLE)


def near_peak(rows):
    peaks = [row[3] for row in rows if row[1] < 0.05]
    return f"mean peak C / (L P) with the vertex below 0.05 symbols: {np.mean(peaks):.4f} over {len(peaks)}"


def split(title, rows, column, edges):
    print(f"  {title}")
    for low, high in zip(edges[:-1], edges[1:]):
        hits = [row[0] for row in rows if low <= row[column] < high]
        if hits:
            print(f"    {low:.4f} to {high:.4f}: {sum(hits)} of {len(hits)} ({np.mean(hits):.3f})")


def main():
    length = int(sys.argv[1]) if len(sys.argv) > 1 else 32
    esn0_db = float(sys.argv[2]) if len(sys.argv) > 2 else 2.0
    trials = int(sys.argv[3]) if len(sys.argv) > 3 else 4000
    rng = np.random.default_rng(20)
    pulse = pulse_shape()
    steps = np.arange(0.0, 0.2501, 0.025)
    rates = []
    exact = []
    print(f"UW {length}, T {threshold(length)}, Es/N0 {esn0_db} dB, roll-off {ALPHA}, {trials} bursts per step")
    for residual in steps:
        rows = [burst(length, esn0_db, residual, rng, pulse) for _ in range(trials)]
        hits = sum(row[0] for row in rows)
        rates.append(hits / trials)
        print(f"  sampling {residual:.3f} symbols from the symbol instant: {hits} of {trials} ({hits / trials:.4f})",
              flush=True)
        if residual == 0.0:
            exact = rows
            split("at 0, by frequency offset (fraction of Rs)", rows, 2, [0, 0.0025, 0.005, 0.0075, 0.0101])
            print(f"  at 0, {near_peak(rows)}")
    mean = np.sum((np.array(rates[1:]) + np.array(rates[:-1])) / 2) / (len(steps) - 1)
    print(f"  mean over a uniform sampling phase (0 to 0.25 symbols): {mean:.4f}")

    phases = rng.uniform(0, 0.25, 2 * trials)
    rows = [burst(length, esn0_db, phase, rng, pulse) for phase in phases]
    error = np.sqrt(np.mean((np.array([row[1] for row in rows]) - phases) ** 2))
    print(f"uniform sampling phase: {sum(row[0] for row in rows)} of {len(rows)}")
    print(f"  vertex error {error:.4f} symbols RMS, {near_peak(rows)}")
    split("by the metric's vertex from the nearest sample (symbols)", rows, 1, [0, 0.05, 0.10, 0.15, 0.20, 0.26])
    split("by frequency offset (fraction of Rs)", rows, 2, [0, 0.0025, 0.005, 0.0075, 0.0101])

    # A burst that continues the symbol grid of a detected one is sampled
    # where that burst's timing estimate left the grid. The vertex error of the
    # bursts sampled at 0 stands in for that estimate.
    errors = [row[1] for row in exact]
    rows = [burst(length, esn0_db, errors[rng.integers(len(errors))], rng, pulse) for _ in range(2 * trials)]
    print(f"sampling phase of a previous burst's vertex error: {sum(row[0] for row in rows)} of {len(rows)}")
    split("by the metric's vertex from the nearest sample (symbols)", rows, 1, [0, 0.05, 0.10, 0.15, 0.20, 0.26])

    # Normal timing errors of a given RMS, folded onto the nearest sample, to
    # tell a wider error from the spread of the vertices
    for sigma in (0.05, 0.07, 0.09):
        error = rng.normal(0.0, sigma, 2 * trials)
        rows = [burst(length, esn0_db, abs(e - 0.5 * np.round(e / 0.5)), rng, pulse) for e in error]
        wide = np.mean([row[1] >= 0.1 for row in rows])
        print(f"timing error {sigma:.2f} symbols RMS: {sum(row[0] for row in rows)} of {len(rows)}, "
              f"vertex beyond 0.1 symbols {wide:.3f}")


if __name__ == "__main__":
    main()
