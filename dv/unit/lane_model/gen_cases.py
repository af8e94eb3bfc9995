#!/usr/bin/env python3
# =============================================================================
# gen_cases.py : random pixels with expected lane results
# =============================================================================
"""Writes dv/tests/cases/lane_model_cases.txt and, for filtered rows,
dv/tests/cases/lane_model_coinc_cases.txt. Every case is a random row set
and pixel, and the expected values come from dv/model/lane_fixed.py, the
Python twin of the lane model. dv/tests/cases/lane_model_ghost_cases.txt
holds random rows of coarse candidates with their ghost decisions and
windows. The files are generated; run this script to rebuild them."""
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, '..', '..', 'model'))
import lane_fixed as lf  # noqa: E402

CASE_DIR = os.path.join(HERE, '..', '..', 'tests', 'cases')
CASES = 200
SEED = 20261220
COINC_SEED = 20261221
GHOST_SEED = 20261222
GHOST_CASES = 60


def draw_cfg(rng):
    while True:
        cw = rng.randrange(4)
        fw = rng.randrange(4)
        coarse_bins = rng.randint(128, min(512, 32768 >> (4 + cw)))
        fine_bins = rng.randint(16, 64)
        if (fine_bins << fw) >= (16 << cw):
            break
    echoes = rng.choice([2, 4])
    cfg = dict(coarse_bins=coarse_bins, coarse_width=cw, fine_bins=fine_bins, fine_width=fw,
               num_windows=rng.randint(1, echoes), coarse_spads_log2=rng.randrange(5),
               fine_spads_log2=rng.randrange(5),
               coarse_dead_span=rng.choice([0, 0, 1, 2, rng.randint(1, 130)]),
               fine_dead_span=rng.choice([0, 0, 1, rng.randint(1, 127)]),
               ambient_min_bins=rng.choice([0, 1, 32, rng.randint(0, 600)]),
               min_signal=rng.choice([1, 1, rng.randint(1, 200)]),
               num_taps=rng.choice([1, 3, 3, 5, 8, rng.randint(0, 9)]),
               taps=[rng.choice([0, 1, 2, rng.randint(0, 255)]) for _ in range(8)],
               k_thresh=rng.choice([0, 256, 1024, rng.randint(0, 65535)]),
               interp_parabola=rng.randrange(2),
               walk=[rng.choice([0, rng.randint(-32768, 32767), rng.randint(-64, 64)]) for _ in range(64)])
    return cfg, echoes


def pulse(rng, count, centre, width, amplitude):
    out = [0.0] * count
    for i in range(max(0, int(centre - 4 * width)), min(count, int(centre + 4 * width) + 1)):
        out[i] += amplitude * pow(2.718281828, -0.5 * ((i - centre) / width) ** 2)
    return out


def draw_counts(rng, rate):
    out = []
    for value in rate:
        # Poisson by inversion is slow for large means, so use a rounded normal there
        if value > 30:
            count = int(round(rng.gauss(value, value ** 0.5)))
        else:
            limit, k, product = pow(2.718281828, -value), 0, rng.random()
            while product > limit:
                k += 1
                product *= rng.random()
            count = k
        out.append(min(max(count, 0), 4095))
    return out


def draw_pixel(rng, cfg):
    bins = cfg['coarse_bins']
    denom = rng.choice([0, 16, 64, 1024, rng.randint(1, 1024), rng.randint(1, 40)])
    ambient = rng.choice([0.0, 0.05, 0.5, 3.0, rng.uniform(0, 40)])
    rate = [ambient] * bins
    for _ in range(rng.choice([0, 1, 2, 4, 9])):
        shape = pulse(rng, bins, rng.uniform(-1, bins), rng.uniform(0.3, 3.0),
                      rng.choice([5, 50, 500, 5000, rng.uniform(1, 3000)]))
        rate = [a + b for a, b in zip(rate, shape)]
    return denom, draw_counts(rng, rate)


def draw_fine(rng, cfg, zoom):
    bins = cfg['fine_bins']
    hists, tots = {}, {}
    for w in range(4):
        if zoom['windows'][w] is None and rng.random() < 0.8:
            hists[w] = [0] * 64
            tots[w] = 0
            continue
        ambient = rng.choice([0.0, 0.1, 1.0, rng.uniform(0, 20)])
        rate = [ambient] * bins
        if rng.random() < 0.9:
            shape = pulse(rng, bins, rng.uniform(-1, bins), rng.uniform(0.3, 4.0),
                          rng.choice([3, 30, 300, 3000, rng.uniform(1, 1000)]))
            rate = [a + b for a, b in zip(rate, shape)]
        hists[w] = draw_counts(rng, rate) + [0] * (64 - bins)
        tots[w] = min(sum(hists[w]) * rng.randint(0, 70), (1 << 22) - 1)
    return rng.choice([0, 16, 64, 1024, rng.randint(1, 1024)]), hists, tots


def flags_of(rng):
    return rng.choice([0, 0, 0, rng.randrange(256)])


def draw_coinc(rng, cfg, hist):
    """Filter settings, pixel and coarse reject total of a filtered row. A
    filtered row never has a dead span of 0."""
    cfg['coarse_dead_span'] = cfg['coarse_dead_span'] or rng.randint(1, 130)
    cfg['fine_dead_span'] = cfg['fine_dead_span'] or rng.randint(1, 127)
    cfg['coinc_en'] = 1
    cfg['coinc_min'] = rng.choice([1, 2])
    cfg['num_pixels'] = rng.choice([32, 128])
    pixel = rng.choice([0, 1, cfg['num_pixels'] - 2, cfg['num_pixels'] - 1,
                        rng.randrange(cfg['num_pixels'])])
    reject = rng.choice([0, sum(hist), 3 * sum(hist), rng.randint(0, 65535), 65535])
    return pixel, min(reject, 65535)


def write(name, seed, coinc):
    rng = random.Random(seed)
    lines = [f'# generated by dv/unit/lane_model/gen_cases.py from dv/model/lane_fixed.py, seed {seed}',
             f'cases {CASES}']
    for case in range(CASES):
        cfg, echoes = draw_cfg(rng)
        denom, hist = draw_pixel(rng, cfg)
        pixel, reject = draw_coinc(rng, cfg, hist) if coinc else (1, 0)
        coarse_flags = flags_of(rng)
        zoom = lf.coarse(cfg, hist, denom, echoes, coarse_flags, pixel, reject)
        fine_denom, hists, tots = draw_fine(rng, cfg, zoom)
        fine_flags = flags_of(rng)
        record = lf.fine(cfg, zoom, hists, tots, fine_denom, echoes, fine_flags)

        keys = ['coarse_bins', 'coarse_width', 'fine_bins', 'fine_width', 'num_windows',
                'coarse_spads_log2', 'fine_spads_log2', 'coarse_dead_span', 'fine_dead_span',
                'ambient_min_bins', 'min_signal', 'num_taps', 'k_thresh', 'interp_parabola']
        lines.append(f'case {case} {echoes} ' + ' '.join(str(cfg[k]) for k in keys))
        lines.append('taps ' + ' '.join(map(str, cfg['taps'])))
        lines.append('walk ' + ' '.join(map(str, cfg['walk'])))
        if coinc:
            lines.append(f"coinc {cfg['coinc_min']} {cfg['num_pixels']} {pixel} {reject}")
        lines.append(f'coarse {denom} {coarse_flags} ' + ' '.join(map(str, hist)))
        lines.append(f'fine {fine_denom} {fine_flags}')
        for w in range(4):
            lines.append(f'window {tots[w]} ' + ' '.join(map(str, hists[w][:64])))

        cands = zoom['cands'] + [(0, 0)] * (8 - len(zoom['cands']))
        lines.append(f"expect_coarse {zoom['ambient']} {zoom['threshold']} {zoom['flags']} {len(zoom['cands'])} "
                     + ' '.join(f'{b} {s}' for b, s in cands))
        probe = [(zoom['prob'][b], int(zoom['cap'][b]), lf.photons(zoom['prob'][b])) for b, _ in zoom['cands']]
        probe += [(0, 0, 0)] * (8 - len(probe))
        lines.append('expect_prob ' + ' '.join(f'{p} {c} {lam}' for p, c, lam in probe))
        lines.append('expect_windows ' + ' '.join('0 0' if s is None else f'1 {s}' for s in zoom['windows']))
        slots = []
        for m in record['echoes']:
            slots.append((m['range_mm'] << 33) | (m['intensity'] << 17) | (m['pulse_width'] << 11)
                         | (m['confidence'] << 3) | (int(m['at_edge']) << 2) | (int(m['clamped']) << 1)
                         | int(m['saturated']))
        slots += [0] * (4 - len(slots))
        lines.append(f"expect_record {len(record['echoes'])} {record['ambient']} {record['flags']} "
                     + ' '.join(map(str, slots)))
        for w in range(4):
            if w < len(record['items']):
                m = record['items'][w]
                lines.append(f"expect_window {int(m['found'])} {m['peak_bin']} {m['offset']} {m['time_q8']} "
                             f"{m['cen_num']} {m['cen_den']} {m['width']} {m['flags']}")
            else:
                lines.append('expect_window 0 0 0 0 0 0 0 0')
        lines.append('end')
    path = os.path.join(CASE_DIR, name)
    with open(path, 'w') as handle:
        handle.write('\n'.join(lines) + '\n')
    print(f'{path}: {CASES} cases')


def first_probs():
    """Smallest probability of every estimate that the tables give."""
    out = {}
    for prob in range(65536):
        out.setdefault(lf.photons(prob), prob)
    return out


def prob_near(rng, probs, target):
    """A probability whose estimate is the target or the nearest one the tables give."""
    for step in range(64):
        for value in (target - step, target + step):
            if value in probs:
                return min(probs[value] + rng.randrange(2), 65535) if lf.photons(probs[value] + 1) == value \
                    else probs[value]
    return rng.randrange(65536)


def draw_ghost_row(rng, probs):
    cfg, echoes = draw_cfg(rng)
    cfg['num_echoes'] = echoes
    cfg['ghost_en'] = int(rng.random() < 0.9)
    cfg['ghost_thresh'] = rng.choice([1024, 0, 4095, 2838, rng.randint(0, 4095), rng.randint(300, 2000)])
    cfg['ghost_ratio'] = rng.choice([64, 0, 255, 1, rng.randrange(256)])
    cfg['ghost_span'] = rng.choice([1, 2, 8, rng.randint(1, 8)])
    cfg['ghost_tol'] = rng.choice([0, 1, 7, rng.randrange(8)])
    pixels = rng.choice([8, 32, 128])
    bins = cfg['coarse_bins']
    sources = [(rng.randrange(pixels), rng.randrange(bins),
                rng.choice([2838, cfg['ghost_thresh'], rng.randint(0, 2838)]))
               for _ in range(rng.choice([1, 2, 4, 12]))]
    row = []
    for p in range(pixels):
        denom = rng.choice([0] + [rng.randint(1, 1024)] * 15)
        cands = []
        used = set()
        count = 0 if denom == 0 else rng.choice([0, 1, 2, 3, 8, rng.randint(0, 8)])
        for j in range(count):
            near = [s for s in sources if 0 < abs(s[0] - p) <= cfg['ghost_span'] + 1]
            if near and rng.random() < 0.7:
                _, sb, lam = rng.choice(near)
                b = min(max(sb + rng.randint(-cfg['ghost_tol'] - 1, cfg['ghost_tol'] + 1), 0), bins - 1)
                limit = (cfg['ghost_ratio'] * lam) // 256
                prob = prob_near(rng, probs, rng.choice([limit, limit + 1, limit - 1, rng.randint(0, 2838)]))
            elif any(s[0] == p for s in sources) and j < 3:
                b = [s for s in sources if s[0] == p][0][1] if j == 0 else rng.randrange(bins)
                prob = prob_near(rng, probs, rng.choice([2838, cfg['ghost_thresh'], cfg['ghost_thresh'] - 1]))
            else:
                b = rng.randrange(bins)
                prob = rng.choice([rng.randrange(65536), 0, 65535])
            if b in used:
                continue
            used.add(b)
            cap = prob == 65535 or rng.random() < 0.1
            cands.append((1, b, prob, int(cap)))
        cands += [(0, 0, 0, 0)] * (8 - len(cands))
        row.append(dict(denom=denom, cands=cands))
    return cfg, lf.ghost_row(cfg, row)


def write_ghost(name, seed):
    rng = random.Random(seed)
    probs = first_probs()
    lines = [f'# generated by dv/unit/lane_model/gen_cases.py from dv/model/lane_fixed.py, seed {seed}',
             f'cases {GHOST_CASES}']
    ghosts = 0
    for case in range(GHOST_CASES):
        cfg, row = draw_ghost_row(rng, probs)
        keys = ['coarse_bins', 'coarse_width', 'fine_bins', 'fine_width', 'num_windows', 'num_echoes',
                'ghost_en', 'ghost_thresh', 'ghost_ratio', 'ghost_span', 'ghost_tol']
        lines.append(f'case {case} {len(row)} ' + ' '.join(str(cfg[k]) for k in keys))
        for p, pix in enumerate(row):
            lines.append(f"pixel {p} {pix['denom']} " + ' '.join(f'{v} {b} {pr} {c}' for v, b, pr, c in pix['cands']))
            bits = ''.join(f"{int(pix['retro'][j])}{int(pix['source'][j])}{int(pix['ghost'][j])}" for j in range(8))
            wins = ' '.join('0 0 0' if s is None else f"1 {s} {int(pix['win_retro'][w])}"
                            for w, s in enumerate(pix['windows']))
            lines.append(f"expect {pix['ghosts']} {bits} " + ' '.join(map(str, pix['lambda'])) + ' ' + wins)
            ghosts += pix['ghosts']
        lines.append('end')
    path = os.path.join(CASE_DIR, name)
    with open(path, 'w') as handle:
        handle.write('\n'.join(lines) + '\n')
    print(f'{path}: {GHOST_CASES} rows, {ghosts} ghosts')


def main():
    write('lane_model_cases.txt', SEED, False)
    write('lane_model_coinc_cases.txt', COINC_SEED, True)
    write_ghost('lane_model_ghost_cases.txt', GHOST_SEED)


if __name__ == '__main__':
    main()
