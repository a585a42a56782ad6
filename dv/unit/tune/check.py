#!/usr/bin/env python3
import os
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), '..', '..', '..'))
sys.path.insert(0, os.path.join(ROOT, 'rtl', 'tune'))
import gen_tune_tables  # noqa: E402

BLOCK = 8
MAX_ERROR = 3.0  # LSB per rail
MIN_SQNR_DB = 60.0
MIN_ALIAS_DB = 60.0
ALIAS_SKIP = 40  # outputs of filter fill before the tone is measured
CHANNEL_RATE = 8.0e6
MIN_SFDR_DB = 60.0
SPUR_GUARD_BINS = 8  # main lobe of the Blackman-Harris window
TAPS = gen_tune_tables.halfband_taps()


class Segment:
    """Samples of one carrier between cold starts, processed from zero state."""

    def __init__(self, decim, freq):
        self.decim = decim
        self.freq = freq
        self.samples = []
        self.flags = {}  # sample index -> cold

    def complete(self):
        return len(self.samples) // BLOCK * BLOCK


def halfband(values, flags):
    count = len(values) // 2
    padded = np.concatenate([np.zeros(len(TAPS) - 1, complex), values])
    out = np.zeros(count, complex)
    for m in range(count):
        newest = 2 * m + 1 + len(TAPS) - 1
        window = padded[newest - len(TAPS) + 1:newest + 1][::-1]
        out[m] = np.dot(TAPS, window)
    moved = {}
    for index, cold in flags.items():
        target = index // 2 + 3
        if target < count:
            moved[target] = cold
    return out, moved


def model(segment):
    count = segment.complete()
    x = np.array(segment.samples[:count], complex)
    phase = (np.arange(count, dtype=np.int64) * (segment.freq % 2**32)) % 2**32
    y = x * np.exp(-2j * np.pi * phase / 2.0**32)
    flags = {i: c for i, c in segment.flags.items() if i < count}
    for _ in range(segment.decim):
        y, flags = halfband(y, flags)
    return y, flags


def blackman_harris(count):
    n = np.arange(count) * 2 * np.pi / count
    return 0.35875 - 0.48829 * np.cos(n) + 0.14128 * np.cos(2 * n) - 0.01168 * np.cos(3 * n)


def parse(path):
    epochs = [dict()]
    outputs = [dict()]
    state = {}
    case = ('', 0)
    alias = []

    def carrier(ch):
        return state.setdefault(ch, {'mark': None, 'segments': [], 'decim': 0, 'freq': 0})

    with open(path) as handle:
        for line in handle:
            field = line.split()
            if not field:
                continue
            kind = field[0]
            if kind == 'C':
                case = (field[1], int(field[2]))
            elif kind == 'P' and field[1] == 'alias':
                alias.append((int(field[2]), int(field[3]), float(field[4]), float(field[5])))
            elif kind == 'P' and field[1] == 'nco':
                alias.append((int(field[2]), 0, float(field[3]), float(field[4])))
            elif kind == 'O':
                ch, cold, decim, freq = (int(v) for v in field[1:5])
                ch %= BLOCK
                st = carrier(ch)
                st['mark'] = (cold, decim, freq)
                if cold and st['segments']:
                    seg = st['segments'][-1]
                    del seg.samples[seg.complete():]
                    st['segments'].append(None)
            elif kind == 'I':
                ch, re, im = (int(v) for v in field[1:4])
                st = carrier(ch)
                mark = st['mark']
                if mark is not None and mark[0]:
                    st['decim'], st['freq'] = mark[1], mark[2]
                if not st['segments'] or st['segments'][-1] is None or (mark and mark[0]):
                    if st['segments'] and st['segments'][-1] is None:
                        st['segments'].pop()
                    st['segments'].append(Segment(st['decim'], st['freq']))
                seg = st['segments'][-1]
                if mark is not None:
                    seg.flags[len(seg.samples)] = mark[0]
                    st['mark'] = None
                seg.samples.append(complex(re, im))
            elif kind == 'Y':
                ch, opened, cold, re, im = (int(v) for v in field[1:6])
                outputs[-1].setdefault(ch, []).append((opened, cold, complex(re, im)))
            elif kind == 'R':
                epochs[-1] = state
                state = {}
                epochs.append(dict())
                outputs.append(dict())
    epochs[-1] = state
    return case, epochs, outputs, alias


def expected(st):
    values = []
    flags = {}
    for seg in st['segments']:
        if seg is None:
            continue
        y, f = model(seg)
        for index, cold in f.items():
            flags[len(values) + index] = cold
        values.extend(y)
    return np.array(values, complex), flags


def main():
    out_dir = sys.argv[1] if len(sys.argv) > 1 else '.'
    (case, decim), epochs, outputs, alias = parse(os.path.join(out_dir, 'tune_log.txt'))
    failures = []
    compared = 0
    worst_sqnr = None
    for epoch, (states, outs) in enumerate(zip(epochs, outputs)):
        last = epoch == len(epochs) - 1
        for ch in sorted(set(states) | set(outs)):
            want, want_flags = expected(states.get(ch, {'segments': []}))
            got = outs.get(ch, [])
            tag = 'epoch %d carrier %d' % (epoch, ch)
            if len(got) > len(want) or (last and len(got) != len(want)):
                failures.append('%s: %d items, model %d' % (tag, len(got), len(want)))
                continue
            if not got:
                continue
            data = np.array([g[2] for g in got])
            ref = want[:len(got)]
            err = data - ref
            max_err = max(np.abs(err.real).max(), np.abs(err.imag).max())
            sqnr = 10 * np.log10(np.sum(np.abs(ref)**2) / max(np.sum(np.abs(err)**2), 1e-12))
            compared += len(got)
            print('%s: %d items, max error %.2f LSB, SQNR %.1f dB' % (tag, len(got), max_err, sqnr))
            if max_err > MAX_ERROR:
                index = int(np.argmax(np.maximum(np.abs(err.real), np.abs(err.imag))))
                failures.append('%s: error %.2f LSB at item %d (got %s, model %s)'
                                % (tag, max_err, index, data[index], ref[index]))
            if case not in ('alias', 'nco'):
                worst_sqnr = sqnr if worst_sqnr is None else min(worst_sqnr, sqnr)
                if sqnr < MIN_SQNR_DB:
                    failures.append('%s: SQNR %.1f dB' % (tag, sqnr))
            got_flags = {i: g[1] for i, g in enumerate(got) if g[0]}
            exp_flags = {i: c for i, c in want_flags.items() if i < len(got)}
            if got_flags != exp_flags:
                failures.append('%s: markers at %s, model %s' % (tag, got_flags, exp_flags))

    if case == 'alias':
        worst = None
        for ch, d, freq, amp in alias:
            got = [g[2] for g in outputs[-1].get(ch, [])][ALIAS_SKIP:]
            rate = CHANNEL_RATE / 2**d
            folded = (freq + rate / 2) % rate - rate / 2
            m = np.arange(len(got))
            level = np.abs(np.mean(np.array(got) * np.exp(-2j * np.pi * folded * m / rate)))
            gain = 20 * np.log10(max(level, 0.5 / len(got)) / amp)
            response = 1.0
            for stage in range(d):
                stage_rate = CHANNEL_RATE / 2**stage
                response *= np.abs(np.sum(TAPS * np.exp(-2j * np.pi * freq / stage_rate
                                                        * np.arange(len(TAPS)))))
            model_db = 20 * np.log10(max(response, 1e-12))
            passband = abs(folded - freq) < 1.0
            print('alias d=%d tone %.3f MHz -> %.3f MHz: %.1f dB (model response %.1f dB)%s'
                  % (d, freq / 1e6, folded / 1e6, gain, model_db, ' passband' if passband else ''))
            if passband:
                if abs(gain) > 0.05:
                    failures.append('passband gain %.3f dB' % gain)
            else:
                worst = -gain if worst is None else min(worst, -gain)
        print('halfband alias rejection, d=%d: %.1f dB minimum' % (decim, worst))
        if worst is None or worst < MIN_ALIAS_DB:
            failures.append('alias rejection %s dB' % worst)

    if case == 'nco':
        worst = None
        for ch, _, freq, amp in alias:
            got = np.array([g[2] for g in outputs[-1].get(ch, [])][ALIAS_SKIP:])
            count = 1 << int(np.floor(np.log2(len(got))))
            spectrum = np.abs(np.fft.fft(got[:count] * blackman_harris(count)))**2
            peak = int(np.argmax(spectrum))
            distance = np.abs((np.arange(count) - peak + count // 2) % count - count // 2)
            spur = spectrum[distance > SPUR_GUARD_BINS].max()
            sfdr = 10 * np.log10(spectrum[peak] / spur)
            print('NCO %.4f MHz: spur-free dynamic range %.1f dB over %d outputs'
                  % (freq / 1e6, sfdr, count))
            worst = sfdr if worst is None else min(worst, sfdr)
        print('NCO spurs: %.1f dB below the carrier at least' % worst)
        if worst is None or worst < MIN_SFDR_DB:
            failures.append('NCO spur-free dynamic range %s dB' % worst)

    print('compared %d items, worst SQNR %s dB' % (compared, worst_sqnr))
    if compared == 0:
        failures.append('no items compared')
    for failure in failures[:20]:
        print('FAIL ' + failure)
    if failures:
        return 1
    print('check passed')
    return 0


if __name__ == '__main__':
    sys.exit(main())
