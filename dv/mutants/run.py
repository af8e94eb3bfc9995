#!/usr/bin/env python3
# =============================================================================
# run.py : applies each fault to a copy and runs its test
# =============================================================================
"""A fault is killed when its test fails on the faulty copy. A survivor
listed in equivalent.tsv is proved equivalent by prove.py, and one listed in
waivers.tsv with a harness in equiv/ is proved unobservable under its
interface rules by equiv.py. At most two survivors may be waived. A row
whose line cannot be found (see table.py), a copy that does not build, a
wall-clock time-out or a proof that does not pass fails the run."""
import glob
import os
import subprocess
import sys

import table

MAX_WAIVED = 2


def test_sources(test):
    """File list and testbench of the first list line whose name matches."""
    for path in sorted(glob.glob(os.path.join(table.ROOT, 'dv/tests/*.list'))):
        with open(path) as handle:
            for raw in handle:
                words = raw.split('#', 1)[0].split()
                if words and any(words[0].startswith(t) for t in test.split()):
                    defines = ['-D' + w[len('+define+'):] for w in words[5:]
                               if w.startswith('+define+')]
                    return words[3], words[4], words[1], defines
    return None


def builds(work, test):
    """A faulty copy that does not elaborate is no kill."""
    sources = test_sources(test)
    if sources is None:
        return False
    filelist, bench, top, defines = sources
    proc = subprocess.run(['slang', '-q', '--timescale', '1ns/1ps', '--top', top,
                           '-f', filelist, bench] + defines,
                          cwd=work, capture_output=True, text=True)
    return proc.returncode == 0


def proof(script, ident):
    """Runs one proof script on one row, its last line as the detail."""
    proc = subprocess.run([sys.executable, os.path.join(table.HERE, script), ident],
                          capture_output=True, text=True)
    lines = (proc.stdout + proc.stderr).strip().splitlines()
    detail = lines[0].split(ident, 1)[-1].strip() if lines else f'{script} printed nothing'
    return proc.returncode == 0, detail


def main():
    build = os.path.abspath(os.environ.get('BUILD_DIR', 'build/mutants'))
    rows = table.rows()
    equivalent = table.notes('equivalent.tsv')
    waived = table.notes('waivers.tsv')
    only = set(sys.argv[1:])
    if only:
        rows = [r for r in rows if r['ident'] in only]

    counts = dict(killed=0, proved=0, waived=0, survived=0, failed=0)
    for row in rows:
        ident, kind, path, test = row['ident'], row['kind'], row['path'], row['test']
        where = f"{path}:{row['number']}"
        work = os.path.join(build, ident)
        try:
            number = table.faulty_copy(row, work)
        except table.LineError as error:
            print(f'NOT RUN  {ident} {where} {error}')
            counts['failed'] += 1
            continue
        if str(number) != row['number']:
            where += f' (now line {number})'
        if not builds(work, test):
            print(f'NOT BUILT {ident} {where}')
            counts['failed'] += 1
            continue

        proc = subprocess.run(['make', '-s', 'test', f'TESTS={test}', 'BUILD=build'],
                              cwd=work, capture_output=True, text=True)
        logs = glob.glob(os.path.join(work, 'build/tests/*.log'))
        timed_out = any('wall-clock limit' in open(log).read() for log in logs)
        if timed_out:
            print(f'NOT RUN  {ident} {where} wall-clock limit')
            counts['failed'] += 1
        elif proc.returncode != 0 and ident in equivalent:
            print(f'KILLED   {ident} {kind:7s} {where} by {test}, but listed as equivalent')
            counts['failed'] += 1
        elif proc.returncode != 0:
            print(f'KILLED   {ident} {kind:7s} {where} by {test}')
            counts['killed'] += 1
        elif ident in equivalent:
            passed, detail = proof('prove.py', ident)
            if passed:
                print(f'PROVED   {ident} {kind:7s} {where} equivalent: {detail}')
                counts['proved'] += 1
            else:
                print(f'SURVIVED {ident} {kind:7s} {where} equivalence not proved: {detail}')
                counts['failed'] += 1
        elif ident in waived:
            detail = 'no harness'
            passed = True
            if os.path.exists(os.path.join(table.HERE, 'equiv', f'{ident}.sv')):
                passed, detail = proof('equiv.py', ident)
                detail = 'harness proof passed' if passed else detail
            if passed:
                print(f'WAIVED   {ident} {kind:7s} {where} ({detail}) {waived[ident]}')
                counts['waived'] += 1
            else:
                print(f'SURVIVED {ident} {kind:7s} {where} waiver proof failed: {detail}')
                counts['failed'] += 1
        else:
            print(f"SURVIVED {ident} {kind:7s} {where} {row['old']!r} -> {row['new']!r}")
            counts['survived'] += 1

    too_many = counts['waived'] > MAX_WAIVED
    if too_many:
        print(f"{counts['waived']} faults waived, more than the limit of {MAX_WAIVED}")
    print(f"mutants: {len(rows)} faults, {counts['killed']} killed, "
          f"{counts['proved']} proved equivalent, {counts['waived']} waived, "
          f"{counts['survived']} survived, {counts['failed']} not run or not proved")
    return 1 if counts['survived'] or counts['failed'] or too_many else 0


if __name__ == '__main__':
    sys.exit(main())
