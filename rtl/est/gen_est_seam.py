#!/usr/bin/env python3
"""Design the seam polynomial of the sd_est readout (weights typed into sd_est_interp.sv)."""

import itertools

import numpy as np

ROLLOFFS = (0.2, 0.25, 0.35)
MU_MAX = 0.8
STEPS = 16
SYMBOLS = np.arange(-60, 61)


def raised_cosine(t, alpha):
    t = np.asarray(t, dtype=float)
    with np.errstate(divide="ignore", invalid="ignore"):
        value = np.sinc(t) * np.cos(np.pi * alpha * t) / (1.0 - (2.0 * alpha * t) ** 2)
    edge = np.isclose(np.abs(2.0 * alpha * t), 1.0)
    return np.where(edge, np.pi / 4.0 * np.sinc(1.0 / (2.0 * alpha)), value)


def positions(mu):
    return np.array([-mu / 2.0, 0.5, 1.0, 1.5])


def moments(mu, alpha):
    """Sample covariance, covariance with the symbol and its power."""
    pulses = raised_cosine(positions(mu)[:, None] - SYMBOLS[None, :], alpha)
    target = raised_cosine(-SYMBOLS, alpha)
    return pulses @ pulses.T, pulses @ target, target @ target


def powers(mu):
    # weight i = sum_j d[i, j] mu^j, as a map from the 16 entries of d
    return np.kron(np.eye(4), mu ** np.arange(4)[None, :])


def normal_equations(mus):
    a = np.zeros((16, 16))
    b = np.zeros(16)
    c = 0.0
    for alpha in ROLLOFFS:
        for mu in mus:
            cov, cross, power = moments(mu, alpha)
            m = powers(mu)
            a += m.T @ cov @ m
            b += m.T @ cross
            c += power
    return a, b, c, len(ROLLOFFS) * len(mus)


def error(d, mu, alpha):
    cov, cross, power = moments(mu, alpha)
    w = powers(mu) @ d
    return np.sqrt(max(w @ cov @ w - 2.0 * w @ cross + power, 0.0)), w @ w


# Samples at -(0.5 + tau), 0.5, 1 and 1.5 symbols from the instant, mu = 1 + 2 tau.
# Least squares against raised-cosine signals of independent symbols, weights
# cubic in mu, exact at mu = 0 and summing to one, rounded to sixteenths with a
# search of one step around each rounded value.
def main():
    a, b, c, count = normal_equations(np.linspace(0.0, MU_MAX, 33))

    # constraints: value at mu = 0, weights summing to one
    rows = []
    values = []
    for i in range(4):
        row = np.zeros(16)
        row[4 * i] = 1.0
        rows.append(row)
        values.append(1.0 if i == 0 else 0.0)
    for j in (1, 2, 3):
        row = np.zeros(16)
        row[[4 * i + j for i in range(4)]] = 1.0
        rows.append(row)
        values.append(0.0)
    e = np.array(rows)
    kkt = np.block([[a, e.T], [e, np.zeros((len(values), len(values)))]])
    d = np.linalg.solve(kkt, np.concatenate([b, values]))[:16]

    def cost(x):
        return (x @ a @ x - 2.0 * x @ b + c) / count

    base = np.round(d * STEPS).astype(int)
    free = [4 * i + j for i in range(3) for j in (1, 2, 3)]
    best = None
    for delta in itertools.product((-1, 0, 1), repeat=len(free)):
        trial = base.copy()
        for k, step in zip(free, delta):
            trial[k] += step
        for j in (1, 2, 3):
            trial[12 + j] = -sum(trial[4 * i + j] for i in range(3))
        value = cost(trial / STEPS)
        if best is None or value < best[0]:
            best = (value, trial)

    weights = best[1].reshape(4, 4)
    names = ("mid(n - 1)", "mid(n)", "on(n + 1)", "mid(n + 1)")
    print(f"weights in 1/{STEPS}, columns mu^0 .. mu^3")
    for name, row in zip(names, weights):
        print(f"  {name:11s}", " ".join(f"{v:4d}" for v in row))
    print("RMS error in symbol amplitudes / noise gain (sum of squared weights)")
    for alpha in ROLLOFFS:
        cells = []
        for mu in np.linspace(0.0, MU_MAX, 9):
            err, gain = error(best[1] / STEPS, mu, alpha)
            cells.append(f"{mu:.1f}:{err:.4f}/{gain:.2f}")
        print(f"  roll-off {alpha:.2f}", " ".join(cells))


if __name__ == "__main__":
    main()
