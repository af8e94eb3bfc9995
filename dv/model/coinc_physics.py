#!/usr/bin/env python3
# =============================================================================
# coinc_physics.py : photon physics of the neighbor coincidence filter
# =============================================================================
"""Monte Carlo of the photons behind a filtered row, written from the physics
and not from the lanes' pile-up rule: Poisson arrivals on every SPAD of a
pixel, non-paralyzable dead time, a pulse of an extended target over adjacent
pixels, and the partner test of the filter (same shot, adjacent pixel,
calibrated times within W). It gives the surviving fractions of ambient and
echo detections, the expected binned counts and reject totals, and the flat
ambient that an ideal correction returns.

Modes:
  --range             flatness of the corrected ambient over ambient rate and
                      dead time, the table behind the filter's stated range
  FILE                check of a row the testbench dumped against the model
  --selftest FOLDER   the check on rows drawn by the model itself, one as
                      drawn and one with its rejects raised by a tenth

Exit status: 0 pass, 1 a check missed, 2 the file could not be checked.
"""
import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import accuracy  # noqa: E402
import lane_fixed  # noqa: E402

# statistical bound of every comparison, in standard deviations
Z_LIMIT = 4.0

# the corrected ambient is flat when every quarter of the range lies within
# this fraction of the ideal flat value
FLAT_FRACTION = 0.10

# shots the model draws for every shot of the row it checks
MODEL_FACTOR = 16


# -----------------------------------------------------------------------------
# Scene
# -----------------------------------------------------------------------------
class Scene:
    """One row of the sensor model. Times are TDC steps, corrected times count
    from the laser emission, and rates are photons a step on a whole pixel."""

    def __init__(self, **settings):
        self.pixels = 32
        self.spads = 16
        self.dead_steps = 64
        self.pulse_sigma = 3.0
        self.coarse_bins = 512
        self.coarse_width = 0
        self.dither_mask = 255
        self.ref_base = 48.0
        self.ref_sigma = 1.5
        self.ref_limit = 128
        self.window = 16
        self.coinc_min = 1
        self.ambient = np.zeros(self.pixels)
        self.targets = []
        for name, value in settings.items():
            setattr(self, name, value)
        if np.isscalar(self.ambient):
            self.ambient = np.full(self.pixels, float(self.ambient))

    @property
    def bin_steps(self):
        return 16 << self.coarse_width

    @property
    def range_steps(self):
        return self.coarse_bins * self.bin_steps

    @property
    def gate_steps(self):
        return min(self.range_steps + self.dither_mask + self.ref_limit, 1 << 15)

    def need(self, pixel):
        """Neighbors with a partner that make a detection coincident."""
        return 1 if pixel in (0, self.pixels - 1) else self.coinc_min


# -----------------------------------------------------------------------------
# Monte Carlo
# -----------------------------------------------------------------------------
class Tally:
    """Counts of every chunk of shots, per pixel, so that the spread of the
    chunks gives the statistical error of any sum of them."""

    def __init__(self, scene, chunks, chunk_shots):
        shape = (chunks, scene.pixels)
        self.chunk_shots = chunk_shots
        self.binned = np.zeros(shape + (scene.coarse_bins,))
        self.detected = np.zeros(shape + (scene.coarse_bins,))
        self.reject = np.zeros(shape)
        self.out_of_window = np.zeros(shape)
        self.ambient_seen = np.zeros(shape)
        self.ambient_kept = np.zeros(shape)
        self.signal_seen = np.zeros(shape)
        self.signal_kept = np.zeros(shape)

    @property
    def shots(self):
        return self.binned.shape[0] * self.chunk_shots


def emissions(scene, shots, rng):
    dither = rng.integers(0, scene.dither_mask + 1, shots)
    ref = np.clip(np.floor(scene.ref_base + scene.ref_sigma * rng.standard_normal(shots) + 0.5),
                  0, scene.ref_limit)
    return (dither + ref).astype(np.int64)


def photons(scene, shots, rng):
    """Arrival times of every photon of every pixel, with its shot, pixel, SPAD
    and kind (0 ambient, 1 signal), raw times from the shot's trigger."""
    gate = scene.gate_steps
    emission = emissions(scene, shots, rng)
    counts = rng.poisson(np.outer(np.ones(shots), scene.ambient * gate))
    shot = np.repeat(np.repeat(np.arange(shots), scene.pixels), counts.ravel())
    pixel = np.repeat(np.tile(np.arange(scene.pixels), shots), counts.ravel())
    times = rng.uniform(0.0, gate, shot.size)
    kinds = np.zeros(shot.size, dtype=np.int8)
    parts = [(shot, pixel, times, kinds)]
    for first, last, when, signal in scene.targets:
        span = np.arange(first, last + 1)
        counts = rng.poisson(signal, (shots, span.size))
        shot_s = np.repeat(np.repeat(np.arange(shots), span.size), counts.ravel())
        pixel_s = np.repeat(np.tile(span, shots), counts.ravel())
        times_s = emission[shot_s] + when + scene.pulse_sigma * rng.standard_normal(shot_s.size)
        parts.append((shot_s, pixel_s, times_s, np.ones(shot_s.size, dtype=np.int8)))
    shot, pixel, times, kinds = (np.concatenate(column) for column in zip(*parts))
    spad = rng.integers(0, scene.spads, shot.size)
    return emission, shot, pixel, spad, times, kinds


def detect(scene, shots, shot, pixel, spad, times):
    """Mask of the photons that find their SPAD live. A detection makes the
    SPAD dead for the dead time, whether or not it lies inside the gate."""
    group = (shot * scene.pixels + pixel) * scene.spads + spad
    order = np.lexsort((times, group))
    group_sorted = group[order]
    times_sorted = times[order]
    starts = np.flatnonzero(np.r_[True, group_sorted[1:] != group_sorted[:-1]])
    sizes = np.diff(np.r_[starts, group_sorted.size])
    rank = np.arange(group_sorted.size) - np.repeat(starts, sizes)
    live_from = np.full(shots * scene.pixels * scene.spads, -np.inf)
    found = np.zeros(group_sorted.size, dtype=bool)
    by_rank = np.argsort(rank, kind='stable')
    bounds = np.searchsorted(rank[by_rank], np.arange(rank.max() + 2 if rank.size else 1))
    for r in range(len(bounds) - 1):
        at = by_rank[bounds[r]:bounds[r + 1]]
        hit = times_sorted[at] >= live_from[group_sorted[at]]
        found[at[hit]] = True
        live_from[group_sorted[at[hit]]] = times_sorted[at[hit]] + scene.dead_steps
    mask = np.zeros(group.size, dtype=bool)
    mask[order] = found
    return mask


def partners(scene, shot, pixel, corrected):
    """Neighbors of each detection that hold a partner within the window."""
    span = 1 << 16
    offset = 1 << 12
    key = (shot * scene.pixels + pixel) * span + corrected + offset
    ordered = np.sort(key)
    found = np.zeros(shot.size, dtype=np.int8)
    for side in (-1, 1):
        other = pixel + side
        valid = (other >= 0) & (other < scene.pixels)
        base = (shot * scene.pixels + other) * span + corrected + offset
        low = np.searchsorted(ordered, base - scene.window, 'left')
        high = np.searchsorted(ordered, base + scene.window, 'right')
        found += (valid & (high > low)).astype(np.int8)
    return found


def simulate(scene, shots, seed, chunk_shots=256, filtered=True):
    """Tally of the row over shots, drawn in chunks. Every detection is
    binned, rejected inside the range or out of the window."""
    rng = np.random.default_rng(seed)
    chunks = max(1, shots // chunk_shots)
    tally = Tally(scene, chunks, chunk_shots)
    need = np.array([scene.need(p) for p in range(scene.pixels)])
    for chunk in range(chunks):
        emission, shot, pixel, spad, times, kinds = photons(scene, chunk_shots, rng)
        seen = detect(scene, chunk_shots, shot, pixel, spad, times)
        seen &= (times >= 0.0) & (times < scene.gate_steps)
        shot, pixel, kinds = shot[seen], pixel[seen], kinds[seen]
        corrected = np.floor(times[seen]).astype(np.int64) - emission[shot]
        inside = (corrected >= 0) & (corrected < scene.range_steps)
        # a detection outside the coarse range is never filtered, but it is
        # still a partner of the others
        if filtered:
            kept = (partners(scene, shot, pixel, corrected) >= need[pixel]) | ~inside
        else:
            kept = np.ones(shot.size, dtype=bool)
        where = pixel * scene.coarse_bins + np.where(inside, corrected, 0) // scene.bin_steps
        size = scene.pixels * scene.coarse_bins
        shape = (scene.pixels, scene.coarse_bins)
        tally.detected[chunk] = np.bincount(where[inside], minlength=size).reshape(shape)
        tally.binned[chunk] = np.bincount(where[inside & kept], minlength=size).reshape(shape)
        per_pixel = lambda mask: np.bincount(pixel[mask], minlength=scene.pixels)  # noqa: E731
        tally.reject[chunk] = per_pixel(~kept)
        tally.out_of_window[chunk] = per_pixel(kept & ~inside)
        tally.ambient_seen[chunk] = per_pixel(kinds == 0)
        tally.ambient_kept[chunk] = per_pixel((kinds == 0) & kept)
        tally.signal_seen[chunk] = per_pixel(kinds == 1)
        tally.signal_kept[chunk] = per_pixel((kinds == 1) & kept)
    return tally


# -----------------------------------------------------------------------------
# Expected values
# -----------------------------------------------------------------------------
def ideal_share(scene, pixel):
    """Chance that an ambient detection finds its partners when no SPAD of
    the neighbors is ever dead."""
    chance = 1.0 - math.exp(-scene.ambient[pixel] * (2 * scene.window + 1))
    if scene.need(pixel) == 1 and pixel not in (0, scene.pixels - 1):
        return 1.0 - (1.0 - chance) ** 2
    return chance if scene.need(pixel) == 1 else chance ** 2


def ideal_ambient(scene, pixel, shots):
    """Flat corrected ambient a coarse bin over the given shots, in counts:
    every ambient photon of the bin, as if no SPAD were dead, times the chance
    of an ambient partner."""
    return scene.ambient[pixel] * scene.bin_steps * shots * ideal_share(scene, pixel)


def expected(tally, shots, values):
    """Mean and standard deviation over the given shots of a per-chunk value.
    The deviation adds the model's own error of the mean."""
    scale = shots / tally.chunk_shots
    mean = values.mean(axis=0) * scale
    spread = values.std(axis=0, ddof=1) * math.sqrt(scale) if values.shape[0] > 1 else 0 * mean
    return mean, spread * math.sqrt(1.0 + shots / tally.shots)


def corrected_row(scene, hist, rejects, shots):
    """Corrected coarse bins of every pixel by the lanes' integer rule, in
    counts, with the SPADs of the scene and a dead span of whole bins that
    covers the dead time."""
    cfg = lane_cfg(scene)
    out = []
    for p in range(scene.pixels):
        zoom = lane_fixed.coarse(cfg, [int(round(v)) for v in hist[p]], shots, 4, 0, p,
                                 int(round(rejects[p])))
        out.append(np.array(zoom['cbin'][:scene.coarse_bins]) / 256.0)
    return np.array(out)


def corrected_float(scene, hist, rejects, shots):
    """The same rule in floating point, for expected rows that are not whole
    counts."""
    span = dead_span(scene)
    out = []
    for p in range(scene.pixels):
        density = rejects[p] / min(max(scene.coarse_bins, 128), 512)
        seed = density * np.minimum(np.arange(scene.coarse_bins), span)
        power = 1 if scene.need(p) == 1 else 2
        out.append(accuracy.coates(np.asarray(hist[p], dtype=float), shots, scene.spads, span, seed, power))
    return np.array(out)


def lane_cfg(scene):
    return dict(coarse_bins=scene.coarse_bins, coarse_width=scene.coarse_width, fine_bins=32,
                fine_width=0, num_windows=4, coarse_spads_log2=int(math.log2(scene.spads)),
                fine_spads_log2=int(math.log2(scene.spads)), coarse_dead_span=dead_span(scene),
                fine_dead_span=1, ambient_min_bins=32, min_signal=1, num_taps=3,
                taps=[1, 2, 1, 0, 0, 0, 0, 0], k_thresh=1024, interp_parabola=0, walk=[0] * 64,
                coinc_en=1, coinc_min=scene.coinc_min, num_pixels=scene.pixels)


def dead_span(scene):
    return min(-(-scene.dead_steps // scene.bin_steps), 128)


def quarters(scene, keep):
    """Bins of each quarter of the range that the mask keeps."""
    edges = np.linspace(0, scene.coarse_bins, 5).astype(int)
    return [np.flatnonzero(keep[edges[k]:edges[k + 1]]) + edges[k] for k in range(4)]


# -----------------------------------------------------------------------------
# Stated range
# -----------------------------------------------------------------------------
def flatness(scene, shots, seed):
    """Ratio of each quarter of the corrected ambient to the ideal flat value,
    over the interior pixels and over the row ends, for a scene of ambient
    alone. The model's mean histograms are corrected by the lanes' rule in
    floating point."""
    tally = simulate(scene, shots, seed)
    # the mean row of the largest pass, since the lanes take at most 1,024 shots
    pass_shots = 1024
    hist = tally.binned.sum(axis=0) * pass_shots / tally.shots
    rejects = tally.reject.sum(axis=0) * pass_shots / tally.shots
    corrected = corrected_float(scene, hist, rejects, pass_shots)
    worst = {}
    for label, pixels in (('interior', range(2, scene.pixels - 2)), ('end', (0, scene.pixels - 1))):
        ratios = []
        for part in quarters(scene, np.ones(scene.coarse_bins, dtype=bool)):
            seen = np.mean([corrected[p][part].mean() for p in pixels])
            ideal = np.mean([ideal_ambient(scene, p, pass_shots) for p in pixels])
            ratios.append(seen / ideal)
        worst[label] = ratios
    kept = tally.ambient_kept.sum() / max(tally.ambient_seen.sum(), 1.0)
    return worst, kept


def range_table(args):
    rates = [float(v) for v in args.rates.split(',')]
    deads = [int(v) for v in args.dead.split(',')]
    print(f'coarse {args.bins} bins of {16 << args.width} steps, W {args.window} steps, '
          f'{args.spads} SPADs, {args.shots} shots a point, flat within {FLAT_FRACTION:.0%} '
          f'of the ideal value')
    print('coinc_min  photons/SPAD  dead steps  dead span    shots  kept   interior quarters'
          '            end quarters                 error  flat')
    for coinc_min in (1, 2):
        for rate in rates:
            for dead in deads:
                scene = Scene(pixels=args.pixels, spads=args.spads, dead_steps=dead,
                              coarse_bins=args.bins, coarse_width=args.width, window=args.window,
                              coinc_min=coinc_min, ambient=0.0)
                scene.ambient = np.full(scene.pixels, rate * scene.spads / scene.range_steps)
                # enough shots for a statistical error of about 2% in a quarter of the row ends
                quarter = rate * scene.spads / 4
                per_shot = min(2 * quarter * ideal_share(scene, 0),
                               (scene.pixels - 4) * quarter * ideal_share(scene, 2))
                shots = max(args.shots, int(math.ceil(args.counts / per_shot / 256.0)) * 256)
                shots = min(shots, args.max_shots)
                error = 1.0 / math.sqrt(per_shot * shots)
                worst, kept = flatness(scene, shots, args.seed)
                flat = all(abs(r - 1.0) <= FLAT_FRACTION for r in worst['interior'] + worst['end'])
                print(f'{coinc_min:9d}  {rate:12.2f}  {dead:10d}  {dead_span(scene):9d}  {shots:7d}  {kept:5.3f}  '
                      + ' '.join(f'{r:5.3f}' for r in worst['interior']) + '  '
                      + ' '.join(f'{r:5.3f}' for r in worst['end'])
                      + f'  {error:5.3f}  {"yes" if flat else "no"}', flush=True)
    return 0


# -----------------------------------------------------------------------------
# Check of a dumped row
# -----------------------------------------------------------------------------
class Row:
    def __init__(self):
        self.scene = None
        self.shots = 0
        self.coarse = {}
        self.totals = {}
        self.sent = {}


def parse(path):
    row = Row()
    settings = {}
    ambient = {}
    targets = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words or words[0].startswith('#'):
                continue
            kind = words[0]
            if kind == 'scene':
                names = ['pixels', 'spads', 'dead_steps', 'pulse_sigma', 'coarse_bins', 'coarse_width',
                         'dither_mask', 'ref_base', 'ref_sigma', 'ref_limit', 'window', 'coinc_min']
                values = [float(w) for w in words[1:]]
                if len(values) != len(names):
                    raise ValueError(f'{path}:{number}: scene needs {len(names)} values')
                settings = {n: (v if n in ('pulse_sigma', 'ref_base', 'ref_sigma') else int(v))
                            for n, v in zip(names, values)}
            elif kind == 'shots':
                row.shots = int(words[1])
            elif kind == 'ambient':
                ambient[int(words[1])] = float(words[2])
            elif kind == 'span':
                targets.append((int(words[1]), int(words[2]), float(words[3]), float(words[4])))
            elif kind == 'coarse':
                row.coarse[int(words[1])] = np.array(words[2:], dtype=float)
            elif kind == 'totals':
                row.totals[int(words[1])] = tuple(int(w) for w in words[2:6])
            elif kind == 'sent':
                row.sent[int(words[1])] = (int(words[2]), int(words[3]))
            else:
                raise ValueError(f'{path}:{number}: unknown line {kind}')
    if not settings or row.shots <= 0:
        raise ValueError(f'{path}: no scene or shot count')
    row.scene = Scene(**settings)
    row.scene.ambient = np.array([ambient.get(p, 0.0) for p in range(row.scene.pixels)])
    row.scene.targets = targets
    for p in range(row.scene.pixels):
        if p not in row.coarse or p not in row.totals or p not in row.sent:
            raise ValueError(f'{path}: pixel {p} lacks its histogram, totals or sent counts')
        if len(row.coarse[p]) != row.scene.coarse_bins:
            raise ValueError(f'{path}: pixel {p} has {len(row.coarse[p])} bins')
    return row


def classes(scene):
    """Pixels pooled for the comparison: row ends, pixels of an extended
    target, the target's edge pixels and the others."""
    on = set()
    for first, last, _, _ in scene.targets:
        on.update(range(first, last + 1))
    edge = {p for p in on if p - 1 not in on or p + 1 not in on}
    groups = {'end': [p for p in (0, scene.pixels - 1) if p not in on],
              'target': sorted(on - edge - {0, scene.pixels - 1}),
              'target edge': sorted(edge),
              'ambient': [p for p in range(1, scene.pixels - 1) if p not in on]}
    return {k: v for k, v in groups.items() if v}


def echo_bins(scene):
    """Bins near a target, where the echo and its dead time change the counts."""
    near = np.zeros(scene.coarse_bins, dtype=bool)
    for _, _, when, _ in scene.targets:
        low = int((when - 5 * scene.pulse_sigma - scene.window) // scene.bin_steps)
        high = int((when + 5 * scene.pulse_sigma + scene.window + scene.dead_steps) // scene.bin_steps)
        near[max(low, 0):min(high + 1, scene.coarse_bins)] = True
    return near


class Board:
    def __init__(self, name):
        self.name = name
        self.compared = 0
        self.missed = 0

    def compare(self, what, seen, mean, sd, unit=''):
        self.compared += 1
        z = (seen - mean) / sd if sd > 0 else (0.0 if seen == mean else math.inf)
        ok = abs(z) <= Z_LIMIT
        self.missed += not ok
        print(f'{self.name}: {what}: seen {seen:.4g}{unit}, model {mean:.4g}{unit} '
              f'+- {sd:.3g}, z {z:+.2f} {"ok" if ok else "MISSED"}')
        return ok


def check_row(row, name, seed):
    scene = row.scene
    tally = simulate(scene, row.shots * MODEL_FACTOR, seed)
    board = Board(name)
    near = echo_bins(scene)
    far = ~near
    hist = np.array([row.coarse[p] for p in range(scene.pixels)])
    reject = np.array([row.totals[p][0] for p in range(scene.pixels)], dtype=float)
    oow = np.array([row.totals[p][2] for p in range(scene.pixels)], dtype=float)
    sent_ambient = np.array([row.sent[p][0] for p in range(scene.pixels)], dtype=float)
    sent_signal = np.array([row.sent[p][1] for p in range(scene.pixels)], dtype=float)

    # binned counts and reject totals of each class of pixel
    for label, pixels in classes(scene).items():
        pick = np.array(pixels)
        for what, seen, values in (
                ('binned away from the target', hist[pick][:, far].sum(),
                 tally.binned[:, pick][:, :, far].sum(axis=(1, 2))),
                ('binned near the target', hist[pick][:, near].sum(),
                 tally.binned[:, pick][:, :, near].sum(axis=(1, 2))),
                ('reject total', reject[pick].sum(), tally.reject[:, pick].sum(axis=1)),
                ('out-of-window total', oow[pick].sum(), tally.out_of_window[:, pick].sum(axis=1))):
            mean, sd = expected(tally, row.shots, values)
            if mean > 0 or seen > 0:
                board.compare(f'{label} pixels, {what}', seen, mean, sd)

    # surviving fractions, from the block's totals and the detections sent
    for label, pixels in classes(scene).items():
        pick = np.array(pixels)
        ambient_share = tally.ambient_kept[:, pick].sum() / max(tally.ambient_seen[:, pick].sum(), 1.0)
        signal_share = tally.signal_kept[:, pick].sum() / max(tally.signal_seen[:, pick].sum(), 1.0)
        print(f'{name}: {label} pixels, model shares kept: ambient {ambient_share:.4f}, '
              f'echo {signal_share:.4f}')
        kept = hist[pick].sum() + oow[pick].sum()
        if label in ('end', 'ambient') and sent_ambient[pick].sum() > 0 and sent_signal[pick].sum() == 0:
            share = kept / sent_ambient[pick].sum()
            values = (tally.ambient_kept[:, pick].sum(axis=1)
                      / np.maximum(tally.ambient_seen[:, pick].sum(axis=1), 1.0))
            board.compare(f'{label} pixels, surviving share of ambient detections', share,
                          values.mean(), values.std(ddof=1) * math.sqrt(tally.chunk_shots / row.shots))
        if sent_signal[pick].sum() > 0 and far.any():
            # ambient kept under the echo, from the pixel's own bins away from it
            base = hist[pick][:, far].sum() / far.sum() * near.sum()
            share = (hist[pick][:, near].sum() - base) / sent_signal[pick].sum()
            model_base = tally.binned[:, pick][:, :, far].sum(axis=(1, 2)) / far.sum() * near.sum()
            values = ((tally.binned[:, pick][:, :, near].sum(axis=(1, 2)) - model_base)
                      / np.maximum(tally.signal_seen[:, pick].sum(axis=1), 1.0))
            board.compare(f'{label} pixels, surviving share of echo detections', share,
                          values.mean(), values.std(ddof=1) * math.sqrt(tally.chunk_shots / row.shots))

    # corrected ambient, quarter by quarter, against the model and the ideal flat value
    seen_corrected = corrected_row(scene, hist, reject, row.shots)
    draws = []
    for chunk_hist, chunk_reject in draws_of(tally, row.shots):
        draws.append(corrected_row(scene, chunk_hist, chunk_reject, row.shots))
    draws = np.array(draws)
    flat_ok = True
    for label, pixels in classes(scene).items():
        if label.startswith('target'):
            continue
        pick = np.array(pixels)
        ideal = np.mean([ideal_ambient(scene, p, row.shots) for p in pick])
        for k, part in enumerate(quarters(scene, far)):
            if part.size == 0:
                continue
            seen = seen_corrected[pick][:, part].mean()
            values = draws[:, pick][:, :, part].mean(axis=(1, 2))
            board.compare(f'{label} pixels, corrected ambient of quarter {k}', seen, values.mean(),
                          values.std(ddof=1))
            deviation = seen / ideal - 1.0
            bound = FLAT_FRACTION + Z_LIMIT * values.std(ddof=1) / ideal
            flat_ok &= abs(deviation) <= bound
            print(f'{name}: {label} pixels, quarter {k}: corrected ambient {seen:.2f}, ideal flat '
                  f'{ideal:.2f}, deviation {deviation:+.3f}, bound {bound:.3f}')
    board.compared += 1
    board.missed += not flat_ok
    print(f'MEASURE {name}_flatness {"within" if flat_ok else "beyond"} {FLAT_FRACTION:.2f} '
          f'target {FLAT_FRACTION:.2f} {"met" if flat_ok else "missed"}')
    print(f'{name}: {board.compared} comparisons, {board.missed} beyond {Z_LIMIT:.0f} standard '
          f'deviations or the flatness bound, model of {tally.shots} shots')
    return board.missed == 0


def draws_of(tally, shots, count=24):
    """Rows of the given shot count made from the model's chunks, for the
    spread of the corrected ambient."""
    per_row = max(1, shots // tally.chunk_shots)
    rows = tally.binned.shape[0] // per_row
    for k in range(min(rows, count)):
        part = slice(k * per_row, (k + 1) * per_row)
        yield tally.binned[part].sum(axis=0), tally.reject[part].sum(axis=0)


# -----------------------------------------------------------------------------
# Self-test
# -----------------------------------------------------------------------------
def write_row(path, scene, shots, seed, reject_scale=1.0):
    tally = simulate(scene, shots, seed, chunk_shots=min(shots, 256))
    hist = tally.binned.sum(axis=0)
    lines = ['scene ' + ' '.join(str(getattr(scene, n)) for n in (
        'pixels', 'spads', 'dead_steps', 'pulse_sigma', 'coarse_bins', 'coarse_width', 'dither_mask',
        'ref_base', 'ref_sigma', 'ref_limit', 'window', 'coinc_min')), f'shots {tally.shots}']
    for p in range(scene.pixels):
        lines.append(f'ambient {p} {float(scene.ambient[p])!r}')
    for first, last, when, signal in scene.targets:
        lines.append(f'span {first} {last} {when} {signal}')
    for p in range(scene.pixels):
        lines.append(f'coarse {p} ' + ' '.join(str(int(v)) for v in hist[p]))
        reject = int(round(tally.reject[:, p].sum() * reject_scale))
        lines.append(f'totals {p} {reject} 0 {int(tally.out_of_window[:, p].sum())} 0')
        lines.append(f'sent {p} {int(tally.ambient_seen[:, p].sum())} {int(tally.signal_seen[:, p].sum())}')
    with open(path, 'w') as handle:
        handle.write('\n'.join(lines) + '\n')


def selftest(folder):
    scene = Scene(pixels=16, coarse_bins=256, coarse_width=1, ambient=0.0, window=16, coinc_min=1,
                  dead_steps=64)
    scene.ambient = np.full(scene.pixels, 1.0 * scene.spads / scene.range_steps)
    scene.targets = [(4, 11, 3000.0, 3.0)]
    os.makedirs(folder, exist_ok=True)
    good = os.path.join(folder, 'coinc_physics_selftest_good.txt')
    bad = os.path.join(folder, 'coinc_physics_selftest_bad.txt')
    write_row(good, scene, 1024, 101)
    write_row(bad, scene, 1024, 101, reject_scale=1.1)
    passed = check_row(parse(good), 'selftest_drawn', 7)
    failed = not check_row(parse(bad), 'selftest_rejects_raised', 7)
    if passed and failed:
        print('coincidence physics self-test: drawn row passes, raised rejects fail')
        return 0
    print(f'coincidence physics self-test failed: drawn row {"passes" if passed else "fails"}, '
          f'raised rejects {"fail" if failed else "pass"}')
    return 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('files', nargs='*')
    parser.add_argument('--name', default='coinc_physics')
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--selftest', metavar='FOLDER')
    parser.add_argument('--range', action='store_true')
    parser.add_argument('--rates', default='0.25,0.5,1.0,1.5,2.0')
    parser.add_argument('--dead', default='32,64,160,320')
    parser.add_argument('--bins', type=int, default=512)
    parser.add_argument('--width', type=int, default=0)
    parser.add_argument('--window', type=int, default=16)
    parser.add_argument('--spads', type=int, default=16)
    parser.add_argument('--pixels', type=int, default=8)
    parser.add_argument('--shots', type=int, default=4096)
    parser.add_argument('--counts', type=float, default=2500.0)
    parser.add_argument('--max-shots', type=int, default=131072)
    args = parser.parse_args()
    if args.selftest:
        return selftest(args.selftest)
    if args.range:
        return range_table(args)
    if not args.files:
        print('no row file given')
        return 2
    result = 0
    for path in args.files:
        try:
            row = parse(path)
        except (OSError, ValueError) as error:
            print(f'{args.name}: {error}')
            return 2
        if not check_row(row, args.name, args.seed):
            result = 1
    return result


if __name__ == '__main__':
    sys.exit(main())
