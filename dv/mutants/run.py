#!/usr/bin/env python3
# =============================================================================
# run.py : applies each fault to a copy and runs its tests
# =============================================================================
"""A fault is killed when a test of its prefix fails on the faulty copy: the
simulator ran the test to its end and it did not pass. A wall-clock time-out,
a run that the simulator refused to build and a run with no recorded end
are no kills. A survivor listed in equivalent.tsv is proved equivalent by
prove.py, and one listed in waivers.tsv with a harness in equiv/ is proved
unobservable under its interface rules by equiv.py. At most two survivors
may be waived. A row whose line cannot be found (see table.py), a copy that
does not build, a time-out with no kill or a proof that does not pass fails
the run.

The faults run side by side, one worker a core (JOBS), and each simulator
run is held to a core of its own as in run_tests.py. A fault's tests run
one at a time, shortest first by the times of the last make test, and the
first kill stops the fault. The tests of a fault listed in equivalent.tsv or
waivers.tsv must all pass, so they go first and side by side, and its proof
follows them. Tests marked known are left out, since their result counts
for nothing."""
import glob
import os
import signal
import subprocess
import sys

import table

sys.path.insert(0, os.path.dirname(table.HERE))
import run_tests  # noqa: E402

MAX_WAIVED = 2
LISTED, OTHER = 0, 1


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


def proof(script, ident, jobs):
    """Runs one proof script on one row, its last line as the detail."""
    proc = subprocess.run([sys.executable, os.path.join(table.HERE, script), ident],
                          capture_output=True, text=True, env=dict(os.environ, JOBS=str(jobs)))
    lines = (proc.stdout + proc.stderr).strip().splitlines()
    detail = lines[0].split(ident, 1)[-1].strip() if lines else f'{script} printed nothing'
    return proc.returncode == 0, detail


def selected(prefixes, durations):
    """Tests of the prefixes in run order: shortest first where the last make
    test timed them, then the others, unit tests ahead of top-level ones."""
    tests = [test for path in sorted(glob.glob(os.path.join(table.ROOT, 'dv/tests/*.list')))
             for test in run_tests.parse(path, prefixes.split(), verilator=False)]
    tests = [test for test in tests if not test['known']]

    def order(pair):
        number, test = pair
        secs = durations.get((test['name'], test['seed']))
        if secs is None:
            return (1, -run_tests.long_first(test), number)
        return (0, secs, number)
    return [test for _, test in sorted(enumerate(tests), key=order)]


# -----------------------------------------------------------------------------
# Faults
# -----------------------------------------------------------------------------
class Fault:
    def __init__(self, row, index, tier, tests, build):
        self.row = row
        self.ident = row['ident']
        self.index = index
        self.tier = tier
        self.tests = tests
        self.work = os.path.join(build, self.ident)
        self.logs = os.path.join(self.work, 'build', 'tests')
        self.where = f"{row['path']}:{row['number']}"
        self.sent = 0
        self.results = []
        self.outcome = None

    def rank(self, position):
        return (self.tier, self.index, position)


def prepare(fault):
    """Faulty copy and its elaboration. Returns the line used, or the reason
    the fault is not run."""
    try:
        number = table.faulty_copy(fault.row, fault.work)
    except table.LineError as error:
        return None, f'NOT RUN  {fault.ident} {fault.where} {error}'
    if str(number) != fault.row['number']:
        fault.where += f' (now line {number})'
    os.makedirs(fault.logs, exist_ok=True)
    if not builds(fault.work, fault.row['test']):
        return None, f'NOT BUILT {fault.ident} {fault.where}'
    return number, None


def run_one(fault, test, template, timeout, cores):
    # runs still queued for a settled fault are dropped
    if fault.outcome is not None:
        return None
    return run_tests.run_template(test, template, fault.logs, timeout, cwd=fault.work,
                                  cores=cores)


def main():
    for number in (signal.SIGINT, signal.SIGTERM):
        signal.signal(number, run_tests.stop_running)
    build = os.path.abspath(os.environ.get('BUILD_DIR', 'build/mutants'))
    template = os.environ.get('SIM_CMD', '')
    if '{status}' not in template or not os.environ.get('SIM_ENDED') \
            or not os.environ.get('SIM_NOT_BUILT'):
        print('SIM_CMD with a {status} file, SIM_ENDED and SIM_NOT_BUILT must be set')
        return 2
    jobs = int(os.environ.get('JOBS', run_tests.usable_cores()))
    timeout = int(os.environ.get('TEST_TIMEOUT', '900'))
    durations = run_tests.read_durations(
        os.environ.get('TEST_TIMES', os.path.join(os.path.dirname(build), 'tests')))
    rows = table.rows()
    equivalent = table.notes('equivalent.tsv')
    waived = table.notes('waivers.tsv')
    only = set(sys.argv[1:])
    if only:
        rows = [r for r in rows if r['ident'] in only]

    counts = dict(killed=0, proved=0, waived=0, survived=0, failed=0)
    pool = run_tests.Pool(jobs)
    cores = run_tests.Cores(jobs)
    for index, row in enumerate(rows):
        tier = LISTED if row['ident'] in equivalent or row['ident'] in waived else OTHER
        fault = Fault(row, index, tier, selected(row['test'], durations), build)
        pool.submit(fault.rank(-1), ('prepare', fault, None), prepare, fault)
    outstanding = len(rows)

    def settle(fault, outcome, line):
        fault.outcome = outcome
        counts[outcome] += 1
        print(line, flush=True)

    def send(fault, count):
        for _ in range(count):
            if fault.sent < len(fault.tests):
                test = fault.tests[fault.sent]
                pool.submit(fault.rank(fault.sent), ('run', fault, test), run_one, fault, test,
                            template, timeout, cores)
                fault.sent += 1

    def finish(fault):
        """Outcome of a fault that no test killed, once every test has run."""
        ident, kind = fault.ident, fault.row['kind']
        stalled = [r for r in fault.results if r['end'] != 'passed']
        if stalled:
            first = stalled[0]
            settle(fault, 'failed', f"NOT RUN  {ident} {fault.where} {first['end']}: "
                                    f"{first['test']['name']} seed {first['test']['seed']}")
            return False
        if ident in equivalent or (ident in waived and os.path.exists(
                os.path.join(table.HERE, 'equiv', f'{ident}.sv'))):
            script = 'prove.py' if ident in equivalent else 'equiv.py'
            pool.submit(fault.rank(len(fault.tests)), ('proof', fault, None), proof, script,
                        ident, jobs)
            return True
        if ident in waived:
            settle(fault, 'waived', f'WAIVED   {ident} {kind:7s} {fault.where} (no harness) '
                                    f'{waived[ident]}')
        else:
            settle(fault, 'survived', f"SURVIVED {ident} {kind:7s} {fault.where} "
                                      f"{fault.row['old']!r} -> {fault.row['new']!r}")
        return False

    while outstanding:
        (step, fault, item), value, error = pool.done.get()
        outstanding -= 1
        ident, kind, test = fault.ident, fault.row['kind'], fault.row['test']

        if step == 'prepare':
            number, reason = value if error is None else \
                (None, f"NOT RUN  {ident} {error.strip().splitlines()[-1]}")
            if reason:
                settle(fault, 'failed', reason)
            elif not fault.tests:
                settle(fault, 'failed', f'NOT RUN  {ident} {fault.where} no test named {test}')
            else:
                before = fault.sent
                send(fault, len(fault.tests) if fault.tier == LISTED else 1)
                outstanding += fault.sent - before
            continue

        if step == 'proof':
            passed, detail = value if error is None else (False, error.strip().splitlines()[-1])
            if ident in equivalent and passed:
                settle(fault, 'proved', f'PROVED   {ident} {kind:7s} {fault.where} '
                                        f'equivalent: {detail}')
            elif ident in equivalent:
                settle(fault, 'failed', f'SURVIVED {ident} {kind:7s} {fault.where} '
                                        f'equivalence not proved: {detail}')
            elif passed:
                settle(fault, 'waived', f'WAIVED   {ident} {kind:7s} {fault.where} '
                                        f'(harness proof passed) {waived[ident]}')
            else:
                settle(fault, 'failed', f'SURVIVED {ident} {kind:7s} {fault.where} '
                                        f'waiver proof failed: {detail}')
            continue

        if (value is None and error is None) or fault.outcome is not None:
            continue
        result = value if error is None else run_tests.run_error(item, error)
        result.setdefault('end', 'unknown')
        fault.results.append(result)
        run = f"{result['test']['name']} seed {result['test']['seed']}, " \
              f"run {len(fault.results)} of {len(fault.tests)}"
        if result['end'] == 'failed' and ident in equivalent:
            settle(fault, 'failed', f'KILLED   {ident} {kind:7s} {fault.where} by {test} '
                                    f'({run}), but listed as equivalent')
        elif result['end'] == 'failed':
            settle(fault, 'killed', f'KILLED   {ident} {kind:7s} {fault.where} by {test} ({run})')
        elif result['end'] == 'not built':
            settle(fault, 'failed', f'NOT BUILT {ident} {fault.where} in the simulator ({run})')
        elif len(fault.results) == len(fault.tests):
            outstanding += 1 if finish(fault) else 0
        elif fault.tier == OTHER:
            send(fault, 1)
            outstanding += 1

    too_many = counts['waived'] > MAX_WAIVED
    if too_many:
        print(f"{counts['waived']} faults waived, more than the limit of {MAX_WAIVED}")
    print(f"mutants: {len(rows)} faults, {counts['killed']} killed, "
          f"{counts['proved']} proved equivalent, {counts['waived']} waived, "
          f"{counts['survived']} survived, {counts['failed']} not run or not proved")
    return 1 if counts['survived'] or counts['failed'] or too_many else 0


if __name__ == '__main__':
    sys.exit(main())
