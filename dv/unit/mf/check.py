#!/usr/bin/env python3
"""Check sd_mf outputs against floating-point models of the filter, interpolator and timing."""
import math
import pathlib
import sys

import numpy as np

TAPS = 33
CENTRE = 16
CENTRE_DELAY = 17  # loop ordinal k interpolates between inputs k-17 and k-18
FRAC_SCALE = 65536.0
SYM_INC_ONE = float(1 << 24)
ROLLOFF = {0: 0.20, 1: 0.25, 2: 0.35, 3: 0.35}

MIN_SQNR_DB = 60.0
MAX_SCALE_ERROR = 0.025
GRID_TOL = 2.0**-15  # samples
# Tracking is judged on the last WINDOW symbols of the payload, at least SETTLE
# symbols after the seam, against the true symbol instants (noise-free input).
SETTLE_SYMBOLS = 100
WINDOW_SYMBOLS = 200
MAX_RMS_TIMING = 0.02  # symbols
MAX_MEAN_TIMING = 0.02
MAX_PEAK_TIMING = 0.06
# Level scenario: the loop gain is fitted on the step response after the level
# measurement and compared with the small-signal gain of the ideal loop.
LEVEL_SYMBOLS = 32
MAX_GAIN_SPREAD = 2.0  # largest over smallest gain at one rate
MAX_GAIN_ERROR = 0.3  # fitted gain against the model, relative


def rrc(t, beta):
    t = np.asarray(t, dtype=float)
    out = np.empty_like(t)
    for i, x in enumerate(t.flat):
        if abs(x) < 1e-12:
            v = 1.0 - beta + 4.0 * beta / math.pi
        elif abs(abs(4 * beta * x) - 1) < 1e-9:
            a = math.pi / (4 * beta)
            v = beta / math.sqrt(2) * ((1 + 2 / math.pi) * math.sin(a) + (1 - 2 / math.pi) * math.cos(a))
        else:
            v = (math.sin(math.pi * x * (1 - beta)) + 4 * beta * x * math.cos(math.pi * x * (1 + beta))) / (
                math.pi * x * (1 - (4 * beta * x) ** 2))
        out.flat[i] = v
    return out


def bin_range(sym_inc):
    """sym_inc range served by the coefficient set that sym_inc selects."""
    top = min(max(sym_inc >> 18, 25), 51)
    return max(top / 64.0, 0.4), min((top + 1) / 64.0, 0.8)


def design_sps(sym_inc):
    low, high = bin_range(sym_inc)
    return 2.0 / (0.5 * (low + high))


def taps(beta, sps):
    g = rrc((np.arange(TAPS) - CENTRE) / sps, beta)
    return g / np.sum(g * g)


def lagrange(z, f):
    """Cubic through z[0..3] at nodes -1, 0, 1, 2, evaluated at f."""
    w = np.stack([-f * (f - 1) * (f - 2) / 6, (f + 1) * (f - 1) * (f - 2) / 2,
                  -(f + 1) * f * (f - 2) / 2, (f + 1) * f * (f - 1) / 6])
    return np.sum(w * z, axis=0)


def wrap(x):
    return x - np.floor(x + 0.5)


def raised_cosine(t, beta):
    t = np.asarray(t, dtype=float)
    den = 1.0 - (2.0 * beta * t)**2
    edge = np.abs(den) < 1e-9
    safe = np.where(edge, 1.0, den)
    return np.where(edge, math.pi / 4 * np.sinc(1 / (2 * beta)), np.sinc(t) * np.cos(math.pi * beta * t) / safe)


def gardner_slope(beta):
    """d E[e] / d tau / E|y|^2 at tau = 0 for QPSK through the whole raised-cosine response."""
    n = np.arange(-60, 61)

    def mean_error(tau):
        return np.sum(raised_cosine(tau - 0.5 - n, beta) * (raised_cosine(tau - n, beta) - raised_cosine(tau - 1 - n, beta)))

    d = 1e-4
    return (mean_error(d) - mean_error(-d)) / (2 * d)


class Carrier:
    def __init__(self, fields):
        self.phase, self.ch, self.carrier, self.sym_inc, self.rolloff = map(int, fields[:5])
        self.amp = float(fields[5])
        self.kp, self.ki, self.sent = map(int, fields[6:9])
        self.bursts = []
        self.sps = 2.0 * SYM_INC_ONE / self.sym_inc
        self.sps_tx = float(fields[9])  # transmit symbol period
        self.half = SYM_INC_ONE / self.sym_inc  # samples per half symbol


class Burst:
    def __init__(self, fields):
        (self.index, self.open_at, self.cold) = map(int, fields[2:5])
        self.base, self.sym_from, self.sym_to = map(float, fields[5:8])
        (self.ticket, self.opened, self.corr_sent, self.step, self.payload_end, self.late,
         self.seams, self.seam_sym, self.open_sym) = map(int, fields[8:17])


def load(folder):
    carriers = {}
    scenario = "?"
    for line in (folder / "plan.txt").read_text().split("\n"):
        f = line.split()
        if not f:
            continue
        if f[0] == "scenario":
            scenario = f[1]
        elif f[0] == "carrier":
            c = Carrier(f[1:])
            carriers[(c.phase, c.ch)] = c
        elif f[0] == "burst":
            carriers[(int(f[1]), int(f[2]))].bursts.append(Burst(f[1:]))
        elif f[0] != "reset":
            raise ValueError(f"unparsed plan line: {line}")

    def table(name, cols):
        data = np.loadtxt(folder / name, dtype=np.int64, ndmin=2)
        if data.size == 0:
            data = np.zeros((0, cols), dtype=np.int64)
        if data.shape[1] != cols:
            raise ValueError(f"{name}: {data.shape[1]} columns, expected {cols}")
        return data

    return scenario, carriers, table("inputs.txt", 5), table("outputs.txt", 10), table("instants.txt", 6)


def main():
    folder = pathlib.Path(sys.argv[1])
    scenario, carriers, inputs, outputs, instants = load(folder)
    failures = []
    gains = {}

    # Tap time-scale error over the whole table
    worst = 0.0
    for top in range(25, 52):
        low, high = bin_range(top << 18)
        centre = 0.5 * (low + high)
        worst = max(worst, abs(low / centre - 1), abs(high / centre - 1))
    print(f"tap time-scale error, worst bin: {100 * worst:.2f}% (limit {100 * MAX_SCALE_ERROR:.1f}%)")
    if worst >= MAX_SCALE_ERROR:
        failures.append("tap time-scale error")

    print(f"{'ph':>2} {'ch':>2} {'sps':>7} {'beta':>5} {'scale%':>7} {'SQNR dB':>8} {'exact dB':>8} {'items':>6}")
    for key in sorted(carriers):
        c = carriers[key]
        beta = ROLLOFF[c.rolloff]
        sel_in = inputs[(inputs[:, 0] == c.phase) & (inputs[:, 1] == c.ch)]
        sel_out = outputs[(outputs[:, 0] == c.phase) & (outputs[:, 1] == c.ch)]
        sel_inst = instants[(instants[:, 0] == c.phase) & (instants[:, 1] == c.ch)]
        if len(sel_in) == 0 or not np.array_equal(sel_in[:, 2], np.arange(len(sel_in))):
            failures.append(f"carrier {key}: input ordinals not contiguous")
            continue
        n_out = len(sel_out)
        if len(sel_inst) < n_out:
            failures.append(f"carrier {key}: {n_out} outputs but {len(sel_inst)} instants")
            continue
        sel_inst = sel_inst[:n_out]
        if n_out == 0:
            failures.append(f"carrier {key}: no outputs")
            continue
        if not (np.array_equal(sel_inst[:, 4], sel_out[:, 2]) and np.array_equal(sel_inst[:, 5], sel_out[:, 3])):
            failures.append(f"carrier {key}: instants and outputs out of step")
            continue

        # Matched filter and interpolator, same structure in floating point
        x = sel_in[:, 3] + 1j * sel_in[:, 4]
        sps_design = design_sps(c.sym_inc)
        scale = sps_design / c.sps - 1
        k = sel_inst[:, 2]
        frac = sel_inst[:, 3] / FRAC_SCALE
        t_hw = (k - CENTRE_DELAY) - frac
        hw = sel_out[:, 8] + 1j * sel_out[:, 9]
        results = []
        for sps in (sps_design, c.sps):
            y = np.convolve(x, taps(beta, sps))[CENTRE:CENTRE + len(x)]
            n = k - CENTRE
            if np.any(n - 3 < -CENTRE) or np.any(n >= len(y)):
                failures.append(f"carrier {key}: instant outside the input")
                break
            ypad = np.concatenate([np.zeros(CENTRE + 3, complex), y])
            z = np.stack([ypad[n + CENTRE + 3 - j] for j in range(4)])
            ref = lagrange(z, frac)
            err = hw - ref
            results.append(10 * np.log10(np.sum(np.abs(ref) ** 2) / max(np.sum(np.abs(err) ** 2), 1e-30)))
        if len(results) != 2:
            continue
        sqnr, exact = results
        print(f"{c.phase:>2} {c.ch:>2} {c.sps:7.4f} {beta:5.2f} {100 * scale:7.2f} {sqnr:8.2f} {exact:8.2f} {n_out:>6}")
        if sqnr < MIN_SQNR_DB:
            failures.append(f"carrier {key}: SQNR {sqnr:.2f} dB below {MIN_SQNR_DB} dB")
        if abs(scale) >= MAX_SCALE_ERROR:
            failures.append(f"carrier {key}: tap time-scale error {100 * scale:.2f}%")

        failures += check_timing(key, c, sel_out, t_hw, frac)
        if scenario == "level":
            gain = loop_gain(key, c, sel_out, t_hw, failures)
            if gain is not None:
                gains.setdefault((c.rolloff, c.sym_inc), []).append((c.amp, gain))

    for (rolloff, sym_inc), found in sorted(gains.items()):
        values = [g for _, g in found]
        spread = max(values) / min(values)
        print(f"loop gain at roll-off {ROLLOFF[rolloff]:.2f}, sym_inc {sym_inc}: spread {spread:.3f} over "
              f"{len(values)} levels (limit {MAX_GAIN_SPREAD})")
        if len(values) < 3 or spread > MAX_GAIN_SPREAD:
            failures.append(f"loop gain spread {spread:.3f} at roll-off {ROLLOFF[rolloff]:.2f}")

    if failures:
        for f in failures:
            print("FAIL", f)
        return 1
    print(f"check passed ({scenario})")
    return 0


def check_timing(key, c, out, t_hw, frac):
    """Hold grid, opening flags, seam step, convergence and hold after the payload."""
    failures = []
    mid = out[:, 2]
    sym = out[:, 3].astype(np.int64)
    opened = out[:, 4] == 1
    seams = np.flatnonzero(out[:, 6] == 1)

    # Nominal grid from the cold opening up to the first seam
    cold = c.bursts[0]
    first_seam = seams[0] if len(seams) else len(out)
    j = np.arange(first_seam)
    grid = cold.open_at + j * c.half
    dev = np.abs(t_hw[:first_seam] - grid)
    if first_seam and dev.max() > GRID_TOL:
        failures.append(f"carrier {key}: held instants off the nominal grid by {dev.max():.2e} samples")
    if not opened[0] or mid[0] != 0 or abs(t_hw[0] - cold.open_at) > GRID_TOL:
        failures.append(f"carrier {key}: cold opening not on time at the opening sample")

    # Warm openings on the first strobe at or after the flagged sample
    flagged = np.flatnonzero(opened)
    for b in c.bursts[1:]:
        if not b.opened:
            continue
        after = np.flatnonzero(t_hw >= b.open_at - GRID_TOL)
        hits = [i for i in flagged if i > 0 and abs(t_hw[i] - b.open_at) < c.sps]
        if not hits or not len(after) or hits[0] != after[0]:
            failures.append(f"carrier {key}: warm opening at {b.open_at} not on the first strobe after it")

    for b in c.bursts:
        if not b.corr_sent or b.late:
            continue
        hit = [i for i in seams if out[i, 7] == b.ticket]
        if len(hit) != 1:
            failures.append(f"carrier {key}: ticket {b.ticket} seen {len(hit)} times")
            continue
        s = hit[0]
        step = b.step / 32768.0
        # The seam replaces the next nominal on-time strobe, moved by the step
        if s == first_seam:
            expect = cold.open_at + s * c.half + step * c.sps
            if abs(t_hw[s] - expect) > GRID_TOL and not (t_hw[s] > expect and frac[s] > 0.999):
                failures.append(f"carrier {key}: seam at {t_hw[s]:.5f}, step wants {expect:.5f}")

        # Convergence to the true symbol instants while tracking
        end = b.payload_end
        track = np.flatnonzero((mid == 0) & (np.arange(len(out)) > s)
                               & ((sym - b.seam_sym) % 65536 >= SETTLE_SYMBOLS)
                               & ((end - sym) % 65536 < WINDOW_SYMBOLS)
                               & (t_hw > b.sym_from + 10 * c.sps_tx) & (t_hw < b.sym_to - 10 * c.sps_tx))
        # error of the held grid, from the on-time strobe ahead of the seam
        before = np.flatnonzero((mid[:s] == 0))
        if not len(before):
            failures.append(f"carrier {key}: no on-time strobe ahead of the seam")
            continue
        initial = wrap((t_hw[before[-1]] + c.sps - b.base) / c.sps_tx)
        if not np.any((mid == 0) & ((sym - end) % 65536 == 0)):
            print(f"   ticket {b.ticket:5d}: payload end not reached (reset), tracking not judged")
            continue
        if len(track) < 40:
            failures.append(f"carrier {key}: only {len(track)} tracked symbols for ticket {b.ticket}")
            continue
        err = wrap((t_hw[track] - b.base) / c.sps_tx)
        rms = math.sqrt(np.mean(err**2))
        mean = np.mean(err)
        peak = np.abs(err).max()
        left = wrap(initial + step)
        print(f"   ticket {b.ticket:5d}: error {initial:+.3f} sym, step {step:+.3f}, left {left:+.3f}, "
              f"tracked mean {mean:+.4f} rms {rms:.4f} peak {peak:.4f} over {len(track)} symbols")
        if rms > MAX_RMS_TIMING or abs(mean) > MAX_MEAN_TIMING or peak > MAX_PEAK_TIMING:
            failures.append(f"carrier {key}: ticket {b.ticket} timing mean {mean:+.4f} rms {rms:.4f} peak {peak:.4f}")

        # Held at the nominal rate once the payload has ended
        after = np.flatnonzero(((sym - end) % 65536 >= 1) & ((sym - end) % 65536 < 32768)
                               & (np.arange(len(out)) > s))
        if len(after):
            stop = next((i for i in seams if i > after[0]), len(out))
            # the first held strobe still comes from the tracking rate
            held = np.arange(after[0] + 1, stop)
            if len(held) > 2:
                spacing = np.diff(t_hw[held])
                bad = np.abs(spacing - c.half).max()
                if bad > 2 * GRID_TOL:
                    failures.append(f"carrier {key}: rate after payload end off by {bad:.2e} samples")
    return failures


def loop_gain(key, c, out, t_hw, failures):
    """Fitted proportional gain of the tracked burst, no slip up to its payload end."""
    mid = out[:, 2]
    sym = out[:, 3].astype(np.int64)
    b = c.bursts[0]
    seams = np.flatnonzero(out[:, 6] == 1)
    if len(seams) != 1:
        failures.append(f"carrier {key}: {len(seams)} seams in the level scenario")
        return None
    s = seams[0]
    after = (sym - b.seam_sym) % 65536
    on = np.flatnonzero((mid == 0) & (np.arange(len(out)) >= s) & (((b.payload_end - sym) % 65536) < 32768))
    position = (t_hw[on] - b.base) / c.sps_tx
    err = wrap(position)
    # symbol index against the item count, constant without a slip
    index = np.round(position).astype(np.int64) - after[on]
    slips = np.count_nonzero(index != index[0])
    if slips:
        failures.append(f"carrier {key}: {slips} on-time items off their symbol after a slip")

    # Step response against the ideal loop of the same gains (proportional kick
    # g sin(2 pi e) / (2 pi) per symbol, integrator of the rate, one symbol of
    # delay), the gain scale alpha fitted by a search on a log grid
    slope = gardner_slope(ROLLOFF[c.rolloff])
    kick = slope * 2.0**-(c.kp + 4)
    integ = slope * c.sps * 2.0**-(c.ki + 6)
    drift = 1.0 - c.sps / c.sps_tx  # symbols per symbol that a slower transmitter loses
    start = LEVEL_SYMBOLS + 1
    window = on[(after[on] >= start) & (after[on] < start + int(5.0 / kick))]
    e = wrap((t_hw[window] - b.base) / c.sps_tx)
    alpha = np.exp(np.linspace(math.log(0.1), math.log(10.0), 400))
    model = np.empty((len(e), len(alpha)))
    level = np.full(len(alpha), e[0])
    rate = np.zeros(len(alpha))
    pending = np.zeros(len(alpha))
    for k in range(len(e)):
        model[k] = level
        x = np.sin(2 * math.pi * level) / (2 * math.pi)
        level = level - drift - pending - rate
        rate = rate + alpha * integ * x
        pending = alpha * kick * x
    cost = np.mean((model - e[:, None])**2, axis=0)
    gain = alpha[np.argmin(cost)]
    fit_rms = math.sqrt(cost.min())
    tail = err[-200:]
    print(f"   level {20 * math.log10(c.amp / 2000.0):+6.1f} dB: step left {e[0]:+.4f} sym, gain "
          f"{gain:.3f} of the model (fit rms {fit_rms:.4f} over {len(e)} symbols), tail mean "
          f"{np.mean(tail):+.4f} rms {math.sqrt(np.mean(tail**2)):.4f}, {len(on)} symbols, {slips} off")
    if abs(gain - 1.0) > MAX_GAIN_ERROR:
        failures.append(f"carrier {key}: loop gain {gain:.3f} of the model")
    return gain


if __name__ == "__main__":
    sys.exit(main())
