#!/usr/bin/env python3
"""Split the detections of a top_detect_uw32 or top_detect_uw48 run by what
the detector saw. Reads the files that the test writes with +tap
(detect_bursts.txt, detect_mf.txt, detect_uw.txt), runs the detector of
doc/units/det.rst on the tapped sd_mf items at 9 bits and at full precision,
and reports the detection rate by opening, by the sampling phase of the UW
and by frequency offset.

usage: detect_split.py RUN_FOLDER
"""
import pathlib
import sys

import numpy as np

FILL = 20
MARGIN = 1
SEARCH = 4
SEG = 16
SCALE_FIRST = 18
SCALE_ITEMS = 16
SCALE_READY = 36
SCALE_OFFSET = 6
WORD_LIMIT = 255


def load(folder):
    lines = (folder / "detect_bursts.txt").read_text().splitlines()
    names = lines[0].split()
    bursts = []
    for line in lines[1:]:
        row = {}
        for name, word in zip(names, line.split()):
            row[name] = float(word) if ("." in word or "e" in word) else int(word)
        bursts.append(row)
    mf = np.loadtxt(folder / "detect_mf.txt", dtype=np.int64, ndmin=2)
    uw = {}
    for line in (folder / "detect_uw.txt").read_text().splitlines():
        words = [int(w) for w in line.split()]
        values = np.array(words[3:], dtype=np.int64)
        points = (1 - 2 * (values & 1)) + 1j * (1 - 2 * ((values >> 1) & 1))
        uw[words[0]] = (words[1], words[2], points)
    return bursts, mf, uw


def scale_of(level):
    msb = int(level).bit_length() - 1 if level > 0 else 0
    return max(0, msb - SCALE_OFFSET)


def reduce(x, shift):
    y = ((2 * x) >> shift) + 1
    y >>= 1
    return np.clip(y, -WORD_LIMIT, WORD_LIMIT)


class Carrier:
    """The items of one carrier in position order (2 * symbol + mid)."""

    def __init__(self, rows, colds):
        position = 2 * rows[:, 1] + rows[:, 2]
        order = np.argsort(position)
        self.position = position[order]
        self.value = rows[order, 3] + 1j * rows[order, 4]
        self.first = int(self.position[0])
        span = int(self.position[-1]) - self.first + 1
        self.full = np.zeros(span, complex)
        self.word = np.zeros(span, complex)
        self.have = np.zeros(span, bool)
        index = self.position - self.first
        self.full[index] = self.value
        self.have[index] = True
        # Detector word after each cold opening
        self.cold_start = np.full(span, -1)
        self.shift = {}
        starts = sorted(2 * s for s in colds)
        for k, start in enumerate(starts):
            end = starts[k + 1] if k + 1 < len(starts) else self.first + span
            lo, hi = start - self.first, end - self.first
            if lo < 0 or lo >= span:
                continue
            self.cold_start[lo:hi] = start
            level_items = self.full[lo + SCALE_FIRST:lo + SCALE_FIRST + SCALE_ITEMS]
            level = int(np.sum(np.abs(level_items.real) + np.abs(level_items.imag)))
            shift = scale_of(level)
            self.shift[start] = shift
            part = self.full[lo + SCALE_READY:hi]
            self.word[lo + SCALE_READY:hi] = (reduce(part.real.astype(np.int64), shift) +
                                              1j * reduce(part.imag.astype(np.int64), shift))

    def history(self, position, length, word):
        """The last length samples of the position's phase, oldest first, with
        zeros before the carrier's cold opening."""
        source = self.word if word else self.full
        index = position - self.first - 2 * np.arange(length - 1, -1, -1)
        out = np.zeros(length, complex)
        start = self.cold_start[position - self.first] if 0 <= position - self.first < len(source) else -1
        ok = (index >= 0) & (index < len(source))
        if start >= 0:
            ok &= index + self.first >= start
        out[ok] = source[index[ok]]
        return out


def metric(samples, points):
    terms = samples * np.conj(points)
    segments = terms.reshape(-1, SEG).sum(axis=1)
    c = float(np.sum(np.abs(segments) ** 2))
    p = float(np.sum(np.abs(samples) ** 2))
    return c, p


def window(length, aperture):
    return 2 * (FILL + length - 1 - MARGIN), 2 * (FILL + 2 * aperture + length - 1 + MARGIN) + 1


def run_detector(carrier, queue, uw, word):
    """Outcomes of the opened bursts of one carrier in order. Each burst is
    searched from the item after the one that finished the burst before it."""
    results = {}
    free_from = -10**9
    for b in queue:
        length, threshold, points = uw[b["uw"]]
        first, last = window(length, b["aperture"])
        base = 2 * b["tap_s0"]
        start = max(base + first, free_from)
        metrics = {}
        outcome = None
        position = start
        pass_at = None
        while outcome is None:
            offset = position - base
            c, p = metric(carrier.history(position, length, word), points[:length])
            metrics[offset] = (c, p)
            if pass_at is None:
                if first <= offset <= last and 4096 * c >= threshold * length * p:
                    pass_at = offset
                elif offset >= last:
                    outcome = ("missed", None, position)
            elif offset in (pass_at + SEARCH, pass_at + SEARCH + 1):
                peak = pass_at
                for k in range(pass_at + 1, pass_at + SEARCH + 1):
                    if k not in metrics:
                        metrics[k] = metric(carrier.history(base + k, length, word), points[:length])
                    ck, pk = metrics[k]
                    cb, pb = metrics[peak]
                    if ck * pb > cb * pk:
                        peak = k
                if offset == pass_at + SEARCH + 1 or peak != pass_at + SEARCH:
                    outcome = ("detected", base + peak, position)
            position += 1
        results[b["seq"]] = outcome[:2]
        free_from = outcome[2] + 1
    return results


def best_near(carrier, b, uw):
    """Largest full-precision C / (L P) within three half symbols of the sent
    UW end, and the vertex of the metric there in symbols from the nearest
    sample of either phase."""
    length, _, points = uw[b["uw"]]
    expected = 2 * (b["tap_s0"] + FILL + b["aperture"] + b["delta"] + b["tau"] + length - 1)
    centre = int(round(expected))
    values = {}
    for position in range(centre - 5, centre + 6):
        c, p = metric(carrier.history(position, length, False), points[:length])
        values[position] = c / (length * p) if p > 0 else 0.0
    best = max(range(centre - 3, centre + 4), key=lambda k: values[k])
    early, peak, late = values[best - 1], values[best], values[best + 1]
    curve = early - 2 * peak + late
    vertex = 0.5 * (early - late) / curve if curve < 0 else 0.0
    return peak, 0.5 * abs(vertex)


def wilson(k, n, z=1.96):
    if n == 0:
        return 0.0, 0.0
    p = k / n
    centre = (p + z * z / (2 * n)) / (1 + z * z / n)
    half = z * np.sqrt(p * (1 - p) / n + z * z / (4 * n * n)) / (1 + z * z / n)
    return centre - half, centre + half


def table(title, groups):
    print(f"\n{title}")
    print(f"  {'group':<44} {'sent':>5} {'top':>5} {'rate':>6} {'95% interval':>15}")
    for name, hits in groups:
        n, k = len(hits), int(sum(hits))
        low, high = wilson(k, n)
        rate = k / n if n else 0.0
        print(f"  {name:<44} {n:5d} {k:5d} {rate:6.3f}   {low:.3f} to {high:.3f}")


def main():
    folder = pathlib.Path(sys.argv[1])
    bursts, mf, uw = load(folder)
    carriers = sorted({b["carrier"] for b in bursts})
    by_carrier = {c: sorted([b for b in bursts if b["carrier"] == c], key=lambda b: b["seq"]) for c in carriers}

    rows = []
    agree = {True: 0, False: 0}
    full_agree = 0
    shifts = set()
    for c in carriers:
        queue = [b for b in by_carrier[c] if b["tap_s0"] >= 0]
        items = mf[mf[:, 0] == c]
        if len(items) == 0 or not queue:
            continue
        colds = [b["tap_s0"] for b in queue if b["tap_cold"]]
        carrier = Carrier(items, colds)
        shifts.update(carrier.shift.values())
        word = run_detector(carrier, queue, uw, True)
        full = run_detector(carrier, queue, uw, False)
        previous = None
        for b in by_carrier[c]:
            if b["tap_s0"] < 0:
                continue
            top = b["status"] == 0
            model = word[b["seq"]][0] == "detected"
            agree[top == model] += 1
            if not b["present"]:
                continue
            full_hit = full[b["seq"]][0] == "detected"
            full_agree += full_hit == top
            peak, residual = best_near(carrier, b, uw)
            # Whether the UW continues the symbol grid of the carrier's last
            # sent burst, which the lane tracked when that burst was detected
            on_grid = False
            if previous is not None:
                gap = (b["t0"] - previous["t0"] - previous["nsym"] * previous["period"]) / b["period"]
                on_grid = abs(gap - round(gap)) < 1e-6 and previous["status"] == 0 and not b["tap_cold"]
            rows.append(dict(b, top=top, model=model, full=full_hit, peak=peak, residual=residual,
                             on_grid=on_grid))
            previous = b

    print(f"{folder}: {len(rows)} bursts sent, detected {sum(r['top'] for r in rows)}")
    print(f"detector model at 9 bits on the tapped items agrees with the records on "
          f"{agree[True]} of {agree[True] + agree[False]} openings (signal and noise)")
    print(f"full precision on the same items detects {sum(r['full'] for r in rows)}, "
          f"and agrees with the records on {full_agree}")

    table("By opening", [
        ("cold", [r["top"] for r in rows if r["tap_cold"]]),
        ("warm, on the grid of a detected burst", [r["top"] for r in rows if r["on_grid"]]),
        ("warm, other", [r["top"] for r in rows if not r["tap_cold"] and not r["on_grid"]]),
    ])
    edges = [0.0, 0.05, 0.10, 0.15, 0.20, 0.26]
    table("By the metric's vertex from the nearest sample (symbols)", [
        (f"{lo:.2f} to {hi:.2f}", [r["top"] for r in rows if lo <= r["residual"] < hi])
        for lo, hi in zip(edges[:-1], edges[1:])
    ])
    table("By the vertex, bursts on the grid of a detected burst", [
        (f"{lo:.2f} to {hi:.2f}", [r["top"] for r in rows if r["on_grid"] and lo <= r["residual"] < hi])
        for lo, hi in zip(edges[:-1], edges[1:])
    ])
    table("By the vertex, other bursts", [
        (f"{lo:.2f} to {hi:.2f}", [r["top"] for r in rows if not r["on_grid"] and lo <= r["residual"] < hi])
        for lo, hi in zip(edges[:-1], edges[1:])
    ])
    table("By frequency offset (fraction of Rs)", [
        (f"{lo:.4f} to {hi:.4f}", [r["top"] for r in rows if lo <= abs(r["f_off"]) < hi])
        for lo, hi in [(0, 0.0025), (0.0025, 0.005), (0.005, 0.0075), (0.0075, 0.0101)]
    ])
    table("By symbol period (clocks)", [
        (f"{p:g}", [r["top"] for r in rows if abs(r["period"] - p) < 1e-6]) for p in (20.0, 32.0)
    ])
    table("By UW start in the aperture (symbols from S)", [
        (name, [r["top"] for r in rows if lo <= abs(r["delta"] + r["tau"]) < hi])
        for name, lo, hi in [("0 to 4", 0, 4), ("4 to 8", 4, 8), ("8 to 12", 8, 12), ("12 to 16.5", 12, 16.6)]
    ])
    table("By lane", [
        ("lane 0", [r["top"] for r in rows if r["carrier"] < 8]),
        ("lane 1", [r["top"] for r in rows if r["carrier"] >= 8]),
    ])
    print(f"\ncarrier scale shifts after cold openings: {sorted(shifts)}")
    near = [r["peak"] for r in rows if r["residual"] < 0.05]
    print(f"mean peak C / (L P) with the vertex below 0.05 symbols: {np.mean(near):.4f} over {len(near)}")
    with open(folder / "detect_split.txt", "w") as out:
        out.write("carrier seq period cold on_grid delta tau f_off residual peak top model full\n")
        for r in rows:
            out.write(f"{r['carrier']} {r['seq']} {r['period']:g} {r['tap_cold']} {int(r['on_grid'])} "
                      f"{r['delta']} {r['tau']:.4f} {r['f_off']:.5f} {r['residual']:.4f} {r['peak']:.4f} "
                      f"{int(r['top'])} {int(r['model'])} {int(r['full'])}\n")


if __name__ == "__main__":
    main()
