#!/usr/bin/env python3
"""Compare the lane streams of one burst, dumped by a top test run with
+tap +dump_carrier=N, with floating-point models of sd_chan, sd_tune and sd_mf
and with the model's matched filter of the ADC samples.

usage: lane_dump.py RUN_FOLDER CARRIER
"""
import pathlib
import re
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[1]

CHANNELS = 16
DECIMATION = 8
MF_TAPS = 33
PULSE_SPAN = 8  # model's RRC half length, symbols
SEGMENT = 16
BLOCK = 8
SCALE_FIRST = 18
SCALE_ITEMS = 16
SCALE_OFFSET = 6


def load_stream(path):
    return np.loadtxt(path, ndmin=2)


def load_burst(path):
    values, symbols = {}, []
    for line in path.read_text().splitlines():
        words = line.split()
        if words[0] == "sym":
            symbols.append(float(words[2]) + 1j * float(words[3]))
        elif words[0] not in ("carrier", "other"):
            values[words[0]] = [float(w) for w in words[1:]]
    return values, np.array(symbols)


def rrc(t, beta):
    t = np.atleast_1d(np.asarray(t, float))
    out = np.empty_like(t)
    for i, x in enumerate(t):
        if abs(x) < 1e-12:
            out[i] = 1 - beta + 4 * beta / np.pi
        elif abs(abs(4 * beta * x) - 1) < 1e-9:
            a = np.pi / (4 * beta)
            out[i] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(a) + (1 - 2 / np.pi) * np.cos(a))
        else:
            out[i] = (np.sin(np.pi * x * (1 - beta)) + 4 * beta * x * np.cos(np.pi * x * (1 + beta))) / (
                np.pi * x * (1 - (4 * beta * x) ** 2))
    return out


def chan_coefficients():
    text = (ROOT / "rtl" / "chan" / "sd_chan_coeffs_pkg.sv").read_text()
    body = text.split("COEF[TAPS] = '{", 1)[1].split("};", 1)[0]
    frac = int(re.search(r"COEF_FRAC = (\d+);", text).group(1))
    return np.array([int(s + d) for s, d in re.findall(r"(-?)\d+'sd(\d+)", body)], float) / 2.0**frac


def mf_taps(alpha, bin_index):
    text = (ROOT / "rtl" / "mf" / "sd_mf_coeffs_pkg.sv").read_text()
    for rolloff, number, values in re.findall(r"// roll-off ([0-9.]+), bin (\d+), sps [0-9.]+\s*'\{([^}]*)\}", text):
        if abs(float(rolloff) - alpha) < 1e-6 and int(number) == bin_index:
            half = [int(s + d) for s, d in re.findall(r"(-?)\d+'sd(\d+)", values)]
            return np.array(half + half[-2::-1], float) / 2.0**14
    sys.exit(f"no taps for roll-off {alpha} bin {bin_index}")


def sqnr(hardware, model):
    gain = np.vdot(model, hardware) / np.vdot(model, model)
    error = np.mean(abs(hardware - gain * model) ** 2)
    return 10 * np.log10(np.mean(abs(hardware) ** 2) / error), gain


def main():
    folder, carrier = pathlib.Path(sys.argv[1]), int(sys.argv[2])
    adc = load_stream(folder / f"dump_adc_{carrier}.txt")
    chan = load_stream(folder / f"dump_chan_{carrier}.txt")
    tune = load_stream(folder / f"dump_tune_{carrier}.txt")
    mf = load_stream(folder / f"dump_mf_{carrier}.txt")
    par, symbols = load_burst(folder / f"dump_burst_{carrier}.txt")
    first = lambda key: par[key][0]
    t_adc = adc[:, 0].astype(np.int64)
    x = adc[:, 1] + 1j * adc[:, 2] - (par["dc"][0] + 1j * par["dc"][1])
    own = adc[:, 3] + 1j * adc[:, 4]
    others = adc[:, 5] + 1j * adc[:, 6]
    parts = {"own": own, "others": others, "noise": x - own - others}
    period, t0, alpha = first("period"), first("t0"), first("alpha")
    uw_len, f_off = int(first("uw_len")), first("f_off")
    uw = symbols[:uw_len]

    # SD_CHAN
    h = chan_coefficients()
    n = np.arange(len(x)) + t_adc[0]

    def channelize(signal):
        return np.convolve(h, signal * np.exp(-2j * np.pi * carrier * n / CHANNELS))[:len(signal)]

    t_chan = chan[:, 0].astype(np.int64)
    y_chan = chan[:, 1] + 1j * chan[:, 2]
    inside = (t_chan > t_adc[0] + len(h)) & (t_chan < t_adc[-1])
    reference = channelize(x)
    fits = [(sqnr(y_chan[inside], reference[t_chan[inside] - lag - t_adc[0]])[0], lag) for lag in range(64)]
    chan_sqnr, lag = max(fits)
    print(f"sd_chan against the floating-point channelizer: {chan_sqnr:.1f} dB over {inside.sum()} samples")

    # SD_TUNE, the NCO mix only, because 2 Msym/s has no halfband stage
    if abs(period - 32.0) > 1e-3:
        sys.exit("only 2 Msym/s carriers (d = 0, 4 samples per symbol) are modelled")
    first_open = np.where(tune[:, 3] == 1)[0][0]
    tune = tune[first_open:first_open + 1024]
    y_tune = tune[:, 1] + 1j * tune[:, 2]
    nco = np.exp(-2j * np.pi * first("nco_hz") / 8e6 * np.arange(len(y_tune)))
    start = np.searchsorted(t_chan, tune[0, 0])
    fits = [(sqnr(y_tune, y_chan[j:j + len(y_tune)] * nco)[0], j) for j in range(start - 64, start)]
    tune_sqnr, chan_first = max(fits)
    print(f"sd_tune against sd_chan's output mixed: {tune_sqnr:.1f} dB over {len(y_tune)} items")
    adc_index = t_chan[chan_first:chan_first + len(y_tune)] - lag - t_adc[0]

    # SD_MF, items before the seam lie on input samples at 4 samples per symbol
    sps = DECIMATION * period / 64.0
    taps = mf_taps(alpha, int(2.0 / sps * 64))
    sym = mf[:, 1].astype(int)
    mid = mf[:, 2].astype(int)
    y_mf = mf[:, 3] + 1j * mf[:, 4]
    s0 = int(first("s0"))
    seam_rows = np.where(mf[:, 6] == 1)[0]
    seam = sym[seam_rows[0]] if len(seam_rows) else sym.max() + 1
    item = (sym - s0) * int(sps) + mid * int(sps) // 2
    before = (sym >= s0) & (sym < seam) & (item + MF_TAPS < len(y_tune))

    def matched(stream, at):
        return np.array([np.dot(taps, stream[k - MF_TAPS // 2:k + MF_TAPS // 2 + 1][::-1]) for k in at])

    ok = before & (item >= MF_TAPS)
    mf_sqnr, mf_gain = sqnr(y_mf[ok], matched(y_tune, item[ok]))
    print(f"sd_mf before the seam against the 33-tap filter on sd_tune's output: {mf_sqnr:.1f} dB over {ok.sum()} items")

    def chain(signal):
        mixed = channelize(signal)[adc_index] * nco
        return matched(mixed, item[ok])

    chain_all = chain(x)
    print(f"sd_mf before the seam against the floating-point chain on the ADC samples: {sqnr(y_mf[ok], chain_all)[0]:.1f} dB")
    own_power = np.mean(abs(chain(own)) ** 2)
    for name in ("others", "noise"):
        ratio = np.mean(abs(chain(parts[name])) ** 2) / own_power
        print(f"  {name} against the burst's own signal, sd_mf items before the seam: {10 * np.log10(ratio):.1f} dB")

    # MODEL'S MATCHED FILTER
    def model_mf(signal, instants, keep_offset=True):
        out = []
        for u in np.atleast_1d(instants):
            centre = t0 + u * period
            t = np.arange(int(np.ceil(centre - PULSE_SPAN * period)), int(np.floor(centre + PULSE_SPAN * period)) + 1)
            i = t - t_adc[0]
            phase = -2 * np.pi * (first("fc_norm") * t + first("phase0") + f_off * (t - t0) / period)
            out.append(np.sum(signal[i] * np.exp(1j * phase) * rrc((t - centre) / period, alpha)))
        out = np.array(out)
        return out * np.exp(2j * np.pi * f_off * np.atleast_1d(instants)) if keep_offset else out

    # On-time symbol nearest the UW start, as sd_est takes it
    u0 = int(np.floor((2 * (first("peak") - uw_len + 1) + par["peak"][1]) / 2 - first("est_timing") + 0.5))
    # SD_DET SCALE
    cold = np.where(mf[:, 5] == 1)[0][0]
    measured = mf[cold + SCALE_FIRST:cold + SCALE_FIRST + SCALE_ITEMS]
    level = int(np.sum(abs(measured[:, 3]) + abs(measured[:, 4])))
    shift = max(0, level.bit_length() - 1 - SCALE_OFFSET)
    print(f"sd_det scale: level {level} over symbols {int(measured[0, 1])} to {int(measured[-1, 1])}, shift {shift}; "
          f"the burst's first pulse starts near symbol {u0 + first('est_timing') - PULSE_SPAN:.1f}")



    # Sampling instant of every sd_mf item of the burst, on the model's time scale
    rows = (sym >= u0) & (sym < u0 + int(first("nsym")))
    position = sym[rows] - u0 + 0.5 * mid[rows]
    nominal = np.where(sym[rows] < seam, position - first("est_timing"), position)
    model = model_mf(x, nominal)
    early = sym[rows] < seam
    gain = np.vdot(y_mf[rows][early], model[early]) / np.vdot(y_mf[rows][early], y_mf[rows][early])
    grid = np.arange(-0.3, 0.3001, 0.01)
    offset = np.array([grid[np.argmin(abs(gain * y - model_mf(x, u + grid)))] for y, u in zip(y_mf[rows], nominal)])
    for name, pick in (("before the seam", early), ("after the seam", ~early)):
        print(f"sd_mf items {name}: {pick.sum()}, best instant {offset[pick].mean():+.3f} symbols (RMS spread "
              f"{offset[pick].std():.3f}) from the grid of sd_est's timing {first('est_timing'):+.4f}")

    # Detector metric of the burst's own signal around the UW start
    def metric(signal_of, start):
        z = signal_of(start + np.arange(uw_len)) * np.conj(uw)
        return np.sum(abs(z.reshape(-1, SEGMENT).sum(axis=1)) ** 2)

    fine = np.arange(-0.2, 0.2001, 0.005)
    for name, keep in (("with the frequency offset", True), ("with the offset removed", False)):
        peak = fine[np.argmax([metric(lambda u: model_mf(own, u, keep), v) for v in fine])]
        print(f"metric of the burst's own signal {name}: peak {peak:+.3f} symbols from the true UW start")

    # sd_est's frequency rule on the UW at a timing error
    def frequency(signal, error):
        u = np.arange(uw_len) + error
        blocks = (model_mf(signal, u) * np.conj(uw)).reshape(-1, BLOCK).sum(axis=1)
        count = len(blocks)
        weights = np.array([(j + 1) * (count - 1 - j) for j in range(count - 1)])
        return np.angle(np.sum(weights * blocks[1:] * np.conj(blocks[:-1]))) / (2 * np.pi * BLOCK)

    for error in (0.0, offset[~early].mean()):
        print(f"UW frequency by sd_est's rule at a timing error of {error:+.3f} symbols: ADC samples "
              f"{frequency(x, error):+.6f}, own signal {frequency(own, error):+.6f} (sent {f_off:+.6f})")


if __name__ == "__main__":
    main()
