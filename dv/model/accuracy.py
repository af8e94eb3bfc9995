#!/usr/bin/env python3
# =============================================================================
# accuracy.py : floating-point model of ranges and pile-up correction
# =============================================================================
"""Reads the histograms that the transaction model binned and the echoes the
block reported for one row, recomputes every echo in floating point and checks
that 99% of the ranges lie within a quarter of a fine bin of the model. It
also checks each pixel's ambient field against the Coates-corrected coarse
histogram.

Exit status: 0 pass, 1 a check missed, 2 the file could not be measured. With
--measure a missed target exits 0, so a measurement test fails only when it
cannot measure.
"""
import argparse
import sys

import numpy as np

MM_PER_STEP = 9.3685
RANGE_TOLERANCE = 0.25
RANGE_SHARE = 0.99
AMBIENT_TOLERANCE = 0.10
AMBIENT_FLOOR = 0.5


class Row:
    def __init__(self):
        self.cfg = {}
        self.coarse = {}
        self.fine = {}
        self.echoes = []
        self.pixels = {}
        self.targets = {}
        self.taps = [1, 2, 1]
        self.ambient_min = 32


def parse(path):
    row = Row()
    names = ['coarse_bins', 'coarse_width', 'fine_bins', 'fine_width', 'coarse_valid',
             'fine_valid', 'coarse_spads_log2', 'fine_spads_log2', 'coarse_dead',
             'fine_dead', 'num_taps', 'parabola', 'num_pixels']
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words:
                continue
            kind = words[0]
            if kind == 'cfg':
                row.cfg = dict(zip(names, map(int, words[1:])))
            elif kind == 'ambient_min':
                row.ambient_min = int(words[1])
            elif kind == 'taps':
                row.taps = [int(w) for w in words[1:]]
            elif kind == 'coarse':
                row.coarse[int(words[1])] = np.array(words[2:], dtype=float)
            elif kind == 'fine':
                pixel, window, start = map(int, words[1:4])
                row.fine.setdefault(pixel, []).append((window, start, np.array(words[4:], dtype=float)))
            elif kind == 'echo':
                row.echoes.append(tuple(int(w) for w in words[1:]))
            elif kind == 'pixel':
                row.pixels[int(words[1])] = (int(words[2]), int(words[3]))
            elif kind == 'target':
                row.targets.setdefault(int(words[1]), []).append(tuple(float(w) for w in words[2:]))
            else:
                raise ValueError(f'{path}:{number}: unknown line {kind}')
    if len(row.cfg) != len(names):
        raise ValueError(f'{path}: no complete cfg line')
    count = min(max(row.cfg['num_taps'], 1), 8)
    row.taps = (row.taps + [0] * 8)[:count]
    return row


def matched_filter(bins, taps):
    """Template correlation with the ends padded by replication."""
    centre = (len(taps) - 1) >> 1
    padded = np.concatenate((np.full(8, bins[0]), bins, np.full(8, bins[-1])))
    out = np.zeros(len(bins))
    for k, weight in enumerate(taps):
        out += weight * padded[8 - centre + k:8 - centre + k + len(bins)]
    return out


def coates(hist, denom, spads, dead, seed=0.0):
    """Corrected bins h x D x SPADS / live, live clamped at one."""
    total = float(denom * spads)
    sums = np.concatenate(([0.0], np.cumsum(hist)))
    index = np.arange(len(hist))
    if dead > 0:
        before = sums[index] - sums[np.maximum(index - dead, 0)]
    else:
        before = sums[index] + seed
    live = np.maximum(total - before, 1.0)
    return hist * total / live


def coarse_ambient(row, pixel, corrected):
    """Ambient a coarse bin outside the exclusion spans of the candidates."""
    taps = row.taps
    span = len(taps)
    centre = (span - 1) >> 1
    filtered = matched_filter(corrected, taps)
    bins = len(corrected)
    kept = []
    last = None
    for i in range(bins):
        if (i == 0 or filtered[i] > filtered[i - 1]) and (i == bins - 1 or filtered[i] >= filtered[i + 1]):
            if last is not None and i - last[0] < span:
                if filtered[i] > last[1]:
                    kept.remove(last)
                    last = (i, filtered[i])
                    kept.append(last)
                continue
            candidate = (i, filtered[i])
            kept.append(candidate)
            kept.sort(key=lambda c: -c[1])
            if len(kept) > 8:
                dropped = kept.pop()
                if dropped is candidate:
                    continue
            last = candidate
    excluded = np.zeros(bins, dtype=bool)
    for i, _ in kept:
        for k in range(span):
            j = i - centre + k
            if 0 <= j < bins:
                excluded[j] = True
    outside = bins - int(excluded.sum())
    if outside < max(row.ambient_min, 1):
        return corrected.sum() / bins
    return max(corrected.sum() - corrected[excluded].sum(), 0.0) / outside


def fine_reference(row, pixel, start, hist, ambient_coarse):
    """Floating-point echo time in steps for one fine window."""
    cfg = row.cfg
    fwid = 1 << cfg['fine_width']
    cstep = 16 << cfg['coarse_width']
    d_coarse = max(cfg['coarse_valid'], 1)
    d_fine = cfg['fine_valid']
    ratio = d_fine / d_coarse

    # dead-span seed from the coarse pass, scaled to fine shots
    raw = row.coarse[pixel]
    full = start // cstep
    seed = raw[:full].sum() + raw[full] * ((start % cstep) / cstep) if full < len(raw) else raw.sum()
    seed *= ratio
    corrected = coates(hist, d_fine, 1 << cfg['fine_spads_log2'], cfg['fine_dead'],
                       seed if cfg['fine_dead'] == 0 else 0.0)
    ambient = ambient_coarse * fwid / cstep * ratio

    filtered = matched_filter(corrected, row.taps)
    peak = int(np.argmax(filtered))
    half = len(row.taps) >> 1
    lo = max(0, peak - half)
    hi = min(len(corrected), peak + half + 1)
    signal = np.maximum(corrected[lo:hi] - ambient, 0.0)
    centroid = float(np.dot(np.arange(lo, hi) - peak, signal) / signal.sum()) if signal.sum() > 0 else 0.0
    offset = centroid
    if cfg['parabola']:
        y0 = filtered[peak - 1] if peak > 0 else filtered[0]
        y2 = filtered[peak + 1] if peak < len(filtered) - 1 else filtered[-1]
        denom = 2.0 * filtered[peak] - y0 - y2
        if denom > 0:
            offset = (y2 - y0) / (2.0 * denom)
    offset = min(max(offset, -0.5), 0.5)
    return start + (peak + 0.5 + offset) * fwid, signal.sum() / max(d_fine, 1)


def check(row, name, measure):
    cfg = row.cfg
    fwid = 1 << cfg['fine_width']
    span = cfg['fine_bins'] * fwid
    misses = 0
    unplaced = 0
    within = 0
    compared = 0
    lines = []

    ambient_bad = 0
    ambient_of = {}
    for pixel, raw in row.coarse.items():
        corrected = coates(raw, max(cfg['coarse_valid'], 1), 1 << cfg['coarse_spads_log2'], cfg['coarse_dead'])
        ambient_of[pixel] = coarse_ambient(row, pixel, corrected)
        if pixel in row.pixels and cfg['coarse_valid'] > 0:
            seen = row.pixels[pixel][0] / 16.0
            expected = ambient_of[pixel]
            if abs(seen - expected) > max(AMBIENT_TOLERANCE * expected, AMBIENT_FLOOR):
                ambient_bad += 1
                if ambient_bad <= 10:
                    lines.append(f'pixel {pixel} ambient: model {expected:.3f}, seen {seen:.3f} counts a bin')

    for pixel, slot, range_mm, intensity, width, confidence, edge, clamped, saturated in row.echoes:
        if clamped or saturated:
            continue
        seen = range_mm / MM_PER_STEP
        window = None
        for w, start, hist in row.fine.get(pixel, []):
            if start - fwid <= seen < start + span + fwid:
                window = (w, start, hist)
                break
        if window is None:
            unplaced += 1
            continue
        compared += 1
        expected, _ = fine_reference(row, pixel, window[1], window[2], ambient_of.get(pixel, 0.0))
        if abs(seen - expected) <= RANGE_TOLERANCE * fwid:
            within += 1
        else:
            misses += 1
            if misses <= 10:
                lines.append(f'pixel {pixel} slot {slot}: model {expected:.2f} steps, seen {seen:.2f}, '
                             f'tolerance {RANGE_TOLERANCE * fwid:.2f}')

    for line in lines:
        print(line)
    if compared == 0:
        print(f'{name}: no echo to compare')
        return 2
    share = within / compared
    met = share >= RANGE_SHARE and ambient_bad == 0
    print(f'MEASURE {name} {100.0 * share:.2f} % target {100.0 * RANGE_SHARE:.0f} {"met" if share >= RANGE_SHARE else "missed"}')
    print(f'{name}: {compared} echoes, {within} within a quarter fine bin, '
          f'{unplaced} in windows without counts, not compared, '
          f'{ambient_bad} ambient mismatches of {len(row.coarse)} pixels')
    if met or measure:
        return 0
    return 1


# -----------------------------------------------------------------------------
# Self-test on synthetic rows
# -----------------------------------------------------------------------------
def synthetic(path, shift):
    rng = np.random.default_rng(7)
    coarse_bins, coarse_width, fine_bins, fine_width = 128, 0, 32, 1
    shots = 64
    cstep, fwid = 16 << coarse_width, 1 << fine_width
    row = Row()
    row.taps = [1, 2, 1]
    row.cfg = dict(coarse_bins=coarse_bins, coarse_width=coarse_width, fine_bins=fine_bins,
                   fine_width=fine_width, coarse_valid=shots, fine_valid=shots,
                   coarse_spads_log2=0, fine_spads_log2=0, coarse_dead=0, fine_dead=0,
                   num_taps=3, parabola=0, num_pixels=8)
    steps = np.arange(coarse_bins * cstep)
    for pixel in range(8):
        target = 300.0 + 170.0 * pixel + 0.37 * pixel
        rate = 0.0005 + 0.3 * np.exp(-0.5 * ((steps - target) / 3.0) ** 2) / (3.0 * np.sqrt(2 * np.pi))
        row.coarse[pixel] = rng.poisson(rate.reshape(coarse_bins, cstep).sum(axis=1) * shots).astype(float)
        start = int(target - fine_bins * fwid / 2) // fwid * fwid
        edges = start + np.arange(fine_bins + 1) * fwid
        per_fine = np.array([rate[lo:hi].sum() for lo, hi in zip(edges[:-1], edges[1:])]) * shots
        row.fine[pixel] = [(0, start, rng.poisson(per_fine).astype(float))]
    with open(path, 'w') as handle:
        handle.write('cfg ' + ' '.join(str(v) for v in row.cfg.values()) + '\n')
        for pixel in range(8):
            corrected = coates(row.coarse[pixel], shots, 1, 0)
            ambient = coarse_ambient(row, pixel, corrected)
            _, start, hist = row.fine[pixel][0]
            expected, _ = fine_reference(row, pixel, start, hist, ambient)
            range_mm = int(round((expected + shift * fwid) * MM_PER_STEP))
            handle.write(f'coarse {pixel} ' + ' '.join(str(int(v)) for v in row.coarse[pixel]) + '\n')
            handle.write(f'fine {pixel} 0 {start} ' + ' '.join(str(int(v)) for v in hist) + '\n')
            handle.write(f'pixel {pixel} {int(round(ambient * 16))} 0\n')
            handle.write(f'echo {pixel} 0 {range_mm} 0 0 0 0 0 0\n')


def selftest(folder):
    good = f'{folder}/accuracy_selftest_good.txt'
    bad = f'{folder}/accuracy_selftest_bad.txt'
    synthetic(good, 0.0)
    synthetic(bad, 0.4)
    first = check(parse(good), 'selftest_exact', False)
    second = check(parse(bad), 'selftest_shifted', False)
    if first == 0 and second == 1:
        print('accuracy self-test: exact echoes pass, shifted echoes fail')
        return 0
    print(f'accuracy self-test failed: exact {first}, shifted {second}')
    return 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('files', nargs='*')
    parser.add_argument('--name', default='accuracy')
    parser.add_argument('--measure', action='store_true')
    parser.add_argument('--selftest', metavar='FOLDER')
    args = parser.parse_args()
    if args.selftest:
        return selftest(args.selftest)
    if not args.files:
        print('no histogram file given')
        return 2
    worst = 0
    for path in args.files:
        try:
            row = parse(path)
        except (OSError, ValueError) as error:
            print(f'{args.name}: {error}')
            return 2
        worst = max(worst, check(row, args.name, args.measure))
    return worst


if __name__ == '__main__':
    sys.exit(main())
