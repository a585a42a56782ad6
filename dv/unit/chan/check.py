#!/usr/bin/env python3
"""Compare the channelizer output with a floating-point model of its definition."""
import pathlib
import re
import sys

import numpy as np
from scipy import signal

ROOT = pathlib.Path(__file__).resolve().parents[3]
COEF_FILE = ROOT / "rtl" / "chan" / "sd_chan_coeffs_pkg.sv"

FS_MHZ = 64.0
CHANNELS = 16
UNUSED = 8
DECIMATION = 8
FIRST_FRAME = 24
PASS_EDGE_MHZ = 2.4
STOP_EDGE_MHZ = 5.6

MIN_SQNR_DB = 60.0
MIN_REJECTION_DB = 80.0
MAX_RIPPLE_DB = 0.01  # the requirement asks for a flat passband without a figure
# Complex output rounding adds 1/6 LSB^2, so a channel can show 60 dB only
# above this power. Weaker channels are held to the rounding error instead.
ROUNDING_POWER = 1.0 / 6.0
SIGNAL_POWER = ROUNDING_POWER * 10 ** (MIN_SQNR_DB / 10)
MAX_WEAK_ERROR_RMS = 1.0
# Every rounding in the chain is half up, and the output rounding of four
# fraction bits leaves +1/32 LSB of mean offset. The bias segment allows that
# plus five standard errors of the measured mean.
ROUNDING_OFFSET = 1.0 / 32.0
OFFSET_SIGMAS = 5.0


def load_coefficients():
    text = COEF_FILE.read_text()
    body = text.split("COEF[TAPS] = '{", 1)[1].split("};", 1)[0]
    frac = int(re.search(r"COEF_FRAC = (\d+);", text).group(1))
    values = [int(sign + digits) for sign, digits in re.findall(r"(-?)\d+'sd(\d+)", body)]
    return np.array(values, dtype=float) / 2.0**frac


def prototype_figures(h):
    w, resp = signal.freqz(h, worN=1 << 16, fs=FS_MHZ)
    db = 20 * np.log10(np.maximum(np.abs(resp), 1e-300))
    passband = db[w <= PASS_EDGE_MHZ]
    stopband = db[w >= STOP_EDGE_MHZ]
    return passband.max() - passband.min(), -stopband.max()


def model(h, x, frames):
    """y_k[n] = sum_m h[m] x[8n - m] exp(-j 2 pi k (8n - m) / 16)."""
    s = np.arange(len(x))
    out = np.zeros((CHANNELS, len(frames)), dtype=complex)
    for k in range(CHANNELS):
        mixed = x * np.exp(-2j * np.pi * k * s / CHANNELS)
        filtered = np.convolve(h, mixed)
        out[k] = filtered[DECIMATION * frames]
    return out


def clip(values):
    return np.clip(values.real, -32768, 32767) + 1j * np.clip(values.imag, -32768, 32767)


def check_segment(directory, name, h):
    failures = []
    inputs = np.loadtxt(directory / f"{name}.in", dtype=np.int64, ndmin=2)
    outputs = np.loadtxt(directory / f"{name}.out", dtype=np.int64, ndmin=2)
    x = inputs[:, 1] + 1j * inputs[:, 2]
    if len(outputs) == 0:
        return [f"{name}: no outputs"]
    frame_ids = np.unique(outputs[:, 0])
    if frame_ids.min() < FIRST_FRAME:
        failures.append(f"{name}: output for frame {frame_ids.min()} before the fill")
    # The testbench checks every clock against the input history, so only the
    # last frame of a segment may be cut short, by the reset or the end of input.
    counts = np.array([np.sum(outputs[:, 0] == n) for n in frame_ids])
    complete = counts == CHANNELS - 1
    if not complete[:-1].all():
        failures.append(f"{name}: incomplete frames {frame_ids[:-1][~complete[:-1]]}")
    if not complete[-1]:
        print(f"{name}: frame {frame_ids[-1]} cut short after {counts[-1]} channels")
        frame_ids = frame_ids[:-1]
    reference = clip(model(h, x, frame_ids))
    index = {n: i for i, n in enumerate(frame_ids)}
    hardware = np.full((CHANNELS, len(frame_ids)), np.nan + 0j)
    for frame, _lane, channel, re_, im_ in outputs[:, :5]:
        if frame in index:
            hardware[channel, index[frame]] = re_ + 1j * im_
    print(f"{name}: {len(x)} inputs, frames {frame_ids.min()}..{frame_ids.max()}")
    print("  channel   signal dBFS   SQNR dB   error rms LSB")
    results = {}
    for k in range(CHANNELS):
        if k == UNUSED:
            continue
        got = hardware[k]
        if np.isnan(got).any():
            failures.append(f"{name}: channel {k} misses {int(np.isnan(got).sum())} frames")
            continue
        want = reference[k]
        power = np.mean(np.abs(want) ** 2)
        error = np.mean(np.abs(got - want) ** 2)
        sqnr = 10 * np.log10(power / error) if error > 0 else np.inf
        rms = np.sqrt(error)
        results[k] = (power, error, np.mean(np.abs(got) ** 2))
        dbfs = 10 * np.log10(power / 32768.0**2) if power > 0 else -np.inf
        if power >= SIGNAL_POWER:
            verdict = "ok" if sqnr >= MIN_SQNR_DB else "FAIL"
            print(f"  {k:7d}   {dbfs:11.1f}   {sqnr:7.1f}   {rms:13.3f}   {verdict}")
            if sqnr < MIN_SQNR_DB:
                failures.append(f"{name}: channel {k} SQNR {sqnr:.1f} dB")
        else:
            verdict = "ok" if rms <= MAX_WEAK_ERROR_RMS else "FAIL"
            print(f"  {k:7d}   {dbfs:11.1f}   {'weak':>7}   {rms:13.3f}   {verdict}")
            if rms > MAX_WEAK_ERROR_RMS:
                failures.append(f"{name}: weak channel {k} error {rms:.3f} LSB rms")
    if name.startswith("bias"):
        failures += mean_offset(name, hardware, reference, frame_ids)
    return failures, x, results


def mean_offset(name, hardware, reference, frame_ids):
    """Mean error per channel and rail against the rounding offset."""
    failures = []
    print(f"{name}: mean error per rail over {len(frame_ids)} frames")
    print("  channel   mean re LSB   mean im LSB   limit LSB")
    for k in range(CHANNELS):
        if k == UNUSED:
            continue
        error = hardware[k] - reference[k]
        if np.isnan(error).any():
            continue
        for rail, values in (("re", error.real), ("im", error.imag)):
            limit = ROUNDING_OFFSET + OFFSET_SIGMAS * np.std(values) / np.sqrt(len(values))
            mean = np.mean(values)
            if rail == "re":
                line = f"  {k:7d}   {mean:+11.4f}"
            else:
                line += f"   {mean:+11.4f}   {limit:9.4f}"
            if abs(mean) > limit:
                failures.append(f"{name}: channel {k} mean {rail} error {mean:+.4f} LSB")
        print(line)
    return failures


def stopband_rejection(name, x, results):
    """Rejection of a single input tone in every channel whose centre is 5.6 MHz or more away."""
    failures = []
    spectrum = np.abs(np.fft.fft(x * np.hanning(len(x))))
    tone_mhz = np.fft.fftfreq(len(x), 1 / FS_MHZ)[np.argmax(spectrum)]
    tone_power = np.mean(np.abs(x) ** 2)
    print(f"{name}: tone at {tone_mhz:.2f} MHz, {10 * np.log10(tone_power / 32768.0**2):.1f} dBFS")
    worst = np.inf
    for k, (_power, _error, output_power) in results.items():
        centre = k * 4.0 if k < 8 else (k - 16) * 4.0
        distance = abs((tone_mhz - centre + FS_MHZ / 2) % FS_MHZ - FS_MHZ / 2)
        if distance < STOP_EDGE_MHZ - 0.05:
            continue
        if output_power > 0:
            rejection = 10 * np.log10(tone_power / output_power)
            text = f"{rejection:.1f} dB"
        else:
            rejection = 10 * np.log10(tone_power / (1.0 / 12.0))
            text = f"above {rejection:.1f} dB (output all zero)"
        worst = min(worst, rejection)
        print(f"  channel {k:2d} at {distance:4.1f} MHz from the tone: rejection {text}")
        if rejection < MIN_REJECTION_DB:
            failures.append(f"{name}: channel {k} rejection {rejection:.1f} dB")
    print(f"  worst measured stopband rejection {worst:.1f} dB")
    return failures


def main():
    directory = pathlib.Path(sys.argv[1])
    h = load_coefficients()
    failures = []
    if len(h) != 192:
        failures.append(f"prototype has {len(h)} taps")
    ripple, rejection = prototype_figures(h)
    print(f"prototype: {len(h)} taps, DC gain {h.sum():.6f}, passband ripple {ripple:.5f} dB "
          f"peak to peak to {PASS_EDGE_MHZ} MHz, alias rejection {rejection:.1f} dB from {STOP_EDGE_MHZ} MHz")
    if ripple > MAX_RIPPLE_DB:
        failures.append(f"passband ripple {ripple:.4f} dB")
    if rejection < MIN_REJECTION_DB:
        failures.append(f"prototype rejection {rejection:.1f} dB")
    segments = (directory / "segments.txt").read_text().split()
    if not segments:
        failures.append("no segments written")
    for name in segments:
        seg_failures, x, results = check_segment(directory, name, h)
        failures += seg_failures
        if name.startswith("stopband"):
            failures += stopband_rejection(name, x, results)
    for failure in failures:
        print("FAIL", failure)
    if failures:
        sys.exit(1)
    print("check.py: all channels within limits")


if __name__ == "__main__":
    main()
