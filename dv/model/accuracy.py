#!/usr/bin/env python3
# =============================================================================
# accuracy.py : floating-point model of ranges and pile-up correction
# =============================================================================
"""Reads the histograms that the transaction model binned and the echoes the
block reported, one file a row, recomputes every echo in floating point and
checks that 99% of the ranges lie within a quarter of a fine bin of the model,
over at least 1,000 echoes. It also checks each pixel's ambient field against
the Coates-corrected coarse histogram.

The fine windows lie where the zoom controller placed them, which is an
integer rule on the coarse candidates, so their starts come from the integer
lane model. Pile-up correction, filter, ambient, peak and interpolation are
floating point. In a filtered row the correction also counts the pixel's
coarse coincidence rejects, spread evenly over the coarse range, and divides
out the neighbors' live fraction, as the lanes do.

Exit status: 0 pass, 1 a check missed, 2 the files could not be measured. With
--measure a missed target exits 0, so a measurement test fails only when it
cannot measure.
"""
import argparse
import os
import sys

import numpy as np
from scipy import ndimage, stats

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import lane_fixed  # noqa: E402

MM_PER_STEP = 9.3685
RANGE_TOLERANCE = 0.25
RANGE_SHARE = 0.99
MIN_ECHOES = 1000
AMBIENT_TOLERANCE = 0.10
AMBIENT_FLOOR = 0.5
AMBIENT_MAX = 65535 / 16.0  # largest value of the record's UQ12.4 field
NUM_ECHOES = 4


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
        self.min_signal = 1
        self.k_thresh = 1024
        self.coinc_en = 0
        self.coinc_min = 1
        self.coinc_window = 0
        self.totals = {}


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
            elif kind == 'min_signal':
                row.min_signal = int(words[1])
            elif kind == 'k_thresh':
                row.k_thresh = int(words[1])
            elif kind == 'taps':
                row.taps = [int(w) for w in words[1:]]
            elif kind == 'coinc':
                row.coinc_en, row.coinc_min, row.coinc_window = map(int, words[1:4])
            elif kind == 'totals':
                # coarse reject, fine reject, coarse out-of-window, fine out-of-window
                row.totals[int(words[1])] = tuple(int(w) for w in words[2:6])
            elif kind == 'coarse':
                row.coarse[int(words[1])] = np.array(words[2:], dtype=float)
            elif kind == 'fine':
                pixel, window, start = map(int, words[1:4])
                row.fine.setdefault(pixel, {})[window] = (start, np.array(words[4:], dtype=float))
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


def lane_cfg(row):
    """Row set in the form of the integer lane model."""
    cfg = row.cfg
    return dict(coarse_bins=cfg['coarse_bins'], coarse_width=cfg['coarse_width'],
                fine_bins=cfg['fine_bins'], fine_width=cfg['fine_width'], num_windows=NUM_ECHOES,
                coarse_spads_log2=cfg['coarse_spads_log2'], fine_spads_log2=cfg['fine_spads_log2'],
                coarse_dead_span=cfg['coarse_dead'], fine_dead_span=cfg['fine_dead'],
                ambient_min_bins=row.ambient_min, min_signal=row.min_signal,
                num_taps=cfg['num_taps'], taps=row.taps + [0] * 8, k_thresh=row.k_thresh,
                interp_parabola=cfg['parabola'], walk=[0] * 64, coinc_en=row.coinc_en,
                coinc_min=row.coinc_min, num_pixels=cfg['num_pixels'])


def coarse_reject(row, pixel):
    """Coarse coincidence reject total of a pixel, 0 in an unfiltered row."""
    if not row.coinc_en:
        return 0
    if pixel not in row.totals:
        raise ValueError(f'filtered row without the totals of pixel {pixel}')
    return row.totals[pixel][0]


def neighbor_power(row, pixel):
    if not row.coinc_en:
        return 0
    if row.coinc_min < 2 or pixel in (0, row.cfg['num_pixels'] - 1):
        return 1
    return 2


# -----------------------------------------------------------------------------
# Floating-point lane
# -----------------------------------------------------------------------------
def matched_filter(bins, taps):
    """Template correlation with the ends padded by replication."""
    centre = (len(taps) - 1) >> 1
    weights = np.asarray(taps, dtype=float)
    # correlate1d centres the weights at len // 2, so shift the origin to tap A
    return ndimage.correlate1d(np.asarray(bins, dtype=float), weights, mode='nearest',
                               origin=centre - (len(taps) // 2))


def coates(hist, denom, spads, dead, seed=None, power=0):
    """Corrected bins h x D x SPADS / live, live clamped at one, times the
    neighbors' inverse live fraction to the given power."""
    total = float(denom * spads)
    sums = np.concatenate(([0.0], np.cumsum(hist)))
    index = np.arange(len(hist))
    before = sums[index] - (sums[np.maximum(index - dead, 0)] if dead > 0 else 0.0)
    if seed is not None:
        before = before + seed
    live = np.maximum(total - before, 1.0)
    return hist * total / live * (total / live) ** power


def coarse_rejects(row, pixel):
    """Coarse rejects in the dead span of each coarse bin, uniform over the range."""
    cfg = row.cfg
    density = coarse_reject(row, pixel) / min(max(cfg['coarse_bins'], 128), 512)
    index = np.arange(cfg['coarse_bins'])
    return density * np.minimum(index, min(cfg['coarse_dead'], 128))


def fine_rejects(row, pixel, start):
    """Coarse rejects in the dead span of each fine bin, in coarse counts."""
    cfg = row.cfg
    density = coarse_reject(row, pixel) / min(max(cfg['coarse_bins'], 128), 512)
    fwid = 1 << cfg['fine_width']
    times = start + np.arange(cfg['fine_bins']) * fwid
    return density * np.minimum(cfg['fine_dead'] * fwid, times) / (16 << cfg['coarse_width'])


def coarse_corrected(row, pixel, raw):
    cfg = row.cfg
    return coates(raw, max(cfg['coarse_valid'], 1), 1 << cfg['coarse_spads_log2'], cfg['coarse_dead'],
                  coarse_rejects(row, pixel), neighbor_power(row, pixel))


def coarse_before(raw, step, cstep):
    """Coarse events before a time, linear inside a coarse bin."""
    sums = np.concatenate(([0.0], np.cumsum(raw)))
    k = np.minimum(np.floor(step / cstep).astype(int), len(raw))
    part = np.where(k < len(raw), raw[np.minimum(k, len(raw) - 1)] * (step - k * cstep) / cstep, 0.0)
    return sums[k] + part


def fine_seed(row, pixel, start):
    """Coarse events before the window that lie in the dead span of each fine bin."""
    cfg = row.cfg
    fwid = 1 << cfg['fine_width']
    cstep = 16 << cfg['coarse_width']
    times = start + np.arange(cfg['fine_bins']) * fwid
    if cfg['fine_dead'] > 0:
        lower = np.clip(times - cfg['fine_dead'] * fwid, 0, start)
    else:
        lower = np.zeros(len(times))
    raw = row.coarse[pixel]
    seed = coarse_before(raw, np.float64(start), cstep) - coarse_before(raw, lower.astype(float), cstep)
    seed = seed + fine_rejects(row, pixel, start)
    return seed * cfg['fine_valid'] / max(cfg['coarse_valid'], 1)


def coarse_ambient(row, corrected):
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
                    kept.sort(key=lambda c: -c[1])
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
        excluded[max(i - centre, 0):min(i - centre + span, bins)] = True
    outside = bins - int(excluded.sum())
    if outside < max(row.ambient_min, 1):
        return corrected.sum() / bins
    return max(corrected.sum() - corrected[excluded].sum(), 0.0) / outside


def fine_reference(row, pixel, start, hist, ambient_coarse):
    """Floating-point echo time in steps and signal of one fine window."""
    cfg = row.cfg
    fwid = 1 << cfg['fine_width']
    cstep = 16 << cfg['coarse_width']
    ratio = cfg['fine_valid'] / max(cfg['coarse_valid'], 1)
    corrected = coates(hist, cfg['fine_valid'], 1 << cfg['fine_spads_log2'], cfg['fine_dead'],
                       fine_seed(row, pixel, start), neighbor_power(row, pixel))
    ambient = ambient_coarse * fwid / cstep * ratio

    filtered = matched_filter(corrected, row.taps)
    peak = int(np.argmax(filtered))
    half = len(row.taps) >> 1
    lo = max(0, peak - half)
    hi = min(len(corrected), peak + half + 1)
    signal = np.maximum(corrected[lo:hi] - ambient, 0.0)
    offset = float(np.dot(np.arange(lo, hi) - peak, signal) / signal.sum()) if signal.sum() > 0 else 0.0
    if cfg['parabola']:
        padded = matched_filter(np.concatenate(([corrected[0]], corrected, [corrected[-1]])), row.taps)
        y0, y1, y2 = padded[peak], padded[peak + 1], padded[peak + 2]
        denom = 2.0 * y1 - y0 - y2
        if denom > 0:
            offset = (y2 - y0) / (2.0 * denom)
    offset = min(max(offset, -0.5), 0.5)
    return start + (peak + 0.5 + offset) * fwid, signal.sum()


# -----------------------------------------------------------------------------
# Comparison
# -----------------------------------------------------------------------------
class Tally:
    def __init__(self):
        self.compared = 0
        self.within = 0
        self.no_signal = 0
        self.integer = 0
        self.integer_same = 0
        self.integer_extra = 0
        self.against_integer = False
        self.clamped = 0
        self.unplaced = 0
        self.moved = 0
        self.ambient_bad = 0
        self.ambient_capped = 0
        self.pixels = 0
        self.lines = []

    def note(self, line):
        if len(self.lines) < 12:
            self.lines.append(line)


def check_row(row, tally):
    cfg = row.cfg
    lanes = lane_cfg(row)
    fwid = 1 << cfg['fine_width']
    span = cfg['fine_bins'] * fwid

    for pixel, raw in row.coarse.items():
        tally.pixels += 1
        corrected = coarse_corrected(row, pixel, raw)
        ambient = coarse_ambient(row, corrected)
        if pixel in row.pixels and cfg['coarse_valid'] > 0:
            seen = row.pixels[pixel][0] / 16.0
            # the record field saturates, so a larger ambient is compared at its maximum
            expected = min(ambient, AMBIENT_MAX)
            tally.ambient_capped += ambient > AMBIENT_MAX
            if abs(seen - expected) > max(AMBIENT_TOLERANCE * expected, AMBIENT_FLOOR):
                tally.ambient_bad += 1
                tally.note(f'pixel {pixel} ambient: model {ambient:.3f}, seen {seen:.3f} counts a bin')

        zoom = lane_fixed.coarse(lanes, [int(v) for v in raw], cfg['coarse_valid'], NUM_ECHOES, 0, pixel,
                                 coarse_reject(row, pixel))
        dumped = row.fine.get(pixel, {})
        windows = []
        for w, start in enumerate(zoom['windows']):
            if start is None:
                continue
            if w in dumped and dumped[w][0] != start:
                tally.moved += 1
            hist = dumped[w][1] if w in dumped else np.zeros(cfg['fine_bins'])
            windows.append((start, hist[:cfg['fine_bins']]))

        # integer model of the same windows, walk table taken as zero
        hists = {w: [int(v) for v in dumped[w][1]] for w in dumped}
        fixed = lane_fixed.fine(lanes, zoom, hists, {}, cfg['fine_valid'], NUM_ECHOES)
        block = [e for e in row.echoes if e[0] == pixel]
        for k, m in enumerate(fixed['echoes']):
            fields = (m['range_mm'], m['intensity'], m['pulse_width'], m['confidence'],
                      int(m['at_edge']), int(m['clamped']), int(m['saturated']))
            tally.integer += 1
            tally.integer_same += k < len(block) and tuple(block[k][2:]) == fields
        tally.integer_extra += max(len(block) - len(fixed['echoes']), 0)

        echoes = block
        if tally.against_integer:
            echoes = [(pixel, k, m['range_mm'], 0, 0, 0, 0, int(m['clamped']), int(m['saturated']))
                      for k, m in enumerate(fixed['echoes'])]
        for echo in echoes:
            _, slot, range_mm, _, _, _, _, clamped, saturated = echo
            if clamped or saturated:
                tally.clamped += 1
                continue
            seen = range_mm / MM_PER_STEP
            # windows abut, so take the one nearest to the echo
            match = sorted(windows, key=lambda win: max(win[0] - seen, seen - win[0] - span, 0.0))
            if not match or not match[0][0] - fwid <= seen < match[0][0] + span + fwid:
                tally.unplaced += 1
                tally.note(f'pixel {pixel} slot {slot}: {seen:.2f} steps lies in no placed window')
                continue
            start, hist = match[0]
            expected, signal = fine_reference(row, pixel, start, hist, ambient)
            if signal <= 0.0:
                tally.no_signal += 1
                continue
            tally.compared += 1
            if abs(seen - expected) <= RANGE_TOLERANCE * fwid:
                tally.within += 1
            else:
                tally.note(f'pixel {pixel} slot {slot}: model {expected:.2f} steps, seen {seen:.2f}, '
                           f'tolerance {RANGE_TOLERANCE * fwid:.2f}')


def report(name, tally, measure, min_echoes):
    for line in tally.lines:
        print(line)
    if tally.compared == 0:
        print(f'{name}: no echo to compare')
        return 2
    share = tally.within / tally.compared
    met = share >= RANGE_SHARE
    # the target counts over 1,000 echoes or more, and a smaller run checks only
    enough = tally.compared >= min_echoes
    note = '' if enough else f' (only {tally.compared} of {min_echoes} echoes)'
    print(f'MEASURE {name} {100.0 * share:.2f} % target {100.0 * RANGE_SHARE:.0f} '
          f'{"met" if met and enough else "missed"}{note}')
    print(f'{name}: {tally.compared} echoes, {tally.within} within a quarter fine bin, '
          f'{tally.no_signal} with no signal in the model, {tally.clamped} clamped or saturated, '
          f'{tally.unplaced} outside every placed window, '
          f'{tally.moved} dumped window starts unlike the placement, '
          f'{tally.ambient_bad} ambient mismatches of {tally.pixels} pixels, '
          f'{tally.ambient_capped} ambient beyond the field maximum')
    print(f'{name}: {tally.integer_same} of {tally.integer} echoes of the integer lane model equal the '
          f'echo slot seen, {tally.integer_extra} more echoes seen')
    if tally.unplaced or tally.ambient_bad:
        met = False
    if met or measure:
        return 0
    return 1


# -----------------------------------------------------------------------------
# Self-test on synthetic rows
# -----------------------------------------------------------------------------
def synthetic(path, shift, rng):
    coarse_bins, coarse_width, fine_bins, fine_width = 128, 0, 32, 1
    shots = 64
    cstep, fwid = 16 << coarse_width, 1 << fine_width
    row = Row()
    row.taps = [1, 2, 1]
    row.cfg = dict(coarse_bins=coarse_bins, coarse_width=coarse_width, fine_bins=fine_bins,
                   fine_width=fine_width, coarse_valid=shots, fine_valid=shots,
                   coarse_spads_log2=4, fine_spads_log2=4, coarse_dead=4, fine_dead=32,
                   num_taps=3, parabola=0, num_pixels=8)
    edges = np.arange(coarse_bins * cstep + 1)
    lines = ['cfg ' + ' '.join(str(v) for v in row.cfg.values())]
    for pixel in range(8):
        target = 300.0 + 170.0 * pixel + 0.37 * pixel
        # photon rate a step: flat ambient and a Gaussian pulse of 3 steps
        rate = 0.0005 + 0.3 * np.diff(stats.norm.cdf(edges, loc=target, scale=3.0))
        row.coarse[pixel] = rng.poisson(rate.reshape(coarse_bins, cstep).sum(axis=1) * shots).astype(float)
        lines.append(f'coarse {pixel} ' + ' '.join(str(int(v)) for v in row.coarse[pixel]))
        zoom = lane_fixed.coarse(lane_cfg(row), [int(v) for v in row.coarse[pixel]], shots, NUM_ECHOES)
        start = zoom['windows'][0]
        fine_edges = start + np.arange(fine_bins + 1) * fwid
        per_fine = np.add.reduceat(rate, fine_edges[:-1])[:fine_bins] * shots
        hist = rng.poisson(per_fine).astype(float)
        lines.append(f'fine {pixel} 0 {start} ' + ' '.join(str(int(v)) for v in hist))
        corrected = coates(row.coarse[pixel], shots, 16, 4)
        ambient = coarse_ambient(row, corrected)
        expected, _ = fine_reference(row, pixel, start, hist, ambient)
        range_mm = int(round((expected + shift * fwid) * MM_PER_STEP))
        lines.append(f'pixel {pixel} {int(round(ambient * 16))} 0')
        lines.append(f'echo {pixel} 0 {range_mm} 0 0 0 0 0 0')
    with open(path, 'w') as handle:
        handle.write('\n'.join(lines) + '\n')


def saturated_ambient(seen):
    """One pixel whose corrected ambient lies beyond the record field."""
    row = Row()
    row.cfg = dict(coarse_bins=128, coarse_width=0, fine_bins=32, fine_width=1, coarse_valid=1,
                   fine_valid=1, coarse_spads_log2=0, fine_spads_log2=0, coarse_dead=0,
                   fine_dead=0, num_taps=3, parabola=0, num_pixels=1)
    row.coarse[0] = np.full(128, 5000.0)
    row.pixels[0] = (seen, 0)
    tally = Tally()
    check_row(row, tally)
    return tally.ambient_capped == 1 and tally.ambient_bad == 0


def filtered_rule_agrees(rng):
    """The floating-point rule of a filtered row against the integer lanes,
    on both neighbor powers, an end pixel and a fine window."""
    worst = 0.0
    for coinc_min, pixel in ((1, 5), (2, 5), (2, 0)):
        row = Row()
        row.cfg = dict(coarse_bins=256, coarse_width=1, fine_bins=64, fine_width=1, coarse_valid=512,
                       fine_valid=480, coarse_spads_log2=4, fine_spads_log2=4, coarse_dead=4,
                       fine_dead=32, num_taps=3, parabola=0, num_pixels=32)
        row.coinc_en, row.coinc_min = 1, coinc_min
        raw = rng.poisson(np.linspace(60.0, 20.0, 256)).astype(float)
        row.totals[pixel] = (int(4 * raw.sum()), 0, 0, 0)
        lanes = lane_cfg(row)
        zoom = lane_fixed.coarse(lanes, [int(v) for v in raw], 512, NUM_ECHOES, 0, pixel,
                                 row.totals[pixel][0])
        fixed = np.array(zoom['cbin'][:256]) / 256.0
        floating = coarse_corrected(row, pixel, raw)
        worst = max(worst, float(np.max(np.abs(fixed - floating) / np.maximum(floating, 1.0))))

        zoom['windows'] = [3000, None, None, None]
        fine_hist = rng.poisson(np.full(64, 8.0)).astype(float)
        row.coarse[pixel] = raw
        q, shift = lane_fixed.recip(512)
        rho = (480 * q) >> (21 - shift)
        m, _ = lane_fixed.measure(lanes, zoom, 0, [int(v) for v in fine_hist], 0, 480, 0, 0, rho)
        floating = coates(fine_hist, 480, 16, 32, fine_seed(row, pixel, 3000), neighbor_power(row, pixel))
        worst = max(worst, float(np.max(np.abs(np.array(m['cbin']) / 256.0 - floating)
                                        / np.maximum(floating, 1.0))))
    return worst


def selftest(folder):
    if not saturated_ambient(65535) or saturated_ambient(40000):
        print('accuracy self-test failed: ambient beyond the field maximum')
        return 1
    worst = filtered_rule_agrees(np.random.default_rng(11))
    # rounding of the integer reject terms and seeds stays well under a count
    if worst > 0.01:
        print(f'accuracy self-test failed: filtered rule differs from the integer lanes by {worst:.4f}')
        return 1
    print(f'accuracy self-test: filtered rule within {worst:.5f} of the integer lanes')
    rng = np.random.default_rng(7)
    good = f'{folder}/accuracy_selftest_good.txt'
    bad = f'{folder}/accuracy_selftest_bad.txt'
    synthetic(good, 0.0, rng)
    synthetic(bad, 0.4, rng)
    first, second = Tally(), Tally()
    check_row(parse(good), first)
    check_row(parse(bad), second)
    first_code = report('selftest_exact', first, False, 8)
    second_code = report('selftest_shifted', second, False, 8)
    if first_code == 0 and second_code == 1:
        print('accuracy self-test: exact echoes pass, shifted echoes fail')
        return 0
    print(f'accuracy self-test failed: exact {first_code}, shifted {second_code}')
    return 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('files', nargs='*')
    parser.add_argument('--name', default='accuracy')
    parser.add_argument('--measure', action='store_true')
    parser.add_argument('--min-echoes', type=int, default=MIN_ECHOES)
    parser.add_argument('--selftest', metavar='FOLDER')
    parser.add_argument('--integer', action='store_true',
                        help='compare the integer lane model instead of the echoes seen')
    args = parser.parse_args()
    if args.selftest:
        return selftest(args.selftest)
    if not args.files:
        print('no histogram file given')
        return 2
    tally = Tally()
    tally.against_integer = args.integer
    for path in args.files:
        try:
            row = parse(path)
        except (OSError, ValueError) as error:
            print(f'{args.name}: {error}')
            return 2
        check_row(row, tally)
    return report(args.name, tally, args.measure, args.min_echoes)


if __name__ == '__main__':
    sys.exit(main())
