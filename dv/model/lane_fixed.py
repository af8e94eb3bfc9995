#!/usr/bin/env python3
# =============================================================================
# lane_fixed.py : integer model of the lanes for histogram files
# =============================================================================
"""Python twin of the lane model package, used beside the floating-point
model to tell a difference of the integer algorithm from one of the design.

With --selftest it checks the corrected bins and probabilities against the
exact quotients and the fine seed against the floating-point model, and
exits 0 when they are within their bounds."""
import argparse
import math
import random
import sys
from fractions import Fraction

CBIN_MAX = (1 << 28) - 1
SIGMA_MAX = (1 << 24) - 1
RANGE_MAX = (1 << 19) - 1
MM_K = 613974
PROB_MAX = 65535
COUNT_MAX = 4095

# live counts, seeds and rejects carry this many fraction bits
FRACTION = 8
ONE = 1 << FRACTION
LIVE_W = 23

FLAG_NO_DENOM = 7
FLAG_LIVE_CLAMP = 6
FLAG_FALLBACK = 5
FLAG_TRUNCATED = 0
CTX_FLAGS = 0b0001_1110


def recip(x):
    """Mantissa and shift of 1/x, q x 2^(l - 37)."""
    x = max(int(x), 1)
    shift = 16 - x.bit_length()
    xn = x << shift
    return -((-(1 << 37)) // xn), shift


def recip_live(x):
    """Mantissa and shift of 1/x for a 23-bit live count, q x 2^(l - 44). The
    top 16 bits of the normalized input are truncated into the 16-bit
    reciprocal."""
    x = max(int(x), 1)
    shift = LIVE_W - x.bit_length()
    q, _ = recip((x << shift) >> (LIVE_W - 16))
    return q, shift


def div(value, x, extra):
    q, shift = recip(x)
    return min((value * q) >> (37 - shift + extra), CBIN_MAX)


def isqrt(x):
    return math.isqrt(int(x))


class Template:
    def __init__(self, cfg):
        n = cfg['num_taps']
        n = 1 if n == 0 else min(n, 8)
        self.taps = [int(t) for t in cfg['taps'][:n]]
        self.n = n
        self.centre = (n - 1) >> 1
        self.w1 = sum(self.taps)
        self.w2 = sum(t * t for t in self.taps)

    def at(self, c, count, i):
        y = 0
        for k, weight in enumerate(self.taps):
            j = min(max(i - self.centre + k, 0), count - 1)
            y += weight * c[j]
        return y

    def threshold(self, cfg, a):
        return a * self.w1 + ((cfg['k_thresh'] * isqrt(a * self.w2 * 256)) >> 8)


def table_e(e):
    return int(math.floor(256 * e * math.log(2) + 0.5))


def table_f(j):
    return int(math.floor(-256 * math.log((32768 + 256 * j + 128) / 65536) + 0.5))


def photons(prob):
    """-ln(1 - prob / 65,536) in UQ4.8, through the two tables of the ghost stage."""
    if prob <= 0:
        return 0
    x = 65536 - prob
    e = 16 - x.bit_length()
    m = x << e
    return table_e(e) + table_f((m >> 8) & 127)


def power_of(cfg, pixel):
    """Power of the neighbor live fraction, 0 in an unfiltered row."""
    if not cfg.get('coinc_en', 0):
        return 0
    if cfg.get('coinc_min', 1) < 2 or pixel in (0, cfg.get('num_pixels', 128) - 1):
        return 1
    return 2


def reject_density(cfg, reject):
    """Coincidence rejects a coarse bin, UQ9.16."""
    if not cfg.get('coinc_en', 0):
        return 0
    q, shift = recip(min(max(cfg['coarse_bins'], 128), 512))
    return (reject * q) >> (21 - shift)


def reject_term(cfg, density, steps):
    """Rejects in a dead span of the given steps, in 1/256 counts rounded to nearest."""
    cs = 4 + cfg['coarse_width']
    return (density * steps + (1 << (15 - FRACTION + cs))) >> (16 - FRACTION + cs)


def correct(h, denom, spads_log2, dead_span, sigma=None, power=0):
    """Corrected bins, dead-span sums, the live clamp of one block and the
    detection probability and cap of every bin. sigma is in 1/256 counts."""
    sigma = sigma or [0] * len(h)
    span = min(dead_span, 128)
    total = denom << min(spads_log2, 4)
    c, dead, prob, cap = [], [], [], []
    clamp = False
    e = 0
    for i, count in enumerate(h):
        if span > 0 and i - span - 1 >= 0:
            e -= h[i - span - 1]
        if i > 0:
            e += h[i - 1]
        dead.append(e)
        if denom == 0:
            c.append(0)
            prob.append(0)
            cap.append(False)
            continue
        live = ((total - e) << FRACTION) - sigma[i]
        bin_clamp = live < ONE
        if bin_clamp:
            live = ONE
            clamp = True
        q, shift = recip_live(live)
        p = min((count * q) >> (20 - shift), PROB_MAX)
        prob.append(p)
        cap.append(count >= COUNT_MAX or bin_clamp or p == PROB_MAX)
        value = min((count * total * q) >> (28 - shift), CBIN_MAX)
        ratio = min((total * q) >> (20 - shift), SIGMA_MAX)
        for _ in range(power):
            value = min((value * ratio) >> 16, CBIN_MAX)
        c.append(value)
    return c, dead, clamp, prob, cap


def coarse(cfg, hist, denom, num_echoes, ctx_flags=0, pixel=1, reject=0):
    count = min(cfg['coarse_bins'], 512)
    h = [int(v) for v in hist[:count]] + [0] * max(0, count - len(hist))
    tpl = Template(cfg)
    reject = reject if cfg.get('coinc_en', 0) else 0
    density = reject_density(cfg, reject)
    span = min(cfg['coarse_dead_span'], 128)
    sigma = [min(reject_term(cfg, density, min(i, span) << (4 + cfg['coarse_width'])), SIGMA_MAX)
             for i in range(count)]
    c, dead, clamp, prob, cap = correct(h, denom, cfg['coarse_spads_log2'], cfg['coarse_dead_span'],
                                        sigma, power_of(cfg, pixel))
    y = [tpl.at(c, count, i) for i in range(count)]

    held = []
    last = None
    for i in range(count):
        if not ((i == 0 or y[i] > y[i - 1]) and (i == count - 1 or y[i] >= y[i + 1])):
            continue
        if last is not None and i - last[0] < tpl.n:
            if y[i] <= last[1]:
                continue
            held.remove(last)
        at = next((j for j, cand in enumerate(held) if cand[1] < y[i]), len(held))
        if at >= 8:
            continue
        last = (i, y[i])
        held.insert(at, last)
        del held[8:]

    total = sum(c)
    excluded = [b for i, _ in held for b in range(i - tpl.centre, i - tpl.centre + tpl.n) if 0 <= b < count]
    outside = count - len(excluded)
    fallback = outside < max(cfg['ambient_min_bins'], 1)
    if fallback:
        ambient = div(total, count, 0)
    else:
        ambient = div(max(total - sum(c[b] for b in excluded), 0), outside, 0)
    thr = tpl.threshold(cfg, ambient)
    cands = [(i, s) for i, s in held if s >= thr] if denom else []

    flags = ctx_flags & CTX_FLAGS
    if denom == 0:
        ambient = 0
        flags |= 1 << FLAG_NO_DENOM
    else:
        flags |= (clamp << FLAG_LIVE_CLAMP) | (fallback << FLAG_FALLBACK)
    prefix = [0]
    for count_k in h:
        prefix.append(prefix[-1] + count_k)
    result = dict(cands=cands, ambient=ambient, threshold=thr, denom=denom, flags=flags, cbin=c, filt=y,
                  raw=h, prefix=prefix, pixel=pixel, reject=reject, prob=prob, cap=cap)
    result['windows'] = place(cfg, result, num_echoes)
    return result


def place(cfg, result, num_echoes):
    """Window starts, None for a window not placed."""
    cw = 16 << cfg['coarse_width']
    full = cfg['coarse_bins'] << (4 + cfg['coarse_width'])
    span = cfg['fine_bins'] << cfg['fine_width']
    windows = []
    placed = []
    for w in range(4):
        if w >= min(cfg['num_windows'], num_echoes) or w >= len(result['cands']) or result['denom'] == 0:
            windows.append(None)
            continue
        b = result['cands'][w][0]
        c = b * cw + cw // 2
        s = min(max(c - (span >> 1), 0), full - span)
        left = [p for p in placed if p[0] < c]
        right = [p for p in placed if p[0] >= c]
        lo = max(left)[1] + span if left else 0
        hi = min(right)[1] if right else full
        if lo <= c < hi and hi - span >= lo:
            start = min(max(s, lo), hi - span)
            placed.append((c, start))
            windows.append(start)
        else:
            windows.append(None)
    return windows


def ghost_row(cfg, pixels):
    """Ghost decision of one row. pixels holds, per pixel, 'denom' and
    'cands', a list of eight (valid, bin, prob, cap). Adds 'lambda', 'retro',
    'source', 'ghost', 'ghosts', 'use' (bin and retro bit of the candidates
    handed to placement) and 'windows' with their 'win_retro' bits."""
    on = cfg.get('ghost_en', 0)
    for pix in pixels:
        pix['lambda'] = [photons(prob) if valid else 0 for valid, _, prob, _ in pix['cands']]
        pix['retro'] = [bool(on and valid and (lam >= cfg['ghost_thresh'] or (j == 0 and cap)))
                        for j, ((valid, _, _, cap), lam) in enumerate(zip(pix['cands'], pix['lambda']))]
        firsts = [j for j, r in enumerate(pix['retro']) if r][:2]
        pix['source'] = [j in firsts for j in range(8)]
    span, tol, ratio = cfg['ghost_span'], cfg['ghost_tol'], cfg['ghost_ratio']
    for p, pix in enumerate(pixels):
        pix['ghost'] = []
        for j, (valid, b, _, cap) in enumerate(pix['cands']):
            ghost = False
            if on and valid and not pix['retro'][j] and not cap:
                for other in range(max(p - span, 0), min(p + span + 1, len(pixels))):
                    if other == p:
                        continue
                    near = pixels[other]
                    for k, (_, rb, _, _) in enumerate(near['cands']):
                        if (near['source'][k] and abs(b - rb) <= tol
                                and 256 * pix['lambda'][j] <= ratio * near['lambda'][k]):
                            ghost = True
            pix['ghost'].append(ghost)
        pix['ghosts'] = sum(pix['ghost'])
        kept = [(b, pix['retro'][j]) for j, (valid, b, _, _) in enumerate(pix['cands'])
                if valid and not pix['ghost'][j]]
        pix['use'] = kept[:4]
        result = dict(cands=[(b, 0) for b, _ in kept], denom=pix['denom'])
        pix['windows'] = place(cfg, result, cfg['num_echoes'])
        pix['win_retro'] = [bool(start is not None and pix['use'][w][1]) for w, start in enumerate(pix['windows'])]
    return pixels


def coarse_before(zoom, t, coarse_width):
    """Coarse count before step t in 1/256 counts, linear inside a coarse bin.
    A coarse bin is at most 2^7 steps, so the share is exact."""
    shift = 4 + coarse_width
    k = t >> shift
    if k >= len(zoom['raw']):
        return zoom['prefix'][-1] << FRACTION
    return (zoom['prefix'][k] << FRACTION) + ((zoom['raw'][k] * (t - (k << shift))) << (FRACTION - shift))


def seeds(cfg, zoom, window, count):
    start = zoom['windows'][window]
    if start is None:
        return [0] * count
    span = cfg['fine_dead_span'] << cfg['fine_width']
    out = []
    for i in range(count):
        t = start + (i << cfg['fine_width'])
        u = min(max(t - span, 0), start) if cfg['fine_dead_span'] else 0
        out.append(coarse_before(zoom, start, cfg['coarse_width']) - coarse_before(zoom, u, cfg['coarse_width']))
    return out


def reject_terms(cfg, zoom, window, count):
    """Coarse rejects in the dead span of each fine bin, 0 outside a placed window."""
    start = zoom['windows'][window]
    density = reject_density(cfg, zoom.get('reject', 0))
    if start is None or density == 0:
        return [0] * count
    span = cfg['fine_dead_span'] << cfg['fine_width']
    return [reject_term(cfg, density, min(span, start + (i << cfg['fine_width']))) for i in range(count)]


def fine_sigma(seed, rejects, rho):
    """Seeds and rejects scaled to the fine denominator, in 1/256 counts."""
    return [min(((e + a) * rho + 32768) >> 16, SIGMA_MAX) for e, a in zip(seed, rejects)]


def measure(cfg, zoom, window, h, tot_sum, denom, a_f, thr, rho):
    tpl = Template(cfg)
    count = min(cfg['fine_bins'], 64)
    h = [int(v) for v in h[:count]] + [0] * max(0, count - len(h))
    start = zoom['windows'][window]
    seed = seeds(cfg, zoom, window, count)
    rejects = reject_terms(cfg, zoom, window, count)
    sigma = fine_sigma(seed, rejects, rho)
    c, _, clamp, _, _ = correct(h, denom, cfg['fine_spads_log2'], cfg['fine_dead_span'], sigma,
                          power_of(cfg, zoom.get('pixel', 1)))
    y = [tpl.at(c, count, i) for i in range(-1, count + 1)]
    p = max(range(count), key=lambda i: (y[i + 1], -i))
    ramb = a_f * tpl.w1
    reach = tpl.n >> 1
    d = {i: max(c[i] - a_f, 0) for i in range(max(p - reach, 0), min(p + reach + 1, count))}
    m = dict(found=start is not None and denom != 0 and y[p + 1] >= thr
             and sum(d.values()) >= 256 * cfg.get('min_signal', 1),
             peak_bin=p, y_prev=y[p] - ramb, y_peak=y[p + 1] - ramb, y_next=y[p + 2] - ramb,
             cen_num=sum((i - p) * v for i, v in d.items()), cen_den=sum(d.values()),
             width=sum(1 for v in c if 2 * v >= c[p] + a_f) if c[p] > a_f else 0,
             at_edge=p in (0, count - 1), tot_sum=tot_sum, tot_count=sum(h),
             noise=min(a_f * tpl.n, CBIN_MAX), start=start or 0, seed=seed,
             cbin=c, filt=y[1:-1], ambient=a_f, rejects=rejects)
    return m, clamp


def echo(cfg, m, denom):
    """Range estimator on one measurement."""
    den = 2 * m['y_peak'] - m['y_prev'] - m['y_next']
    if cfg['interp_parabola'] and den > 0:
        num = m['y_next'] - m['y_prev']
        num, negative = abs(num) * 128, num < 0
    else:
        num, negative, den = abs(m['cen_num']) * 256, m['cen_num'] < 0, m['cen_den']
    off = min(num // den, 128) if den > 0 else 0
    off = -off if negative else off
    mean = min(m['tot_sum'] // m['tot_count'], 63) if m['tot_count'] else 0
    walk = cfg['walk'][mean] if 'walk' in cfg else 0
    base = m['peak_bin'] * 256 + 128 + off
    t = m['start'] * 256 + (base << cfg['fine_width']) - walk * 16
    clamped = t < 0
    t = max(t, 0)
    rng = (t * MM_K + (1 << 23)) >> 24
    quotient = m['cen_den'] // (4 * denom) if denom else 0
    u = (m['cen_den'] + m['noise']) >> 8
    r = isqrt(u)
    return dict(offset=off, time_q8=t, range_mm=min(rng, RANGE_MAX), intensity=min(quotient, 65535),
                pulse_width=min(m['width'], 63),
                confidence=min(m['cen_den'] // (16 * r), 255) if r else 0,
                at_edge=m['at_edge'], clamped=clamped, saturated=rng > RANGE_MAX or quotient > 65535)


def fine(cfg, zoom, hists, tot_sums, denom, num_echoes, ctx_flags=0):
    """Echoes of one pixel, hists and tot_sums indexed by window."""
    tpl = Template(cfg)
    coarse_denom = max(zoom['denom'], 1)
    if denom == 0 or zoom['denom'] == 0:
        a_f = 0
    else:
        a_f = div(zoom['ambient'] * denom, coarse_denom, 4 + cfg['coarse_width'] - cfg['fine_width'])
    thr = tpl.threshold(cfg, a_f)
    q, shift = recip(coarse_denom)
    rho = (denom * q) >> (21 - shift)
    clamp = False
    flags = 0
    items = []
    for w in range(min(cfg['num_windows'], 4)):
        m, window_clamp = measure(cfg, zoom, w, hists.get(w, [0] * 64), tot_sums.get(w, 0),
                                  denom, a_f, thr, rho)
        clamp |= window_clamp
        m['flags'] = zoom['flags'] | (ctx_flags & CTX_FLAGS) | ((denom == 0) << FLAG_NO_DENOM) \
            | (clamp << FLAG_LIVE_CLAMP)
        m.update(echo(cfg, m, denom))
        flags |= m['flags']
        items.append(m)
    found = [m for m in items if m['found']]
    if len(found) > num_echoes:
        flags |= 1 << FLAG_TRUNCATED
    return dict(items=items, echoes=found[:num_echoes], flags=flags, a_f=a_f, threshold=thr,
                ambient=min(zoom['ambient'] >> 4, 65535))


# -----------------------------------------------------------------------------
# Self-test
# -----------------------------------------------------------------------------
def check_correction(rng, draws):
    """Corrected bins and probabilities against the exact quotients, over live
    counts of every length. Returns the worst excess of each, relative to the
    exact value, or None when a bin leaves its bound."""
    # q is never low, and is high by under 2^-21 from its rounding and 2^-15
    # from the truncation of the normalized live count
    excess = (1 + Fraction(1, 1 << 21)) * (1 + Fraction(1, 1 << 15)) - 1
    worst = [Fraction(0), Fraction(0)]
    for _ in range(draws):
        total = rng.randint(1, 1024) << rng.randrange(5)
        top = (total << FRACTION).bit_length()
        live = min(max(rng.getrandbits(rng.randint(FRACTION + 1, top)), ONE), total << FRACTION)
        count = rng.choice([1, COUNT_MAX, rng.randint(0, COUNT_MAX)])
        c, _, clamp, prob, _ = correct([count], total, 0, 0, [(total << FRACTION) - live])
        for k, (seen, exact, limit) in enumerate(((c[0], Fraction(count * total << (2 * FRACTION), live),
                                                    CBIN_MAX),
                                                   (prob[0], Fraction(count << (16 + FRACTION), live),
                                                    PROB_MAX))):
            low = min(math.floor(exact), limit)
            high = min(math.floor(exact * (1 + excess)), limit)
            if clamp or not low <= seen <= high:
                print(f'lane self-test: h {count}, S {total}, live {live}/256: {seen} outside {low} to {high}')
                return None
            if exact and seen < limit:
                worst[k] = max(worst[k], (seen - exact) / exact)
    return worst


def check_whole_live():
    """A live count of exactly S gives h x 256 for every S and count, and one
    under a count is clamped to one."""
    for total in range(1, (1024 << 4) + 1):
        for count in (1, 2, 3, 1000, COUNT_MAX - 1, COUNT_MAX):
            c, _, clamp, _, _ = correct([count], total, 0, 0)
            if c[0] != count << FRACTION or clamp:
                print(f'lane self-test: h {count}, S {total}: {c[0]}, {count << FRACTION} expected')
                return False
        live = ONE - 1 - total % (2 * ONE)
        c, _, clamp, _, _ = correct([7], total, 0, 0, [(total << FRACTION) - live])
        if c[0] != min((7 * total) << FRACTION, CBIN_MAX) or not clamp:
            print(f'lane self-test: S {total}, live {live}/256 not clamped to one count')
            return False
    return True


def seed_example(coarse_denom):
    """Fine seeds of a one-SPAD pixel of 16 shots against the floating-point
    model. Returns the worst difference in counts."""
    import numpy as np
    import accuracy

    rng = random.Random(5)
    cfg = dict(coarse_bins=128, coarse_width=0, fine_bins=64, fine_width=0, coarse_dead_span=2,
               fine_dead_span=40, coinc_en=0)
    raw = [min(rng.randint(0, 3) + (rng.randint(6, 16) if 60 <= k < 66 else 0), 16) for k in range(128)]
    prefix = [0]
    for count in raw:
        prefix.append(prefix[-1] + count)
    row = accuracy.Row()
    row.cfg = dict(coarse_bins=128, coarse_width=0, fine_bins=64, fine_width=0, coarse_valid=coarse_denom,
                   fine_valid=16, coarse_spads_log2=0, fine_spads_log2=0, coarse_dead=2, fine_dead=40,
                   num_taps=3, parabola=0, num_pixels=8)
    row.coarse[0] = np.array(raw, dtype=float)
    q, shift = recip(coarse_denom)
    rho = (16 * q) >> (21 - shift)
    worst = 0.0
    for start in range(1000, 1100, 7):
        zoom = dict(raw=raw, prefix=prefix, windows=[start, None, None, None], reject=0)
        sigma = fine_sigma(seeds(cfg, zoom, 0, 64), reject_terms(cfg, zoom, 0, 64), rho)
        floating = accuracy.fine_seed(row, 0, start)
        worst = max(worst, float(np.max(np.abs(np.array(sigma) / ONE - floating))))
    return worst


def selftest():
    worst = check_correction(random.Random(3), 200000)
    if worst is None:
        return 1
    print(f'lane self-test: corrected bins high by at most {float(worst[0]):.3e} of the exact value, '
          f'probabilities by {float(worst[1]):.3e}, and never low by a unit')
    if not check_whole_live():
        return 1
    print('lane self-test: a live count of S gives h x 256 for every S to 16,384, one under a count is clamped')
    for coarse_denom in (16, 15):
        worst = seed_example(coarse_denom)
        if worst > 1 / ONE:
            print(f'lane self-test: fine seed with C = {coarse_denom} off by {worst:.5f} counts')
            return 1
        print(f'lane self-test: fine seed of 16 shots with C = {coarse_denom} within {worst:.5f} counts '
              f'of the floating-point model')
    return 0


if __name__ == '__main__':
    parser = argparse.ArgumentParser()
    parser.add_argument('--selftest', action='store_true')
    if parser.parse_args().selftest:
        sys.exit(selftest())
    parser.print_usage()
    sys.exit(2)
