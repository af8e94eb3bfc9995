#!/usr/bin/env python3
# =============================================================================
# accuracy_study.py : integer lane model against the floating-point model
# =============================================================================
"""Draws coarse and fine histograms of a simulated SPAD pixel, runs the
integer lane model and the floating-point model on the same histograms and
prints the share of echoes within a quarter fine bin. It measures the spec's
integer algorithm, not the block, at shot counts that the top-level tests do
not reach."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import accuracy  # noqa: E402
import lane_fixed  # noqa: E402

FINE_BINS = 64
SPADS = 16
DEAD_STEPS = 64
PULSE_SIGMA = 3.0
AMBIENT_PER_GATE = 2.0


class Sensor:
    """Poisson photons on 16 SPADs with a non-paralyzable dead time."""

    def __init__(self, rng, range_steps):
        self.rng = rng
        self.range_steps = range_steps

    def pass_events(self, targets, shots):
        stamps = []
        for _ in range(shots):
            times = [self.rng.uniform(0, self.range_steps, self.rng.poisson(AMBIENT_PER_GATE))]
            for centre, signal in targets:
                times.append(centre + PULSE_SIGMA * self.rng.standard_normal(self.rng.poisson(signal)))
            times = np.sort(np.concatenate(times))
            spad = self.rng.integers(0, SPADS, len(times))
            dead_until = np.full(SPADS, -np.inf)
            for time, which in zip(times, spad):
                if time < dead_until[which]:
                    continue
                dead_until[which] = time + DEAD_STEPS
                if 0 <= time < self.range_steps:
                    stamps.append(int(time))
        return np.array(stamps, dtype=int)


def study(bins, coarse_width, fine_width, shots, matched, pixels, seed):
    rng = np.random.default_rng(seed)
    cstep, fwid = 16 << coarse_width, 1 << fine_width
    sensor = Sensor(rng, bins * cstep)
    row = accuracy.Row()
    row.taps = [1, 2, 1]
    row.cfg = dict(coarse_bins=bins, coarse_width=coarse_width, fine_bins=FINE_BINS, fine_width=fine_width,
                   coarse_valid=shots, fine_valid=shots,
                   coarse_spads_log2=4 if matched else 0, fine_spads_log2=4 if matched else 0,
                   coarse_dead=max(1, -(-DEAD_STEPS // cstep)) if matched else 0,
                   fine_dead=min(127, DEAD_STEPS // fwid) if matched else 0,
                   num_taps=3, parabola=0, num_pixels=pixels)
    lanes = accuracy.lane_cfg(row)
    tally = accuracy.Tally()
    errors = []
    for pixel in range(pixels):
        targets = [(rng.uniform(0.05, 0.95) * bins * cstep, rng.choice([0.3, 1.0, 3.0, 6.0]))
                   for _ in range(rng.integers(1, 3))]
        stamps = sensor.pass_events(targets, shots)
        coarse = np.minimum(np.bincount(stamps // cstep, minlength=bins)[:bins], 4095)
        row.coarse[pixel] = coarse.astype(float)
        zoom = lane_fixed.coarse(lanes, [int(v) for v in coarse], shots, 4)

        stamps = sensor.pass_events(targets, shots)
        hists = {}
        for w, start in enumerate(zoom['windows']):
            if start is None:
                continue
            inside = stamps[(stamps >= start) & (stamps < start + FINE_BINS * fwid)]
            hists[w] = [int(v) for v in np.minimum(np.bincount((inside - start) // fwid,
                                                               minlength=FINE_BINS), 4095)]
        fine = lane_fixed.fine(lanes, zoom, hists, {}, shots, 4)

        corrected = accuracy.coates(row.coarse[pixel], shots, 1 << row.cfg['coarse_spads_log2'],
                                    row.cfg['coarse_dead'])
        ambient = accuracy.coarse_ambient(row, corrected)
        for w, item in enumerate(fine['items']):
            if not item['found']:
                continue
            expected, signal = accuracy.fine_reference(row, pixel, item['start'],
                                                       np.array(hists[w], dtype=float), ambient)
            if signal <= 0.0:
                tally.no_signal += 1
                continue
            error = (item['time_q8'] / 256.0 - expected) / fwid
            errors.append(abs(error))
            tally.compared += 1
            tally.within += abs(error) <= accuracy.RANGE_TOLERANCE
    worst = max(errors) if errors else 0.0
    share = 100.0 * tally.within / max(tally.compared, 1)
    print(f'{bins} coarse bins of {cstep} steps, fine bins of {fwid} steps, {shots} shots, '
          f'{"sensor-matched" if matched else "one SPAD, whole-window dead span"}: '
          f'{tally.compared} echoes, {share:.2f} % within a quarter fine bin, worst {worst:.2f} bins')
    return share


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--pixels', type=int, default=500)
    parser.add_argument('--seed', type=int, default=1)
    parser.add_argument('--shots', type=int, nargs='+', default=[16, 1024])
    args = parser.parse_args()
    for shots in args.shots:
        for bins, coarse_width, fine_width in ((512, 0, 0), (512, 1, 1), (246, 3, 3)):
            for matched in (False, True):
                study(bins, coarse_width, fine_width, shots, matched, args.pixels, args.seed)
    return 0


if __name__ == '__main__':
    sys.exit(main())
