#!/usr/bin/env python3
# =============================================================================
# run.py : applies each fault to a copy and runs its test
# =============================================================================
"""A fault is killed when its test fails on the faulty copy. A row whose
line no longer holds its old text is reported and counts as not run, which
fails the run. Waived survivors are listed in waivers.tsv with a reason."""
import glob
import os
import shutil
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))


def test_sources(test):
    """File list and testbench of the first list line whose name matches."""
    for path in sorted(glob.glob(os.path.join(ROOT, 'dv/tests/*.list'))):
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


def main():
    build = os.path.abspath(os.environ.get('BUILD_DIR', 'build/mutants'))
    with open(os.path.join(HERE, 'mutants.tsv')) as handle:
        rows = [l.rstrip('\n').split('\t') for l in handle if l.strip()][1:]
    waived = {}
    waiver_path = os.path.join(HERE, 'waivers.tsv')
    if os.path.exists(waiver_path):
        with open(waiver_path) as handle:
            for line in handle:
                if line.strip() and not line.startswith('id'):
                    key, reason = line.rstrip('\n').split('\t', 1)
                    waived[key] = reason
    only = set(sys.argv[1:])
    if only:
        rows = [r for r in rows if r[0] in only]
    killed = survived = broken = 0
    for ident, kind, path, number, old, new, test in rows:
        work = os.path.join(build, ident)
        shutil.rmtree(work, ignore_errors=True)
        os.makedirs(work)
        for item in ('rtl', 'dv', 'tools', 'Makefile'):
            src = os.path.join(ROOT, item)
            dst = os.path.join(work, item)
            (shutil.copytree if os.path.isdir(src) else shutil.copy)(src, dst)
        target = os.path.join(work, path)
        with open(target) as handle:
            lines = handle.readlines()
        # a line that moved is found by its text, nearest to where it was
        index = int(number) - 1
        places = [i for i, line in enumerate(lines) if line.strip() == old]
        if not places:
            print(f'NOT RUN  {ident} {path}:{number} line gone')
            broken += 1
            continue
        index = min(places, key=lambda i: abs(i - index))
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + new + '\n'
        with open(target, 'w') as handle:
            handle.writelines(lines)
        if not builds(work, test):
            print(f'NOT BUILT {ident} {path}:{number}')
            broken += 1
            continue
        proc = subprocess.run(['make', '-s', 'test', f'TESTS={test}', 'BUILD=build'],
                              cwd=work, capture_output=True, text=True)
        timed_out = 'wall-clock limit' in ''.join(
            open(log).read() for log in glob.glob(os.path.join(work, 'build/tests/*.log')))
        if timed_out:
            print(f'NOT RUN  {ident} {path}:{number} wall-clock limit')
            broken += 1
        elif proc.returncode != 0:
            killed += 1
            print(f'KILLED   {ident} {kind:7s} {path}:{number} by {test}')
        elif ident in waived:
            print(f'WAIVED   {ident} {kind:7s} {path}:{number} {waived[ident]}')
        else:
            survived += 1
            print(f'SURVIVED {ident} {kind:7s} {path}:{number} {old!r} -> {new!r}')
    print(f'mutants: {killed} killed, {survived} survived, {len(waived)} waived, {broken} not run')
    return 1 if survived or broken else 0


if __name__ == '__main__':
    sys.exit(main())
