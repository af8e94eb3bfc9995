#!/usr/bin/env python3
# =============================================================================
# run_tests.py : runs the test list and prints one closing line
# =============================================================================
"""Each line of the list is: name top dut filelist testbench seeds... [known].

A test passes when the simulator exits 0 and the log holds the line
TEST PASSED. A test marked known is a listed known issue: it runs, its
result is printed, and it does not fail the run. A test marked
known-verilator is a known issue in Verilator runs only.

With SIM=verilator every test name is built once by Verilator and run once
per seed, from a random initial state drawn from the seed.
"""
import glob
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor

VERILATOR = os.environ.get('VERILATOR', 'verilator')

# C++ at -O0 builds about four times faster than the default, and most
# tests spend far less time running than building
VERILATOR_FLAGS = [
    '--binary', '--timing', '--assert',
    '--x-assign', 'unique', '--x-initial', 'unique', '--timescale', '1ns/1ps',
    '-Wno-fatal', '-Wno-lint', '-Wno-style', '-Wno-MULTIDRIVEN',
]
COVERAGE_FLAGS = ['--coverage-line', '--coverage-user']


def parse(path, only, verilator=None):
    if verilator is None:
        verilator = os.environ.get('SIM') == 'verilator'
    tests = []
    with open(path) as handle:
        for raw in handle:
            line = raw.split('#', 1)[0].strip()
            if not line:
                continue
            words = line.split()
            mark = words[-1] if words[-1] in ('known', 'known-verilator') else ''
            known = mark == 'known' or (mark == 'known-verilator' and verilator)
            if mark:
                words = words[:-1]
            name, top, dut, filelist, bench = words[:5]
            defines = [w for w in words[5:] if w.startswith('+define+')]
            plusargs = [w for w in words[5:] if w.startswith('+') and not w.startswith('+define+')]
            seeds = [w for w in words[5:] if not w.startswith('+')]
            if only and not any(name.startswith(o) for o in only):
                continue
            for seed in seeds:
                tests.append(dict(name=name, top=top, dut=dut, filelist=filelist,
                                  tb=bench, seed=seed, known=known,
                                  defines=' '.join(defines), plusargs=' '.join(plusargs)))
    return tests


RUNNING = set()


def stop_running(signum, frame):
    for group in list(RUNNING):
        try:
            os.killpg(group, signal.SIGKILL)
        except ProcessLookupError:
            pass
    os._exit(128 + signum)


def call(cmd, log, timeout, header=None):
    """Runs cmd, writes its output to log and returns the exit code and output.
    A wall-clock time-out returns -1."""
    # a session of its own, so a time-out also ends the compilers a build
    # started, and stop_running ends it when the run itself is stopped
    with subprocess.Popen(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                          errors='replace', start_new_session=True) as proc:
        RUNNING.add(proc.pid)
        try:
            out, _ = proc.communicate(timeout=timeout)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            out, _ = proc.communicate()
            out = (out or '') + f'\nwall-clock limit of {timeout} s reached\n'
            code = -1
        finally:
            RUNNING.discard(proc.pid)
    with open(log, 'w') as handle:
        handle.write((header or shlex.join(cmd)) + '\n' + out)
    return code, out


# -----------------------------------------------------------------------------
# Verilator
# -----------------------------------------------------------------------------
def verilator_build(test, folder, timeout, coverage=False, optimize='-O0'):
    """Builds the test's model into folder/obj. Returns the binary or None,
    and the build output."""
    os.makedirs(folder, exist_ok=True)
    flags = VERILATOR_FLAGS + (COVERAGE_FLAGS if coverage else [])
    flags += ['-MAKEFLAGS', f'OPT_FAST={optimize} OPT_SLOW=-O0 OPT_GLOBAL={optimize}']
    cmd = [VERILATOR] + flags + ['-j', '1', '-Mdir', os.path.join(folder, 'obj'),
                                 '--top-module', test['top'], '-f', test['filelist']]
    cmd += test['defines'].split() + ([test['tb']] if test['tb'] else [])
    code, out = call(cmd, os.path.join(folder, 'build.log'), timeout)
    binary = os.path.join(folder, 'obj', 'V' + test['top'])
    if code != 0 or not os.path.exists(binary):
        return None, out
    return binary, out


def verilator_args(test, data=None):
    args = [f"+verilator+seed+{test['seed']}", '+verilator+rand+reset+2']
    args += test.get('plusargs', '').split()
    if data:
        args.append(f'+verilator+coverage+file+{data}')
    return args


def first_error(text):
    for line in text.splitlines():
        if '%Error' in line or 'TEST FAILED' in line or 'limit of' in line:
            return line.strip()
    lines = [line.strip() for line in text.splitlines() if line.strip()]
    return lines[-1] if lines else 'no output'


# -----------------------------------------------------------------------------
# Runners
# -----------------------------------------------------------------------------
def run_template(test, template, build, timeout):
    log = os.path.join(build, f"{test['name']}_s{test['seed']}.log")
    cmd = template.format(**test)
    start = time.time()
    code, out = call(shlex.split(cmd), log, timeout, header=cmd)
    ok = code == 0 and 'TEST PASSED' in out
    return test, ok, time.time() - start, log


class VerilatorRunner:
    """Builds every test name once, the first seed to arrive builds it."""

    def __init__(self, build, timeout):
        self.build = build
        self.timeout = timeout
        self.optimize = os.environ.get('VERILATOR_OPT', '-O1')
        self.locks = {}
        self.binaries = {}
        self.guard = threading.Lock()

    def binary(self, test):
        with self.guard:
            lock = self.locks.setdefault(test['name'], threading.Lock())
        with lock:
            if test['name'] not in self.binaries:
                folder = os.path.join(self.build, 'verilator', test['name'])
                self.binaries[test['name']] = verilator_build(test, folder, self.timeout,
                                                              optimize=self.optimize)
            return self.binaries[test['name']]

    def __call__(self, test):
        log = os.path.join(self.build, f"{test['name']}_s{test['seed']}.log")
        start = time.time()
        binary, out = self.binary(test)
        if binary is None:
            with open(log, 'w') as handle:
                handle.write(f"build of {test['name']} failed\n{out}")
            return test, False, time.time() - start, log
        code, out = call([binary] + verilator_args(test), log, self.timeout)
        ok = code == 0 and 'TEST PASSED' in out and '%Error' not in out
        return test, ok, time.time() - start, log


# -----------------------------------------------------------------------------
# Measurement summary
# -----------------------------------------------------------------------------
MEASURE = re.compile(r'^MEASURE (\S+) (\S+) (\S+) target (\S+) (met|missed)')
COMPARED = re.compile(r'^(\S+)_accuracy_row\d+: (\d+) echoes, (\d+) within')


def summarize(results, path):
    """Writes every MEASURE line with the test and seed that printed it.
    Accuracy is printed a row at a time, so the rows and seeds of one test
    are also summed."""
    rows = []
    totals = {}
    for test, ok, secs, log in results:
        tag = f"{test['name']} seed {test['seed']}"
        with open(log, errors='replace') as handle:
            for line in handle:
                match = MEASURE.match(line)
                if match:
                    rows.append((tag, *match.groups()))
                match = COMPARED.match(line)
                if match:
                    entry = totals.setdefault(match.group(1), [0, 0, set()])
                    entry[0] += int(match.group(2))
                    entry[1] += int(match.group(3))
                    entry[2].add(test['seed'])
        if not ok:
            rows.append((tag, 'test', 'failed', '', '', 'no figure'))
    for name, (compared, within, seeds) in sorted(totals.items()):
        tag = f"{name} seeds {','.join(sorted(seeds))}"
        share = 100.0 * within / compared if compared else 0.0
        rows.append((tag, f'{name}_accuracy', f'{share:.2f}', '%', '99',
                     'met' if compared and share >= 99.0 else 'missed'))
        rows.append((tag, f'{name}_echoes_compared', str(compared), 'echoes', '1000',
                     'met' if compared >= 1000 else 'missed'))
    width = max([len(row[1]) for row in rows] + [8])
    first = max([len(row[0]) for row in rows] + [8])
    with open(path, 'w') as handle:
        for row in rows:
            handle.write(f'{row[0]:{first}s}  {row[1]:{width}s} {row[2]:>10s} {row[3]:7s} '
                         f'target {row[4]:>8s} {row[5]}\n')
    with open(path) as handle:
        print(handle.read(), end='')


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    for number in (signal.SIGINT, signal.SIGTERM):
        signal.signal(number, stop_running)
    simulator = os.environ.get('SIM', '') or 'default'
    template = os.environ.get('SIM_CMD')
    if simulator != 'verilator' and not template:
        print('SIM_CMD is not set')
        return 2
    listing = os.environ.get('TEST_LIST')
    lists = [listing] if listing else sorted(glob.glob('dv/tests/*.list'))
    build = os.environ.get('BUILD_DIR', 'build/tests')
    jobs = int(os.environ.get('JOBS', os.cpu_count() or 2))
    timeout = int(os.environ.get('TEST_TIMEOUT', '900'))
    only = sys.argv[1:]
    os.makedirs(build, exist_ok=True)
    tests = [t for path in lists for t in parse(path, only)]
    if not tests:
        print('no test selected')
        return 2
    if simulator == 'verilator':
        runner = VerilatorRunner(build, timeout)
    else:
        def runner(test):
            return run_template(test, template, build, timeout)

    passed = failed = known_fail = known_pass = 0
    results = []
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(runner, t) for t in tests]
        for future in futures:
            test, ok, secs, log = future.result()
            results.append((test, ok, secs, log))
            tag = f"{test['name']} seed {test['seed']}"
            if test['known']:
                state = 'PASS (known issue)' if ok else 'FAIL (known issue)'
                known_pass += ok
                known_fail += not ok
            else:
                state = 'PASS' if ok else 'FAIL'
                passed += ok
                failed += not ok
            print(f'{state:20s} {tag:40s} {secs:7.1f} s  {log}', flush=True)
    summary = os.environ.get('SUMMARY')
    if summary:
        summarize(results, summary)
    print(f'known issues: {known_fail} failing, {known_pass} passing')
    print(f'{passed} passed, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
