#!/usr/bin/env python3
# =============================================================================
# ghost_physics.py : photon physics behind retroreflector ghost rejection
# =============================================================================
"""Photon model of a ghost row, written from the physics and not from the
ghost stage's rule: Poisson arrivals on every SPAD of a pixel from the scene
(Gaussian pulse, ambient light), a non-paralyzable dead time per SPAD and the
SPAD count. It predicts, for every coarse bin, the detection probability per
SPAD and shot that the pile-up lane estimates (h / live), the photons per SPAD
and shot behind it, their statistical error and the chance that the bin is at
the cap, and from the scene it tells blooms from real targets.

Modes:
  FILE                check of the ghost notes of a row the testbench dumped
  --range             the rejection range table of the specification
  --selftest FOLDER   the check on rows drawn photon by photon by the model,
                      one as drawn and one with its estimates raised by 15%

Exit status: 0 pass, 1 a check missed, 2 the file could not be checked.
"""
import argparse
import math
import os
import sys

import numpy as np
from scipy import stats

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import coinc_physics  # noqa: E402

# statistical bound of every comparison, in standard deviations
Z_LIMIT = 4.0

# a bin is taken as never or surely at the cap beyond this chance
CAP_CHANCE = 3.2e-5

# quantization of the estimates, in their own units: prob is truncated after
# a reciprocal that is never low and, for the whole live counts of a row
# without rejects, high by less than 2^-21, so it lies within 1.04 units of
# h / live; lambda adds one unit of rounding and half a mantissa interval of
# the table to the exact -ln(1 - prob / 65,536)
PROB_BOUND = 1.04
TABLE_BOUND = 2.0

BIN_MAX = 4095
PROB_MAX = 65535
LAMBDA_MAX = 2838


# -----------------------------------------------------------------------------
# Photon estimate table
# -----------------------------------------------------------------------------
E_TABLE = [int(math.floor(256 * e * math.log(2) + 0.5)) for e in range(16)]
F_TABLE = [int(math.floor(-256 * math.log((32768 + 256 * j + 128) / 65536) + 0.5))
           for j in range(128)]


def photons_of(prob):
    """UQ4.8 estimate of a UQ0.16 probability, by the tables."""
    if prob == 0:
        return 0
    x = 65536 - prob
    e = 16 - x.bit_length()
    m = x << e
    return E_TABLE[e] + F_TABLE[(m >> 8) & 0x7f]


# -----------------------------------------------------------------------------
# Scene
# -----------------------------------------------------------------------------
class Scene:
    """One row. Times are corrected TDC steps from the laser emission, signal
    is photons a shot on a whole pixel and ambient photons a step on a whole
    pixel, as in the testbench scene."""

    def __init__(self, **settings):
        self.pixels = 32
        self.spads = 16
        self.dead_steps = 64
        self.pulse_sigma = 3.0
        self.coarse_bins = 128
        self.coarse_width = 0
        self.spads_log2 = 4
        self.dead_span = 4
        self.ghost = dict(thresh=768, ratio=64, span=2, tol=1)
        self.ambient = np.zeros(self.pixels)
        self.denom = np.zeros(self.pixels, dtype=int)
        # (pixel, time, signal, kind, source pixel), kind retro, bloom or target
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

    def add_retro(self, pixel, when, signal, spread, fraction):
        self.targets.append((pixel, when, signal, 'retro', pixel))
        for d in range(1, spread + 1):
            for other in (pixel - d, pixel + d):
                if 0 <= other < self.pixels:
                    self.targets.append((other, when, signal * fraction, 'bloom', pixel))

    def add_target(self, pixel, when, signal):
        self.targets.append((pixel, when, signal, 'target', pixel))


def normal_cdf(x):
    return 0.5 * (1.0 + np.vectorize(math.erf)(np.asarray(x) / math.sqrt(2.0)))


def rates(scene, pixel, kinds=None):
    """Photons a SPAD in every step of the range and in the dead time before
    it, of the targets of the given kinds (all when None) and the ambient."""
    before = scene.dead_steps
    edges = np.arange(-before, scene.range_steps + 1, dtype=float)
    rate = np.full(edges.size - 1, scene.ambient[pixel] / scene.spads)
    for where, when, signal, kind, _ in scene.targets:
        if where != pixel or (kinds is not None and kind not in kinds):
            continue
        rate += signal / scene.spads * np.diff(normal_cdf((edges - when) / scene.pulse_sigma))
    return rate


# -----------------------------------------------------------------------------
# Expected estimates
# -----------------------------------------------------------------------------
class Pixel:
    """Expected figures of every coarse bin of one pixel, per SPAD and shot
    where not said otherwise."""

    def __init__(self, scene, pixel):
        width = scene.bin_steps
        bins = scene.coarse_bins
        shots = int(scene.denom[pixel])
        spads = 1 << min(scene.spads_log2, 4)
        self.S = shots * spads
        rate = rates(scene, pixel)
        before = scene.dead_steps

        # photons in each bin, and its physical detection probability
        self.mu = rate[before:].reshape(bins, width).sum(axis=1)
        self.p = 1.0 - np.exp(-self.mu)

        # live share of the SPADs, step by step, with the true dead time
        step_detect = np.zeros(rate.size)
        dead = 0.0
        for s in range(rate.size):
            if s >= scene.dead_steps:
                dead -= step_detect[s - scene.dead_steps]
            step_detect[s] = (1.0 - dead) * (1.0 - math.exp(-rate[s]))
            dead += step_detect[s]
        detect = step_detect[before:].reshape(bins, width).sum(axis=1)

        # counts of the pass, saturated, and the lane's dead-span sum of them
        self.h_mean = self.S * detect
        self.h_sd = np.sqrt(self.S * detect * np.clip(1.0 - detect, 0.0, None))
        self.h = np.minimum(self.h_mean, BIN_MAX)
        span = scene.dead_span
        self.E = np.zeros(bins)
        self.E_var = np.zeros(bins)
        for i in range(bins):
            low = 0 if span == 0 else max(0, i - span)
            self.E[i] = self.h[low:i].sum()
            self.E_var[i] = (self.h_sd[low:i] ** 2 * (self.h_mean[low:i] < BIN_MAX)).sum()
        self.live = self.S - self.E
        live = np.maximum(self.live, 1.0)

        # the estimate h / live, its spread given live and its photons
        self.prob = np.minimum(self.h / live, 1.0)
        self.prob_sd = np.sqrt(self.prob * (1.0 - self.prob) / live)
        with np.errstate(divide='ignore'):
            self.lam = -np.log(np.maximum(1.0 - self.prob, 1e-300))
            self.lam_sd = self.prob_sd / np.maximum(1.0 - self.prob, 1e-300)

        # chance of each way to the cap: saturation, a clamped live count and
        # every live SPAD firing
        z_sat = (BIN_MAX - 0.5 - self.h_mean) / np.maximum(self.h_sd, 1e-9)
        z_clamp = (self.live - 0.5) / np.maximum(np.sqrt(self.E_var), 1e-9)
        with np.errstate(divide='ignore'):
            all_fire = np.exp(live * np.log(np.maximum(self.prob, 1e-300)))
        all_fire = np.where(self.prob >= 1.0, 1.0, all_fire)
        self.cap_chance = 1.0 - ((1.0 - tail(z_sat)) * (1.0 - tail(z_clamp))
                                 * (1.0 - all_fire))

        # capped estimates: a saturated bin reads 4,095 over its live count,
        # the others read the table's largest value
        with np.errstate(divide='ignore', invalid='ignore'):
            sat_prob = np.minimum(BIN_MAX / live, 1.0)
            self.sat_lam = -np.log(np.maximum(1.0 - sat_prob, 1.0 / 65536))
        self.saturating = self.h_mean - Z_LIMIT * self.h_sd >= BIN_MAX

    def estimate_bounds(self, i, cap_sure):
        """Lowest and highest estimate in photons that bin i can read."""
        top = LAMBDA_MAX / 256.0
        if cap_sure:
            if self.saturating[i]:
                spread = Z_LIMIT * math.sqrt(self.E_var[i])
                low = -math.log(1.0 - min(BIN_MAX / max(self.live[i] + spread, 1.0), 1.0 - 1 / 65536))
                high = -math.log(1.0 - min(BIN_MAX / max(self.live[i] - spread, 1.0), 1.0 - 1 / 65536))
                return max(low - TABLE_BOUND / 256, 0.0), min(high + TABLE_BOUND / 256, top)
            return top, top
        low = max(self.lam[i] - Z_LIMIT * self.lam_sd[i] - TABLE_BOUND / 256, 0.0)
        high = self.lam[i] + Z_LIMIT * self.lam_sd[i] + TABLE_BOUND / 256
        # a bin that can reach the cap can read up to the table's end
        if self.cap_chance[i] > CAP_CHANCE or not math.isfinite(high):
            high = top
        return low, min(high, top)


def tail(z):
    """Chance of a normal deviate above z."""
    return 0.5 * math.erfc(float(z) / math.sqrt(2.0)) if np.isscalar(z) else \
        0.5 * np.vectorize(math.erfc)(np.asarray(z) / math.sqrt(2.0))


def kind_at(scene, pixel, i):
    """What makes the photons of bin i of the pixel: the target kind with the
    most photons there and its source pixel, or ambient."""
    width = scene.bin_steps
    best = ('ambient', pixel, scene.ambient[pixel] * width / scene.spads)
    for where, when, signal, kind, source in scene.targets:
        if where != pixel:
            continue
        share = normal_cdf(((i + 1) * width - when) / scene.pulse_sigma) - \
            normal_cdf((i * width - when) / scene.pulse_sigma)
        photons = float(share) * signal / scene.spads
        if photons > best[2]:
            best = (kind, source, photons)
    return best


# -----------------------------------------------------------------------------
# Check of a dumped row
# -----------------------------------------------------------------------------
class Row:
    def __init__(self):
        self.scene = None
        self.notes = []


NOTE_FIELDS = ('row', 'parity', 'pixel', 'cand', 'bin', 'prob', 'cap', 'lam', 'retro', 'source',
               'ghost')


def parse(path):
    row = Row()
    settings = {}
    ambient = {}
    denom = {}
    targets = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words or words[0].startswith('#'):
                continue
            kind = words[0]
            if kind == 'scene':
                names = ['pixels', 'spads', 'dead_steps', 'pulse_sigma', 'coarse_bins',
                         'coarse_width', 'spads_log2', 'dead_span']
                if len(words) != len(names) + 1:
                    raise ValueError(f'{path}:{number}: scene needs {len(names)} values')
                settings.update({n: (float(v) if n == 'pulse_sigma' else int(v))
                                 for n, v in zip(names, words[1:])})
            elif kind == 'ghost':
                if len(words) != 5:
                    raise ValueError(f'{path}:{number}: ghost needs T, q, D and B')
                settings['ghost'] = dict(thresh=int(words[1]), ratio=int(words[2]),
                                         span=int(words[3]), tol=int(words[4]))
            elif kind == 'ambient':
                ambient[int(words[1])] = float(words[2])
            elif kind == 'denom':
                denom[int(words[1])] = int(words[2])
            elif kind == 'retro':
                targets.append(('retro', int(words[1]), float(words[2]), float(words[3]),
                                int(words[4]), float(words[5])))
            elif kind == 'target':
                targets.append(('target', int(words[1]), float(words[2]), float(words[3])))
            elif kind == 'note':
                values = [int(w) for w in words[1:]]
                if len(values) != len(NOTE_FIELDS):
                    raise ValueError(f'{path}:{number}: note needs {len(NOTE_FIELDS)} values')
                row.notes.append(dict(zip(NOTE_FIELDS, values)))
            else:
                raise ValueError(f'{path}:{number}: unknown line {kind}')
    if 'pixels' not in settings or 'ghost' not in settings:
        raise ValueError(f'{path}: no scene or ghost settings')
    scene = Scene(**settings)
    scene.ambient = np.array([ambient.get(p, 0.0) for p in range(scene.pixels)])
    for p in range(scene.pixels):
        if p not in denom:
            raise ValueError(f'{path}: pixel {p} has no denominator')
    scene.denom = np.array([denom[p] for p in range(scene.pixels)])
    for entry in targets:
        if entry[0] == 'retro':
            scene.add_retro(*entry[1:])
        else:
            scene.add_target(*entry[1:])
    row.scene = scene
    if not row.notes:
        raise ValueError(f'{path}: no ghost notes')
    return row


class Board:
    def __init__(self, name):
        self.name = name
        self.compared = 0
        self.missed = 0

    def result(self, ok, text):
        self.compared += 1
        self.missed += not ok
        print(f'{self.name}: {text} {"ok" if ok else "MISSED"}')


def count_chance(model, i, prob, looks):
    """Chance of a count as far from the physics as the one behind prob, from
    the exact binomial law of the bin's live SPADs, over the given number of
    bins looked at. A candidate of ambient light alone is the largest of its
    pixel's bins, so its chance counts every bin."""
    live = max(int(round(model.live[i])), 1)
    seen = prob * live
    mean = model.prob[i] * live
    # the quantization moves the count toward the physics
    count = math.floor(seen + PROB_BOUND * live / 65536.0) if seen < mean else \
        math.ceil(seen - PROB_BOUND * live / 65536.0)
    if count >= mean:
        tail = stats.binom.sf(count - 1, live, model.prob[i])
    else:
        tail = stats.binom.cdf(count, live, model.prob[i])
    return min(1.0, tail * looks)


def check_estimates(board, model, note, looks):
    """prob and lambda of one note against the physics."""
    i = note['bin']
    where = f'pixel {note["pixel"]} cand {note["cand"]} bin {i}'

    # the table, bit for bit from the prob the note carries
    board.result(note['lam'] == photons_of(note['prob']),
                 f'{where}: lambda {note["lam"]} from prob {note["prob"]} by the table '
                 f'({photons_of(note["prob"])})')

    chance = model.cap_chance[i]
    if note['cap']:
        board.result(chance > CAP_CHANCE,
                     f'{where}: at the cap, physics gives it a chance of {chance:.3g}')
        return
    board.result(chance < 1.0 - CAP_CHANCE,
                 f'{where}: not at the cap, physics gives the cap a chance of {chance:.3g}')

    # within the normal bound, or a count that the exact law still allows
    seen = note['prob'] / 65536.0
    exact = count_chance(model, i, seen, looks)
    bound = Z_LIMIT * model.prob_sd[i] + PROB_BOUND / 65536.0
    board.result(abs(seen - model.prob[i]) <= bound or exact >= CAP_CHANCE,
                 f'{where}: prob {seen:.5f}, physics {model.prob[i]:.5f} +- {model.prob_sd[i]:.2g} '
                 f'(true detection probability {model.p[i]:.5f}), z '
                 f'{(seen - model.prob[i]) / max(model.prob_sd[i], 1e-12):+.2f}, chance {exact:.2g}')
    seen = note['lam'] / 256.0
    # the prob quantization, carried through the logarithm
    slope = 1.0 / max(1.0 - model.prob[i] - bound, 1.0 / 65536.0)
    bound = Z_LIMIT * model.lam_sd[i] + TABLE_BOUND / 256.0 + slope * PROB_BOUND / 65536.0
    board.result(abs(seen - model.lam[i]) <= bound or exact >= CAP_CHANCE,
                 f'{where}: lambda {seen:.4f}, physics {model.lam[i]:.4f} +- {model.lam_sd[i]:.2g} '
                 f'(photons in the bin {model.mu[i]:.4f}), z '
                 f'{(seen - model.lam[i]) / max(model.lam_sd[i], 1e-12):+.2f}, chance {exact:.2g}')


def check_row(row, name):
    scene = row.scene
    ghost = scene.ghost
    models = {}
    board = Board(name)

    def model_of(pixel):
        if pixel not in models:
            models[pixel] = Pixel(scene, pixel)
        return models[pixel]

    by_pixel = {}
    for note in row.notes:
        by_pixel.setdefault((note['row'], note['pixel']), []).append(note)
    tally = dict(bloom_range=0, bloom_rejected=0, bloom_outside=0, target_range=0, target_kept=0,
                 target_outside=0)

    for note in row.notes:
        model = model_of(note['pixel'])
        ambient = kind_at(scene, note['pixel'], note['bin'])[0] == 'ambient'
        check_estimates(board, model, note, scene.coarse_bins if ambient else 1)

    # a retroreflector that the physics makes one surely
    for note in row.notes:
        pixel, i = note['pixel'], note['bin']
        model = model_of(pixel)
        kind, _, photons = kind_at(scene, pixel, i)
        if kind != 'retro':
            continue
        sure_cap = model.cap_chance[i] >= 1.0 - CAP_CHANCE
        low, _ = model.estimate_bounds(i, sure_cap)
        if low >= ghost['thresh'] / 256.0 or (sure_cap and note['cand'] == 0):
            board.result(note['retro'] == 1, f'pixel {pixel} cand {note["cand"]} bin {i}, '
                         f'retroreflector of {photons:.3g} photons, estimate at least {low:.3f}: '
                         f'{"retroreflector" if note["retro"] else "not a retroreflector"}')

    for note in row.notes:
        pixel, i = note['pixel'], note['bin']
        model = model_of(pixel)
        kind, source_pixel, photons = kind_at(scene, pixel, i)
        if kind not in ('bloom', 'target'):
            continue
        where = f'pixel {pixel} cand {note["cand"]} bin {i}, {kind} of {photons:.3g} photons'
        cap_never = model.cap_chance[i] <= CAP_CHANCE
        low = model.lam[i] - Z_LIMIT * model.lam_sd[i] - TABLE_BOUND / 256
        high = model.lam[i] + Z_LIMIT * model.lam_sd[i] + TABLE_BOUND / 256

        # sources in reach, with the estimates they can read
        reach = []
        for (r, other), cands in by_pixel.items():
            if r != note['row'] or not 1 <= abs(other - pixel) <= ghost['span']:
                continue
            for cand in cands:
                if cand['source'] and abs(cand['bin'] - i) <= ghost['tol']:
                    source_model = model_of(other)
                    sure = source_model.cap_chance[cand['bin']] >= 1.0 - CAP_CHANCE
                    reach.append((other, cand, *source_model.estimate_bounds(cand['bin'], sure)))

        if kind == 'bloom':
            own = [entry for entry in reach if entry[0] == source_pixel]
            inside = (cap_never and high < ghost['thresh'] / 256.0 and
                      any(256 * high <= ghost['ratio'] * entry[2] for entry in own))
            if inside:
                tally['bloom_range'] += 1
                tally['bloom_rejected'] += note['ghost']
                board.result(note['ghost'] == 1, f'{where}: inside the range, '
                             f'{"rejected" if note["ghost"] else "kept"}')
            else:
                tally['bloom_outside'] += 1
                print(f'{name}: {where}: outside the range (cap chance '
                      f'{model.cap_chance[i]:.3g}, sources {[(e[0], round(e[2], 3)) for e in own]}), '
                      f'{"rejected" if note["ghost"] else "kept"}')
        else:
            sure_cap = model.cap_chance[i] >= 1.0 - CAP_CHANCE
            inside = sure_cap or low >= ghost['thresh'] / 256.0 or \
                all(256 * max(low, 0.0) > ghost['ratio'] * entry[3] for entry in reach)
            if inside:
                tally['target_range'] += 1
                tally['target_kept'] += not note['ghost']
                board.result(note['ghost'] == 0, f'{where}: inside the range, '
                             f'{"rejected" if note["ghost"] else "kept"}')
            else:
                tally['target_outside'] += 1
                print(f'{name}: {where}: outside the range (sources '
                      f'{[(e[0], round(e[3], 3)) for e in reach]}), '
                      f'{"rejected" if note["ghost"] else "kept"}')

    print(f'{name}: blooms inside the range {tally["bloom_range"]}, rejected '
          f'{tally["bloom_rejected"]}, outside {tally["bloom_outside"]}; real targets inside '
          f'{tally["target_range"]}, kept {tally["target_kept"]}, outside {tally["target_outside"]}')
    print(f'{name}: {board.compared} comparisons, {board.missed} missed, bound {Z_LIMIT:.0f} '
          f'standard deviations, {PROB_BOUND} units of prob, {TABLE_BOUND} units of lambda')
    return board.missed == 0


# -----------------------------------------------------------------------------
# Rows drawn photon by photon
# -----------------------------------------------------------------------------
def draw_counts(scene, shots, rng, chunk_shots=64):
    """Binned detections of every pixel over the shots, with Poisson photons
    on every SPAD and the true dead time, before saturation."""
    hist = np.zeros((scene.pixels, scene.coarse_bins), dtype=np.int64)
    before = scene.dead_steps
    done = 0
    while done < shots:
        count = min(chunk_shots, shots - done)
        parts = []
        for pixel in range(scene.pixels):
            amount = rng.poisson(scene.ambient[pixel] * (scene.range_steps + before), count)
            shot = np.repeat(np.arange(count), amount)
            parts.append((shot, np.full(shot.size, pixel),
                          rng.uniform(-before, scene.range_steps, shot.size)))
        for where, when, signal, _, _ in scene.targets:
            amount = rng.poisson(signal, count)
            shot = np.repeat(np.arange(count), amount)
            parts.append((shot, np.full(shot.size, where),
                          when + scene.pulse_sigma * rng.standard_normal(shot.size)))
        shot, pixel, times = (np.concatenate(column) for column in zip(*parts))
        spad = rng.integers(0, scene.spads, shot.size)
        seen = coinc_physics.detect(scene, count, shot, pixel, spad, times)
        seen &= (times >= 0.0) & (times < scene.range_steps)
        where = pixel[seen] * scene.coarse_bins + np.floor(times[seen]).astype(np.int64) // scene.bin_steps
        hist += np.bincount(where, minlength=hist.size).reshape(hist.shape)
        done += count
    return hist


def lane_estimates(scene, counts, denom):
    """prob and cap of every bin by the pile-up lane's integer rule."""
    h = np.minimum(counts, BIN_MAX)
    spads_log2 = min(scene.spads_log2, 4)
    total = denom << spads_log2
    probs = np.zeros(h.shape, dtype=np.int64)
    caps = np.zeros(h.shape, dtype=bool)
    span = scene.dead_span
    for i in range(h.size):
        low = 0 if span == 0 else max(0, i - span)
        live = (total - int(h[low:i].sum())) << 8
        clamped = live < 256
        live = max(live, 256)
        q, shift = lane_recip(live)
        probs[i] = min((int(h[i]) * q) >> (20 - shift), PROB_MAX)
        caps[i] = h[i] == BIN_MAX or clamped or probs[i] == PROB_MAX
    return probs, caps


def lane_recip(x):
    """Reciprocal of a live count in 1/256 counts, from the top 16 of its 23 bits."""
    shift = 23 - x.bit_length()
    xn = (x << shift) >> 7
    return -((-(1 << 37)) // xn), shift


def rule_notes(scene, probs, caps, bins_of):
    """Ghost notes of the listed candidate bins by the specification's rule,
    so that the self-test has decisions to check."""
    ghost = scene.ghost
    notes = []
    for pixel, bins in bins_of.items():
        for cand, i in enumerate(bins):
            lam = photons_of(int(probs[pixel][i]))
            retro = lam >= ghost['thresh'] or (cand == 0 and bool(caps[pixel][i]))
            notes.append(dict(row=0, parity=0, pixel=pixel, cand=cand, bin=i, prob=int(probs[pixel][i]),
                              cap=int(caps[pixel][i]), lam=lam, retro=int(retro), source=0, ghost=0))
    for pixel in bins_of:
        retros = [n for n in notes if n['pixel'] == pixel and n['retro']]
        for n in retros[:2]:
            n['source'] = 1
    for n in notes:
        if n['retro'] or n['cap']:
            continue
        for r in notes:
            if r['source'] and 1 <= abs(r['pixel'] - n['pixel']) <= ghost['span'] and \
                    abs(r['bin'] - n['bin']) <= ghost['tol'] and \
                    256 * n['lam'] <= ghost['ratio'] * r['lam']:
                n['ghost'] = 1
    return notes


def write_row(path, scene, notes):
    lines = ['scene ' + ' '.join(str(getattr(scene, n)) for n in (
        'pixels', 'spads', 'dead_steps', 'pulse_sigma', 'coarse_bins', 'coarse_width', 'spads_log2',
        'dead_span')),
        'ghost {thresh} {ratio} {span} {tol}'.format(**scene.ghost)]
    for p in range(scene.pixels):
        lines.append(f'ambient {p} {float(scene.ambient[p])!r}')
        lines.append(f'denom {p} {int(scene.denom[p])}')
    for where, when, signal, kind, source in scene.targets:
        if kind == 'retro':
            spread = max([abs(t[0] - where) for t in scene.targets
                          if t[3] == 'bloom' and t[4] == where] + [0])
            bloom = [t[2] for t in scene.targets if t[3] == 'bloom' and t[4] == where]
            lines.append(f'retro {where} {when} {signal} {spread} '
                         f'{(bloom[0] / signal) if bloom else 0.0}')
        elif kind == 'target':
            lines.append(f'target {where} {when} {signal}')
    for n in notes:
        lines.append('note ' + ' '.join(str(n[f]) for f in NOTE_FIELDS))
    with open(path, 'w') as handle:
        handle.write('\n'.join(lines) + '\n')


def gr1_scene(shots, pixels=32):
    """The design review's case: a 2% bloom of a 100-photon source, and a real
    target at 10% beside a 5-photon source, with a source of 2 photons whose
    2% blooms lie inside the range at both shot counts. Photons are per SPAD
    here and per pixel in the scene."""
    scene = Scene(pixels=pixels, coarse_bins=128, coarse_width=0, dead_span=4)
    spads = scene.spads
    scene.ambient = np.full(pixels, 0.05 * spads / scene.range_steps)
    scene.denom = np.full(pixels, shots)
    scene.add_retro(5, 40.5 * 16, 100.0 * spads, 2, 0.02)
    scene.add_retro(13, 70.5 * 16, 5.0 * spads, 2, 0.01)
    scene.add_target(14, 70.5 * 16, 0.5 * spads)
    scene.add_retro(24, 100.5 * 16, 2.0 * spads, 2, 0.02)
    for p in range(pixels):
        scene.add_target(p, (20.5 + (p % 8)) * 16, 0.1 * spads)
    return scene


def selftest(folder):
    os.makedirs(folder, exist_ok=True)
    result = 0
    for shots in (16, 1024):
        scene = gr1_scene(shots, pixels=32)
        rng = np.random.default_rng(11 + shots)
        counts = draw_counts(scene, shots, rng)
        probs = np.zeros(counts.shape, dtype=np.int64)
        caps = np.zeros(counts.shape, dtype=bool)
        for p in range(scene.pixels):
            probs[p], caps[p] = lane_estimates(scene, counts[p], shots)
        # candidates at the target bins, strongest estimate first
        bins_of = {}
        for p in range(scene.pixels):
            found = sorted({int(when // scene.bin_steps) for where, when, *_ in scene.targets
                            if where == p},
                           key=lambda i: (-int(caps[p][i]), -int(probs[p][i])))
            bins_of[p] = found
        notes = rule_notes(scene, probs, caps, bins_of)
        good = os.path.join(folder, f'ghost_physics_selftest_{shots}.txt')
        write_row(good, scene, notes)
        raised = [dict(n) for n in notes]
        for n in raised:
            if not n['cap'] and n['prob'] > 0:
                n['prob'] = min(int(n['prob'] * 1.15), PROB_MAX - 1)
                n['lam'] = photons_of(n['prob'])
        bad = os.path.join(folder, f'ghost_physics_selftest_{shots}_raised.txt')
        write_row(bad, scene, raised)
        passed = check_row(parse(good), f'selftest_{shots}_drawn')
        failed = not check_row(parse(bad), f'selftest_{shots}_raised')
        print(f'ghost physics self-test, {shots} shots: drawn row '
              f'{"passes" if passed else "fails"}, raised estimates {"fail" if failed else "pass"}')
        result |= not (passed and failed)
    return result


# -----------------------------------------------------------------------------
# Rejection range
# -----------------------------------------------------------------------------
def one_pixel(shots, spads, photons, width=0):
    """A pixel with one pulse of the given photons a SPAD centred in a bin."""
    scene = Scene(pixels=1, spads=spads, spads_log2=int(math.log2(spads)), coarse_bins=64,
                  coarse_width=width, dead_span=max(1, -(-64 // (16 << width))))
    scene.denom = np.array([shots])
    scene.ambient = np.zeros(1)
    centre = 32
    if photons > 0:
        scene.add_target(0, (centre + 0.5) * scene.bin_steps, photons * spads)
    return Pixel(scene, 0), centre


def source_bounds(shots, spads, photons):
    model, i = one_pixel(shots, spads, photons)
    sure = model.cap_chance[i] >= 1.0 - CAP_CHANCE
    low, high = model.estimate_bounds(i, sure)
    return low, high, sure, model.cap_chance[i]


def neighbour(shots, spads, photons):
    """Bounds of a neighbour's estimate and whether it is never or surely at
    the cap."""
    model, i = one_pixel(shots, spads, photons)
    low = model.lam[i] - Z_LIMIT * model.lam_sd[i] - TABLE_BOUND / 256
    high = model.lam[i] + Z_LIMIT * model.lam_sd[i] + TABLE_BOUND / 256
    return low, high, model.cap_chance[i]


def fractions(shots, spads, photons, ratio):
    """Largest bloom fraction that is surely rejected and smallest real target
    fraction that is surely kept, next to a source of the given photons."""
    s_low, s_high, _, _ = source_bounds(shots, spads, photons)
    grid = np.exp(np.linspace(math.log(1e-4), 0.0, 400))
    reject = 0.0
    for f in grid:
        low, high, chance = neighbour(shots, spads, f * photons)
        if chance <= CAP_CHANCE and 256 * high <= ratio * s_low:
            reject = f
        else:
            break
    keep = None
    for f in grid:
        low, high, chance = neighbour(shots, spads, f * photons)
        if chance >= 1.0 - CAP_CHANCE or 256 * max(low, 0.0) > ratio * s_high:
            if all(neighbour(shots, spads, g * photons)[2] >= 1.0 - CAP_CHANCE or
                   256 * max(neighbour(shots, spads, g * photons)[0], 0.0) > ratio * s_high
                   for g in grid[(grid > f) & (grid <= 1.0)][::20]):
                keep = f
                break
    return reject, keep, s_low, s_high


def range_table(args):
    ratio = args.ratio
    print(f'q = {ratio} ({ratio / 256:.3f}), dead time 64 steps, 1 ns bins, pulse sigma 3 steps '
          f'centred in its bin, no ambient, {Z_LIMIT:.0f} standard deviations')
    print('  shots  SPADs      S  source  estimate          never capped  bloom rejected  '
          'real kept')
    for shots in [int(v) for v in args.shots.split(',')]:
        for spads in [int(v) for v in args.spads.split(',')]:
            for photons in [float(v) for v in args.photons.split(',')]:
                reject, keep, low, high = fractions(shots, spads, photons, ratio)
                # largest bloom photons that are never at the cap
                top = 0.0
                for lam in np.exp(np.linspace(math.log(1e-3), math.log(20.0), 300)):
                    if neighbour(shots, spads, lam)[2] <= CAP_CHANCE:
                        top = lam
                    else:
                        break
                estimate = f'{low:6.3f} to {high:6.3f}'
                print(f'{shots:7d}  {spads:5d}  {shots * spads:5d}  {photons:6.1f}  {estimate:16s}   '
                      f'{top:12.3f}  {reject:14.4f}  '
                      f'{"none" if keep is None else f"{keep:.4f}":>9s}', flush=True)
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('files', nargs='*')
    parser.add_argument('--name', default='ghost_physics')
    parser.add_argument('--selftest', metavar='FOLDER')
    parser.add_argument('--range', action='store_true')
    parser.add_argument('--ratio', type=int, default=64)
    parser.add_argument('--shots', default='16,1024')
    parser.add_argument('--spads', default='1,4,16')
    parser.add_argument('--photons', default='2,5,100')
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
        if not check_row(row, args.name):
            result = 1
    return result


if __name__ == '__main__':
    sys.exit(main())
