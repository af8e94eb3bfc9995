#!/usr/bin/env python3
# =============================================================================
# run_coverage.py : line and branch coverage of the RTL in Verilator
# =============================================================================
"""Figures are taken over the files under rtl/, less rtl/models/, from the
passing tests only. The models hold no line or branch point outside those
files (scope.vlt), so that the runs do not count what is never read, and
they hold every covergroup bin.

line    a source line inside a block or arm that Verilator marks, hit
        when a block or arm spanning it ran
branch  an arm of an if or else-if chain, the else arm also where none is
        written, an arm of a ?: operator, or a case item including
        default, hit when taken

Verilator files the arms of an else-if chain and the case items as line
points, so arms are told from blocks by the point comment, not its type.
A case without default has no point for the fall-through.

Every point of a line in a generate loop or in several parameter sets
counts once, hit when any copy was hit. Zero-count points of mlh_top in
both builds are merged in, so logic that no test reaches still counts.
They are taken from a short run on each top-level testbench model, which
holds the same line and branch points as mlh_top built alone.

Each build key (testbench, top, file list and defines) is built once, and
every test of the key runs on that model with its own plusargs, log and
coverage data file. Each test runs once, on the first seed of its list line.
Runs that have a time from the previous run of the same build folder start
longest first, behind those that have none. A folder with no times takes
those of the last make test beside it (build/tests).

The run passes when every test passed, lines and branches each reach 90%,
and every cover bin was hit or is listed in the test plan's table of
unreachable cover bins with its reason. A missing or malformed table, or a
listed bin that the data does not hold or that was hit, fails the run.
"""
import glob
import json
import os
import re
import shlex
import shutil
import signal
import sys
import time

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..'))
from run_tests import (call, first_error, longest_first, parse, read_durations,  # noqa: E402
                       run_shared, stop_running, usable_cores, verilator_args,
                       verilator_model, whole_block, write_durations)

TARGET = 90.0
ARMS = ('if', 'elsif', 'else', 'case', 'cond_then', 'cond_else')
COVERAGE = os.environ.get('VERILATOR_COVERAGE', 'verilator_coverage')
EXCLUSIONS = os.path.join(os.path.dirname(os.path.abspath(__file__)), 'exclusions.txt')
TEST_PLAN = 'doc/verification.rst'
UNREACHABLE_TITLE = '.. table:: Unreachable cover bins'

# The top-level testbench sets the block's size from MLH_SMALL. Its first
# access test reads the size from the build register and checks it.
INVENTORY = {
    'large': '',
    'small': '+define+MLH_SMALL',
}
INVENTORY_RUN = '+test=apb_first'


class ReportError(Exception):
    pass


# -----------------------------------------------------------------------------
# Build and run
# -----------------------------------------------------------------------------
# One model is built for each build key and every test of the key runs on it,
# each with its own folder, log and coverage data.
def job_files(build, job):
    folder = os.path.join(build, job['name'])
    return folder, os.path.join(folder, 'coverage.dat'), os.path.join(folder, 'result.json')


def reused(build, job):
    """The result of an earlier run, where a rerun of the report alone asks for it."""
    _, _, state = job_files(build, job)
    if os.environ.get('COVERAGE_REUSE') and os.path.exists(state):
        with open(state) as handle:
            return dict(job, **json.load(handle))
    return None


def job_runner(build, limits):
    def run(job, binary, out):
        folder, data, state = job_files(build, job)
        os.makedirs(folder, exist_ok=True)
        for stale in (data, state):
            if os.path.exists(stale):
                os.remove(stale)
        result = run_job(job, binary, out, folder, data, limits)
        with open(state, 'w') as handle:
            json.dump({key: result[key] for key in ('state', 'error', 'secs', 'data')
                       if key in result}, handle)
        return result
    return run


def run_job(job, binary, out, folder, data, limits):
    if binary is None:
        with open(os.path.join(folder, 'run.log'), 'w') as handle:
            handle.write(out)
        return dict(job, state='build', error=first_error(out), secs=0.0)
    start = time.time()
    code, out = call([binary] + verilator_args(job, data), os.path.join(folder, 'run.log'),
                     limits['run'])
    ok = code == 0 and 'TEST PASSED' in out and '%Error' not in out
    if ok and not os.path.exists(data):
        return dict(job, state='run', error='no coverage data written', secs=time.time() - start)
    return dict(job, state='pass' if ok else 'run', error='' if ok else first_error(out),
                data=data, secs=time.time() - start)


def remove_model(key, binary):
    # a whole-design model takes up to a gigabyte of objects
    if binary:
        shutil.rmtree(os.path.dirname(binary), ignore_errors=True)


def build_and_run(jobs, build, limits, workers):
    """Results in the order of jobs, one for each."""
    results = {}
    fresh = []
    for job in jobs:
        earlier = reused(build, job)
        if earlier is None:
            fresh.append(job)
        else:
            results[job['name']] = earlier

    def report(result):
        if 'state' not in result:
            # the runner itself failed, its last line says how
            result = dict(result['test'], state='run', error=result['error'], secs=0.0)
        results[result['name']] = result

    optimize = os.environ.get('COVERAGE_OPT', '-O1')
    # a fresh folder takes the times of make test, where it ran before
    durations = read_durations(build) or read_durations(
        os.path.join(os.path.dirname(build), 'tests'))
    run_shared(fresh, workers,
               verilator_model(os.path.join(build, 'models'), limits['build'], optimize,
                               coverage=True, workers=workers),
               job_runner(build, limits),
               report, rank=lambda job: longest_first(job, durations), finish=remove_model)
    write_durations(build, [dict(test=job, ok=results[job['name']]['state'] == 'pass',
                                 secs=results[job['name']]['secs']) for job in fresh])
    return [results[job['name']] for job in jobs]


def collect(only):
    jobs = []
    for path in sorted(glob.glob('dv/tests/*.list')):
        seen = set()
        for test in parse(path, only, verilator=True):
            if test['name'] in seen:
                continue
            seen.add(test['name'])
            jobs.append(dict(test, inventory=False))
    return jobs


# -----------------------------------------------------------------------------
# Coverage data
# -----------------------------------------------------------------------------
def span(text, line):
    lines = set()
    for part in filter(None, text.split(',')):
        low, _, high = part.partition('-')
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {line}


def read_points(path, root):
    points = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors='replace') as handle:
        for number, raw in enumerate(handle, 1):
            raw = raw.rstrip('\n')
            if not raw or raw.startswith('#'):
                continue
            match = pattern.match(raw)
            if not match:
                raise ReportError(f'{path}:{number}: unparsed line')
            fields = dict(item.split('\x02', 1) for item in match.group(1).split('\x01') if item)
            source = os.path.normpath(os.path.relpath(fields['f'], root)
                                      if os.path.isabs(fields['f']) else fields['f'])
            kind = fields.get('t', '')
            if kind not in ('line', 'branch'):
                kind = 'user'
            elif fields.get('o', '') not in ARMS + ('block',):
                raise ReportError(f"{path}:{number}: point comment {fields.get('o')!r} not expected")
            line = int(fields['l'])
            # the bins of an array, an automatic set or a cross share one
            # source place, so a cover point is told apart by its bin name
            label = fields.get('h', '') if kind == 'user' else fields.get('o', '')
            key = (source, line, int(fields.get('n', 0)), kind, label)
            entry = points.setdefault(key, dict(count=0, lines=span(fields.get('S', ''), line),
                                                page=fields.get('page', ''),
                                                name=fields.get('h', '')))
            entry['count'] += int(match.group(2))
    return points


def is_rtl(source):
    return source.startswith('rtl/') and not source.startswith('rtl/models/')


def is_branch(key):
    return key[4] in ARMS


def zeroed(source, target):
    with open(source) as reader, open(target, 'w') as writer:
        for raw in reader:
            writer.write(re.sub(r" \d+$", ' 0', raw) if raw.startswith('C ') else raw)


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(path, points):
    excluded = {}
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            if not raw.strip() or raw.lstrip().startswith('#'):
                continue
            where = f'{os.path.basename(path)}:{number}'
            try:
                words = shlex.split(raw)
            except ValueError as exc:
                raise ReportError(f'{where}: {exc}')
            if len(words) < 5:
                raise ReportError(f'{where}: needs file, line, point, source text and reason')
            source, line, kind, text, reason = words[0], int(words[1]), words[2], words[3], ' '.join(words[4:])
            try:
                with open(source) as rtl:
                    content = rtl.read().splitlines()
            except OSError:
                raise ReportError(f'{where}: {source} cannot be read')
            # the line number is a hint, the text places the point
            found = [index + 1 for index, code in enumerate(content) if text in code]
            if not found:
                raise ReportError(f'{where}: {source} no longer holds "{text}"')
            line = min(found, key=lambda candidate: abs(candidate - line))
            keys = [key for key in points
                    if key[0] == source and key[1] == line and kind in ('any', key[4])]
            if not keys:
                raise ReportError(f'{where}: no {kind} point at {source}:{line}')
            for key in keys:
                excluded[key] = reason
    return excluded


# -----------------------------------------------------------------------------
# Unreachable cover bins of the test plan
# -----------------------------------------------------------------------------
BIN_NAME = re.compile(r'^``([A-Za-z_]\w*(?:\.[^\s`]+)+)``$')


def read_unreachable(path):
    """The bin and reason of each row of the test plan's simple table titled
    Unreachable cover bins. A row starts with a bin name in the first column
    and may go on over lines whose first column is blank."""
    with open(path) as handle:
        lines = handle.read().splitlines()
    starts = [number for number, line in enumerate(lines) if line.strip() == UNREACHABLE_TITLE]
    if len(starts) != 1:
        raise ReportError(f'{path}: {len(starts)} tables titled "{UNREACHABLE_TITLE[11:]}", one expected')
    number = starts[0] + 1
    while number < len(lines) and not lines[number].strip():
        number += 1
    borders = []
    rows = []
    for number in range(number, len(lines)):
        line = lines[number]
        where = f'{path}:{number + 1}'
        if not borders:
            match = re.fullmatch(r'(\s*)(=+)(\s+)(=+)\s*', line)
            if not match:
                raise ReportError(f'{where}: table border expected')
            indent = len(match.group(1))
            first_end = indent + len(match.group(2))
            split = first_end + len(match.group(3))
            border = line.rstrip()
            borders.append(number)
            continue
        if line.rstrip() == border:
            borders.append(number)
            if len(borders) == 3:
                break
            continue
        if len(borders) == 1:
            if line[:indent].strip() or line[indent:split].strip() != 'Bin' \
                    or line[split:].strip() != 'Reason':
                raise ReportError(f'{where}: header Bin, Reason expected')
            continue
        if not line.strip() or line[:indent].strip() or line[first_end:split].strip():
            raise ReportError(f'{where}: row outside the table columns')
        first, second = line[indent:split].strip(), line[split:].strip()
        if first:
            match = BIN_NAME.match(first)
            if not match:
                raise ReportError(f'{where}: bin name in double back quotes expected')
            if not second:
                raise ReportError(f'{where}: no reason given for {first}')
            rows.append([match.group(1), second])
        elif second and rows:
            rows[-1][1] += ' ' + second
        else:
            raise ReportError(f'{where}: row outside the table columns')
    if len(borders) != 3:
        raise ReportError(f'{path}: table of unreachable cover bins not closed')
    unreachable = {}
    for name, reason in rows:
        if name in unreachable:
            raise ReportError(f'{path}: {name} listed twice')
        unreachable[name] = reason
    return unreachable


def check_unreachable(unreachable, cover):
    counts = dict(cover)
    for name in unreachable:
        if name not in counts:
            raise ReportError(f'{TEST_PLAN}: unreachable bin {name} is not in the coverage data')
        if counts[name]:
            raise ReportError(f'{TEST_PLAN}: unreachable bin {name} was hit {counts[name]} times')


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
def figures(points, excluded):
    files = {}
    for key, entry in points.items():
        if key[3] == 'user' or not is_rtl(key[0]) or key in excluded:
            continue
        record = files.setdefault(key[0], dict(lines={}, branch=[0, 0], missed=[]))
        for line in entry['lines']:
            record['lines'][line] = record['lines'].get(line, False) or entry['count'] > 0
        if is_branch(key):
            record['branch'][0] += entry['count'] > 0
            record['branch'][1] += 1
        if entry['count'] == 0:
            record['missed'].append(key)
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def write_report(path, files, results, excluded, cover, unreachable):
    rows = []
    total = [0, 0, 0, 0]
    for source in sorted(files):
        record = files[source]
        line_hit = sum(record['lines'].values())
        line_total = len(record['lines'])
        branch_hit, branch_total = record['branch']
        total = [a + b for a, b in zip(total, (line_hit, line_total, branch_hit, branch_total))]
        rows.append((source, line_hit, line_total, branch_hit, branch_total))
    rows.append(('total', *total))

    width = max(len(row[0]) for row in rows)
    with open(path, 'w') as handle:
        handle.write(f"{'file':{width}s}  {'lines':>11s}  {'line %':>6s}  "
                     f"{'branches':>11s}  {'branch %':>8s}\n")
        for source, line_hit, line_total, branch_hit, branch_total in rows:
            if source == 'total':
                handle.write('-' * (width + 46) + '\n')
            handle.write(f'{source:{width}s}  {line_hit:5d}/{line_total:<5d}  '
                         f'{percent(line_hit, line_total):6.1f}  {branch_hit:5d}/{branch_total:<5d}  '
                         f'{percent(branch_hit, branch_total):8.1f}\n')

        handle.write(f'\ncover points hit {len(cover) - len(missed_bins(cover))} of {len(cover)}, '
                     f'{len(unreachable)} unreachable\n')
        for name, count in cover:
            mark = 'hit ' if count else 'unreachable' if name in unreachable else 'MISS'
            handle.write(f"  {mark:11s} {count:10d}  {name}\n")

        handle.write('\nunreachable cover bins\n')
        for name, reason in sorted(unreachable.items()):
            handle.write(f'  {name}  {reason}\n')

        handle.write('\nexcluded points\n')
        for key, reason in sorted(excluded.items()):
            handle.write(f'  {key[0]}:{key[1]} {key[4]}  {reason}\n')

        handle.write('\ntests\n')
        for result in results:
            handle.write(f"  {state_text(result):28s} {result['name']:32s} "
                         f"{result['secs']:6.1f} s  {result['error']}\n")
    return total


def cover_bins(paths, root):
    """Every bin of the test plan's covergroups, by name, counts summed over
    the tests. A group counts in a test only where its started bin, sampled
    once at time zero, reads exactly one, because Verilator leaves stale
    counts in a group that a test never samples."""
    bins = {}
    for path in paths:
        groups = {}
        for key, entry in read_points(path, root).items():
            if key[3] != 'user' or not key[0].startswith('dv/') or not entry['name']:
                continue
            group = entry['name'].split('.', 1)[0]
            groups.setdefault(group, {})[entry['name']] = entry['count']
        for group, counts in groups.items():
            valid = counts.get(f'{group}.cp_started.started') == 1
            for name, count in counts.items():
                if name.endswith('.cp_started.started'):
                    continue
                # a group with no started bin cannot be trusted, so it is
                # listed under its own name and never counts as hit
                if f'{group}.cp_started.started' not in counts:
                    name = f'{name} (no started bin, not counted)'
                bins[name] = bins.get(name, 0) + (count if valid else 0)
    return sorted(bins.items())


def missed_bins(cover):
    return [name for name, count in cover if count == 0]


def write_missed(path, files):
    with open(path, 'w') as handle:
        for source in sorted(files):
            for key in sorted(files[source]['missed']):
                handle.write(f'{key[0]}:{key[1]}:{key[2]} {key[3]} {key[4]}\n')


def state_text(result):
    text = {'pass': 'PASS', 'build': 'DOES NOT BUILD', 'run': 'FAIL'}[result['state']]
    if result['known']:
        text += ' (known issue)'
    return text


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    for number in (signal.SIGINT, signal.SIGTERM):
        signal.signal(number, stop_running)
    root = os.getcwd()
    build = os.path.abspath(os.environ.get('BUILD_DIR', 'build/coverage'))
    workers = int(os.environ.get('JOBS', usable_cores()))
    # a shared top-level model took ten minutes to build on a loaded machine
    limits = dict(build=int(os.environ.get('BUILD_TIMEOUT', '1800')),
                  run=int(os.environ.get('RUN_TIMEOUT', '1800')))
    only = sys.argv[1:]
    os.makedirs(build, exist_ok=True)

    jobs = collect(only)
    if not jobs:
        print('no test selected')
        return 2
    for name, defines in INVENTORY.items():
        jobs.append(dict(name=f'mlh_top_{name}', top='tb_top', dut='mlh_top',
                         filelist='dv/tb/top.f', tb='dv/tb/tb_top.sv', seed='1', known=False,
                         defines=defines, plusargs=INVENTORY_RUN, inventory=True))

    # whole-block builds first, they take longest
    jobs.sort(key=lambda job: not whole_block(job))
    results = build_and_run(jobs, build, limits, workers)

    inventory = [r for r in results if r['inventory']]
    results = [r for r in results if not r['inventory']]
    for result in results:
        print(f"{state_text(result):28s} {result['name']:32s} {result['secs']:6.1f} s  "
              f"{result['error']}", flush=True)

    failed = [r for r in results if r['state'] != 'pass' and not r['known']]
    data = [r['data'] for r in results if r['state'] == 'pass']
    try:
        for result in inventory:
            if result['state'] != 'pass':
                raise ReportError(f"{result['name']} does not build or run: {result['error']}")
            zeroed(result['data'], os.path.join(build, result['name'] + '.dat'))
            data.append(os.path.join(build, result['name'] + '.dat'))

        merged = os.path.join(build, 'merged.dat')
        code, out = call([COVERAGE, '--write', merged] + data,
                         os.path.join(build, 'merge.log'), limits['run'])
        if code != 0:
            raise ReportError(f'merge failed: {first_error(out)}')
        code, out = call([COVERAGE, '--annotate', os.path.join(build, 'annotated'),
                          '--annotate-min', '1', merged],
                         os.path.join(build, 'annotate.log'), limits['run'])
        if code != 0:
            raise ReportError(f'annotation failed: {first_error(out)}')

        points = read_points(merged, root)
        excluded = read_exclusions(EXCLUSIONS, points)
        files = figures(points, excluded)
        if not files:
            raise ReportError('no RTL point in the merged data')
        cover = cover_bins([r['data'] for r in results if r['state'] == 'pass'], root)
        if not cover:
            raise ReportError('no cover point in the merged data')
        unreachable = read_unreachable(TEST_PLAN)
        check_unreachable(unreachable, cover)
        total = write_report(os.path.join(build, 'coverage.txt'), files, results + inventory,
                             excluded, cover, unreachable)
        write_missed(os.path.join(build, 'missed.txt'), files)
    except (ReportError, OSError) as exc:
        print(f'coverage report not produced: {exc}')
        return 2

    skipped = [r for r in results if r['state'] != 'pass' and r['known']]
    print(f'{len(data) - len(inventory)} tests merged, {len(failed)} failed, '
          f'{len(skipped)} known issues not merged, report {build}/coverage.txt')
    line = percent(total[0], total[1])
    branch = percent(total[2], total[3])
    verdict = 'met' if line >= TARGET and branch >= TARGET else 'missed'
    missed = [name for name in missed_bins(cover) if name not in unreachable]
    print(f'COVER POINTS hit {len(cover) - len(missed) - len(unreachable)} of {len(cover)}, '
          f'{len(unreachable)} unreachable'
          + (f", missed: {' '.join(missed)}" if missed else ''))
    print(f'COVERAGE line {line:.1f} branch {branch:.1f} target {TARGET:.0f} {verdict}')
    return 1 if failed or missed or verdict != 'met' else 0


if __name__ == '__main__':
    sys.exit(main())
