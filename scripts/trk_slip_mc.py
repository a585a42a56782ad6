#!/usr/bin/env python3
"""Monte Carlo of cycle slips in sd_trk's carrier loop after sd_est's UW estimate.

The bursts are those of top_est_acc (96 symbols, UW of 32, 48 or 64 QPSK
points) in AWGN at known timing, and a slip is a run of 8 payload decisions
turned alike, as the test counts it. With --trace the loop starts instead from
the 8PSK header errors in the TRACE lines of a top_est_acc run with +tap.

The loop has sd_trk's gear by default: on QPSK, gains 2^-(kp - 1) and 2^-(ki - 2)
while the symbol's index from the UW start is below 64. --no-gear runs the loop
without it, and --gear A B N replaces it by gains 2^A and 2^B higher for the
first N payload symbols of every modulation.
"""
import argparse
import re

import numpy as np

RUN = 8
WINDOW = 16
GEAR_END = 64  # index from the UW start where the built gear ends
GEAR_STEPS = (1, 2)


def weights(nsub):
    return np.array([(j + 1) * (nsub - 1 - j) for j in range(nsub - 1)], dtype=float)


def estimate(z, uw):
    """sd_est's frequency (cycles per symbol) and phase at the UW centre (cycles)."""
    length = uw.shape[1]
    nsub = length // 8
    blocks = (z * np.conj(uw)).reshape(z.shape[0], nsub, 8).sum(axis=2)
    cross = (weights(nsub) * blocks[:, 1:] * np.conj(blocks[:, :-1])).sum(axis=1)
    omega = 2.0 * np.angle(cross)
    j = np.arange(nsub)
    moved = blocks * np.exp(1j * omega[:, None] * (nsub - 1 - 2 * j) / 4.0)
    return omega / (16.0 * 2.0 * np.pi), np.angle(moved.sum(axis=1)) / (2.0 * np.pi)


def gear_steps(args, order, length, count):
    """Steps (a, b) taken off the shifts kp and ki at each payload symbol."""
    if args.no_gear:
        return [(0, 0)] * count
    if args.gear is not None:
        a, b, n = args.gear
        return [(a, b) if s < n else (0, 0) for s in range(count)]
    if order != 4:
        return [(0, 0)] * count
    return [GEAR_STEPS if length + s < GEAR_END else (0, 0) for s in range(count)]


def track(z, sent, theta, nu, order, kp, ki, tan_m, fixed, steps):
    """Loop of the tracker notes over the payload, with the shifts of kp and ki reduced by steps[s]
    (floored at 0) at payload symbol s. Returns the turns of every decision and the derotation phases."""
    base = 0.125 if order == 4 else 0.0
    offset = np.zeros_like(theta)
    turns = np.zeros(z.shape, dtype=int)
    phase = np.zeros(z.shape)
    for s in range(z.shape[1]):
        shift_p, shift_i = max(kp - steps[s][0], 0), max(ki - steps[s][1], 0)
        phase[:, s] = theta
        y = z[:, s] * np.exp(-2j * np.pi * theta)
        a = base + np.floor((np.angle(y) / (2.0 * np.pi) - base) * order + 0.5) / order
        d = np.exp(2j * np.pi * a)
        turns[:, s] = np.round(np.angle(d * np.conj(sent[:, s])) / (2.0 * np.pi) * order).astype(int) % order
        v = y * np.conj(d)
        e = v.imag / (2.0 * np.pi)
        w = v * np.exp(2j * np.pi * offset)
        accept = np.abs(w.imag) <= tan_m * w.real
        nu = nu + np.where(accept, 2.0**-shift_i * e, 0.0)
        theta = theta + nu + np.where(accept, 2.0**-shift_p * e, 0.0)
        offset = np.where(fixed & accept, offset + 2.0**-shift_p * e, np.where(fixed, offset, 0.0))
    return turns, phase


def wrapped(cycles):
    return (cycles + 0.5) % 1.0 - 0.5


def walked(error, power, order):
    """Bursts whose power-weighted phase error over any WINDOW symbols passes half a decision step."""
    product = power * np.exp(2j * np.pi * error)
    total = np.cumsum(product, axis=1)
    window = total[:, WINDOW - 1 :] - np.concatenate([np.zeros((len(error), 1)), total[:, :-WINDOW]], axis=1)
    return (np.abs(np.angle(window)) > np.pi / order).any(axis=1)


def slipped(turns):
    """Bursts with a run of RUN equal nonzero turns."""
    run = np.zeros(turns.shape[0], dtype=int)
    best = np.zeros_like(run)
    for s in range(turns.shape[1]):
        same = (turns[:, s] > 0) & (turns[:, s] == turns[:, s - 1]) if s > 0 else np.zeros_like(run, bool)
        run = np.where(turns[:, s] > 0, np.where(same, run + 1, 1), 0)
        best = np.maximum(best, run)
    return best >= RUN


TRACE = re.compile(
    r"TRACE carrier \d+ seq \d+ uw(\d+)_8psk\s+(\w+): at the first payload symbol the header is (\S+) degrees"
    r" and (\S+) cycles/symbol off.*run of (\d+) turned"
)


def given_headers(path, sigma, reps, rng, args):
    """Expected slips of the loop started from the header errors of a traced run."""
    bursts = {}
    with open(path) as log:
        for line in log:
            match = TRACE.match(line)
            if match:
                length, mode, phase, freq, run = match.groups()
                bursts.setdefault(int(length), []).append((mode == "fixed", float(phase) / 360.0, float(freq), int(run)))
    if not bursts:
        raise SystemExit(f"{path}: no TRACE lines of 8PSK bursts")
    tan_m = min(args.win_tan, 6786) / 16384.0
    print("UW  bursts  expected slips (sd)  sd_trk slips")
    for length in sorted(bursts):
        rows = bursts[length]
        count = args.length - length
        fixed = np.repeat([r[0] for r in rows], reps)
        theta = np.repeat([r[1] for r in rows], reps)
        nu = np.repeat([r[2] for r in rows], reps)
        sent = np.exp(2j * np.pi * rng.integers(0, 8, (len(theta), count)) / 8.0)
        z = sent + sigma * (rng.standard_normal(sent.shape) + 1j * rng.standard_normal(sent.shape))
        steps = gear_steps(args, 8, length, count)
        p = slipped(track(z, sent, theta, nu, 8, args.kp, args.ki, tan_m, fixed, steps)[0]).reshape(len(rows), reps).mean(axis=1)
        seen = sum(r[3] >= RUN for r in rows)
        print(f"{length:2d}  {len(rows):6d}  {p.sum():8.1f} ({np.sqrt((p * (1.0 - p)).sum()):.1f})  {seen:12d}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--esn0-db", type=float, default=10.0)
    parser.add_argument("--bursts", type=int, default=20000)
    parser.add_argument("--length", type=int, default=96)
    parser.add_argument("--kp", type=int, default=5)
    parser.add_argument("--ki", type=int, default=10)
    parser.add_argument("--win-tan", type=int, default=9459)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--trace", help="log of top_est_acc with +tap")
    parser.add_argument("--reps", type=int, default=1000)
    parser.add_argument("--gear", type=int, nargs=3, metavar=("A", "B", "N"),
                        help="instead of sd_trk's gear, gains kp 2^A and ki 2^B higher for the first N payload symbols")
    parser.add_argument("--no-gear", action="store_true", help="the loop without a gear")
    parser.add_argument("--uw", type=int, nargs="+", default=[32, 48, 64])
    parser.add_argument("--modulation", choices=("qpsk", "8psk", "both"), default="both")
    parser.add_argument("--phase-from", type=int,
                        help="first payload symbol of the second phase RMS, 16 after the gear by default")
    args = parser.parse_args()
    if args.no_gear and args.gear is not None:
        parser.error("--no-gear and --gear exclude each other")
    rng = np.random.default_rng(args.seed)
    sigma = np.sqrt(0.5 / 10.0 ** (args.esn0_db / 10.0))
    n = args.bursts
    if args.trace:
        print(f"Es/N0 {args.esn0_db} dB, {args.reps} payloads per traced header, kp {args.kp}, ki {args.ki}")
        given_headers(args.trace, sigma, args.reps, rng, args)
        return
    print(f"Es/N0 {args.esn0_db} dB, {n} bursts of {args.length} symbols per row, kp {args.kp}, ki {args.ki}")
    if args.no_gear:
        print("no gear")
    elif args.gear is not None:
        print(f"kp {args.kp - args.gear[0]}, ki {args.ki - args.gear[1]} for the first {args.gear[2]} payload symbols")
    else:
        print(f"sd_trk's gear: kp {args.kp - GEAR_STEPS[0]}, ki {args.ki - GEAR_STEPS[1]} on QPSK symbols"
              f" with an index from the UW start below {GEAR_END}")
    print("modulation  UW  f RMS/sqrt(CRB)  start phase RMS  slips from sd_est's rule  from the truth"
          f"  phase past pi/M over {WINDOW} (fixed window)  phase RMS  from symbol")
    orders = {"qpsk": (4,), "8psk": (8,), "both": (4, 8)}[args.modulation]
    for order in orders:
        limit = 16383 if order == 4 else 6786
        tan_m = min(args.win_tan, limit) / 16384.0
        for length in args.uw:
            count = args.length - length
            es = 10.0 ** (args.esn0_db / 10.0)
            crb = np.sqrt(3.0 / (2.0 * np.pi**2 * length * (length**2 - 1) * es))
            f_off = rng.uniform(-0.01, 0.01, n)
            phase0 = rng.uniform(0.0, 1.0, n)
            uw = np.exp(2j * np.pi * (0.125 + 0.25 * rng.integers(0, 4, (n, length))))
            base = 0.125 if order == 4 else 0.0
            sent = np.exp(2j * np.pi * (base + rng.integers(0, order, (n, count)) / order))
            k = np.arange(length + count)
            noise = sigma * (rng.standard_normal((n, length + count)) + 1j * rng.standard_normal((n, length + count)))
            z = np.concatenate([uw, sent], axis=1) * np.exp(2j * np.pi * (phase0[:, None] + f_off[:, None] * k)) + noise
            freq, centre = estimate(z[:, :length], uw)
            theta = centre + freq * (length - (length - 1) / 2.0)
            truth = phase0 + f_off * length
            fixed = rng.integers(0, 2, n).astype(bool)
            steps = gear_steps(args, order, length, count)
            geared = [s for s in range(count) if steps[s] != (0, 0)]
            phase_from = args.phase_from if args.phase_from is not None else (max(geared) + 1 if geared else 0) + 16
            turns, phase = track(z[:, length:], sent, theta, freq, order, args.kp, args.ki, tan_m, fixed, steps)
            slips = slipped(turns)
            ideal = slipped(track(z[:, length:], sent, truth, f_off, order, args.kp, args.ki, tan_m, fixed, steps)[0])
            error = wrapped(phase0[:, None] + f_off[:, None] * k[length:] - phase)
            walks = walked(error, np.abs(z[:, length:]) ** 2, order)
            late = error[:, phase_from:]
            start = 360.0 * ((theta - truth + 0.5) % 1.0 - 0.5)
            name = "QPSK" if order == 4 else "8PSK"
            print(
                f"{name:10s}  {length:2d}  {np.sqrt(np.mean((freq - f_off) ** 2)) / crb:15.2f}"
                f"  {np.sqrt(np.mean(start**2)):12.2f} deg  {slips.mean():9.4f} ({slips.sum()} of {n})"
                f"  {ideal.mean():9.4f} ({ideal.sum()})  {walks.sum():9d} ({(walks & fixed).sum()})"
                f"  {360.0 * np.sqrt(np.mean(error**2)):6.2f} deg"
                f"  {360.0 * np.sqrt(np.mean(late**2)) if late.size else float('nan'):6.2f} deg ({phase_from})"
            )


if __name__ == "__main__":
    main()
