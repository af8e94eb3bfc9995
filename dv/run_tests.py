#!/usr/bin/env python3
# =============================================================================
# run_tests.py : runs the test list and prints one closing line
# =============================================================================
"""Each line of the list is: name top dut filelist testbench seeds...
[+define+NAME...] [+plusarg...] [known].

The defines are build options. The testbench, top, file list and defines
form the build key, and every test of one key runs on one model. The other
plusargs are given to each run and select the test and its settings.

A test passes when the simulator exits 0 and the log holds the line
TEST PASSED. A test marked known is a listed known issue: it runs, its
result is printed, and it does not fail the run. A test marked
known-verilator is a known issue in Verilator runs only.

With SIM=verilator every build key is built once by Verilator, the builds
side by side, and each test and seed runs on its model as soon as the build
is done, from a random initial state drawn from the seed. A build that fails
fails every test of its key. The simulator compiles and runs each test in
one call, since it shares no compile between runs of different seeds.

Runs start one a core (JOBS sets another count), and each simulator run
is held to a core of its own (see Cores). They go longest first by
the times that the last runs kept in durations.tsv of the build folder (of
its verilator folder for Verilator runs), behind runs not yet timed, which
go by long_first.
"""
import glob
import itertools
import os
import queue
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
import traceback


def usable_cores():
    """Cores this process may run on, which taskset can cut below the
    machine's count."""
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


VERILATOR = os.environ.get('VERILATOR', 'verilator')

VERILATOR_FLAGS = [
    '--binary', '--timing', '--assert',
    '--x-assign', 'unique', '--x-initial', 'unique', '--timescale', '1ns/1ps',
    '-Wno-fatal', '-Wno-lint', '-Wno-style', '-Wno-MULTIDRIVEN',
]
COVERAGE_FLAGS = ['--coverage-line', '--coverage-user']
LARGE_SOURCE = os.path.join(os.path.dirname(os.path.abspath(__file__)), 'cxx_large.sh')
# read before the sources, so that it leaves their lines and branches out
COVERAGE_SCOPE = os.path.join(os.path.dirname(os.path.abspath(__file__)), 'coverage', 'scope.vlt')

# The top-level testbench is one coroutine of some 26 MB of C++, which must
# be a compile of its own so that only it falls to -O0 in cxx_large.sh. Eight
# groups of about 10 MB leave it alone.
BLOCK_GROUPS = 8

# Unit models are built at -O0, the cheapest build, because their runs are
# short. The shot sequencer's are not: at -O0 its period-edge tests took
# about 300 s of CPU in coverage, three quarters of all unit runs, and 40 s
# at -O1, which cost 4 s more to build.
UNIT_OPTIMIZED = ('dv/unit/shot_seq/tb_shot_seq.sv',)


def whole_block(test):
    return test['dut'] == 'mlh_top'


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


def call(cmd, log, timeout, header=None, cwd=None):
    """Runs cmd, writes its output to log and returns the exit code and output.
    A wall-clock time-out returns -1."""
    # a session of its own, so a time-out also ends the compilers a build
    # started, and stop_running ends it when the run itself is stopped
    with subprocess.Popen(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                          errors='replace', start_new_session=True, cwd=cwd) as proc:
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
def verilator_build(test, folder, timeout, coverage=False, optimize='-O0', jobs=1, groups=0,
                    runtime=''):
    """Builds the test's model into folder/obj, with up to jobs compiles side
    by side, the run-time library's objects shared through runtime. Returns
    the binary or None, and the build output."""
    os.makedirs(folder, exist_ok=True)
    flags = VERILATOR_FLAGS + (COVERAGE_FLAGS if coverage else [])
    settings = f'OPT_FAST={optimize} OPT_SLOW=-O0 OPT_GLOBAL={optimize} OBJCACHE={LARGE_SOURCE}'
    if runtime:
        settings += f' RUNTIME_CACHE={runtime}'
    # one compile of all sources, without the precompiled header
    if not groups:
        settings += ' VM_PARALLEL_BUILDS=0'
    flags += ['-MAKEFLAGS', settings, '--build-jobs', str(jobs)]
    if groups:
        flags += ['--output-groups', str(groups)]
    cmd = [VERILATOR] + flags + ['-Mdir', os.path.join(folder, 'obj'), '--top-module', test['top']]
    cmd += ([COVERAGE_SCOPE] if coverage else []) + ['-f', test['filelist']]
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
# Shared builds
# -----------------------------------------------------------------------------
def build_key(test):
    # defines in any order name one build
    return (test['tb'], test['top'], test['filelist'], ' '.join(sorted(test['defines'].split())))


def build_names(keys):
    """A folder name for each build key, from the testbench and defines."""
    names = {}
    taken = set()
    for key in keys:
        bench, top, _, defines = key
        stem = os.path.splitext(os.path.basename(bench))[0] if bench else top
        words = [word.split('+')[-1] for word in defines.split()]
        name = re.sub(r'[^A-Za-z0-9_]+', '_', '_'.join([stem] + words)).lower()
        unique = name
        for number in itertools.count(2):
            if unique not in taken:
                break
            unique = f'{name}_{number}'
        taken.add(unique)
        names[key] = unique
    return names


class Pool:
    """Worker threads that take the job of lowest rank first, so runs of a
    finished build go ahead of builds still waiting."""

    def __init__(self, workers):
        self.jobs = queue.PriorityQueue()
        self.done = queue.Queue()
        self.order = itertools.count()
        for _ in range(workers):
            threading.Thread(target=self.work, daemon=True).start()

    def submit(self, rank, tag, function, *args):
        self.jobs.put((rank, next(self.order), tag, function, args))

    def work(self):
        while True:
            _, _, tag, function, args = self.jobs.get()
            try:
                self.done.put((tag, function(*args), None))
            except Exception:  # noqa: BLE001, reported with the job
                self.done.put((tag, None, traceback.format_exc()))


def run_shared(tests, workers, build, run, report, rank=None, finish=None):
    """Builds each build key of tests once and runs every test on its model.

    build(key, name, group) returns (model, output), the model None where the
    build failed; run(test, model, output) returns a result for report(). The
    builds start in the order of tests, runs go by rank(test), lowest first.
    finish(key, model) follows the last run of a key."""
    groups = {}
    for test in tests:
        groups.setdefault(build_key(test), []).append(test)
    names = build_names(groups)
    pool = Pool(workers)
    left = {key: len(group) for key, group in groups.items()}
    built = {}

    # The runs of a model are queued by the worker that built it, before it
    # takes its next job, so they go ahead of the builds still waiting.
    def build_and_queue(key):
        try:
            built[key] = build(key, names[key], groups[key])
        except Exception:  # noqa: BLE001, reported with every run of the key
            built[key] = (None, traceback.format_exc())
        if built[key][0] is None:
            named = sorted({test['name'] for test in groups[key]})
            print(f"BUILD FAILED {names[key]}, failing {' '.join(named)}", flush=True)
        for test in groups[key]:
            pool.submit((0, rank(test) if rank else 0), ('run', test), run, test, *built[key])

    for number, key in enumerate(groups):
        pool.submit((1, number), ('build', key), build_and_queue, key)
    outstanding = len(groups) + len(tests)
    while outstanding:
        (kind, item), value, error = pool.done.get()
        outstanding -= 1
        if kind == 'build':
            continue
        if error is not None:
            value = run_error(item, error)
        report(value)
        key = build_key(item)
        left[key] -= 1
        if left[key] == 0 and finish:
            finish(key, built[key][0])
    return names


def run_error(test, error):
    return dict(test=test, ok=False, secs=0.0, log='', error=error.strip().splitlines()[-1])


# -----------------------------------------------------------------------------
# Runners
# -----------------------------------------------------------------------------
def log_path(build, test):
    return os.path.join(build, f"{test['name']}_s{test['seed']}.log")


class Cores:
    """Cores lent one a run, where two or more runs go side by side and
    they are no more than the cores.

    A simulation that may use several cores starts a helper thread for each
    of them, and the helpers take more CPU time than they save once every
    core runs a simulation of its own. Each run is therefore held to the
    core it is lent."""

    def __init__(self, jobs):
        cores = sorted(os.sched_getaffinity(0)) if hasattr(os, 'sched_getaffinity') else []
        self.free = queue.Queue()
        self.used = bool(shutil.which('taskset')) and 1 < jobs <= len(cores)
        if self.used:
            for core in cores[:jobs]:
                self.free.put(core)

    def lend(self):
        return self.free.get() if self.used else None

    def give_back(self, core):
        if core is not None:
            self.free.put(core)


def run_template(test, template, build, timeout, cwd=None, cores=None):
    """One simulator call from the template, run in cwd, on a core lent by
    cores if given. The result also tells how the run ended (see run_end)."""
    log = log_path(build, test)
    status = os.path.abspath(os.path.splitext(log)[0] + '.status')
    if os.path.exists(status):
        os.remove(status)
    cmd = template.format(status=shlex.quote(status), **test)
    core = cores.lend() if cores else None
    words = shlex.split(cmd)
    if core is not None:
        words = ['taskset', '-c', str(core)] + words
    start = time.time()
    try:
        code, out = call(words, log, timeout, header=cmd, cwd=cwd)
    finally:
        if cores:
            cores.give_back(core)
    ok = code == 0 and 'TEST PASSED' in out
    return dict(test=test, ok=ok, secs=time.time() - start, log=log,
                end=run_end(ok, code, status))


def run_end(ok, code, status):
    """passed; failed, where the simulator ran the test to its end and it did
    not pass; not built, where the simulator refused the design; timed out;
    or unknown, where the status file holds neither word (a crash or a stop).
    SIM_ENDED and SIM_NOT_BUILT give the first word of each."""
    if ok:
        return 'passed'
    if code == -1:
        return 'timed out'
    word = ''
    if os.path.exists(status):
        with open(status, errors='replace') as handle:
            word = (handle.read().split() or [''])[0]
    if word and word == os.environ.get('SIM_NOT_BUILT'):
        return 'not built'
    if word and word == os.environ.get('SIM_ENDED'):
        return 'failed'
    return 'unknown'


def verilator_model(models, timeout, optimize, coverage=False, workers=1):
    """Builder of one model a build key, each in its own folder under models.

    Models of the whole block are built at optimize, each with half the
    workers, because their runs take nearly all of the time. A unit model
    is built in one compile, at -O0 unless its testbench is listed in
    UNIT_OPTIMIZED."""
    runtime = os.path.abspath(os.path.join(models, 'runtime'))
    shutil.rmtree(runtime, ignore_errors=True)

    def make(key, name, group):
        folder = os.path.join(models, name)
        if whole_block(group[0]):
            settings = dict(optimize=optimize, jobs=max(1, workers // 2), groups=BLOCK_GROUPS)
        else:
            settings = dict(optimize=optimize if group[0]['tb'] in UNIT_OPTIMIZED else '-O0')
        binary, out = verilator_build(group[0], folder, timeout, coverage=coverage,
                                      runtime=runtime, **settings)
        if binary is None:
            out = f'build {name} failed\n{out}'
        return binary, out
    return make


def verilator_run(build, timeout):
    def run(test, binary, out):
        log = log_path(build, test)
        start = time.time()
        if binary is None:
            with open(log, 'w') as handle:
                handle.write(out)
            return dict(test=test, ok=False, secs=0.0, log=log)
        code, out = call([binary] + verilator_args(test), log, timeout)
        ok = code == 0 and 'TEST PASSED' in out and '%Error' not in out
        return dict(test=test, ok=ok, secs=time.time() - start, log=log)
    return run


def long_first(test):
    """Rank of a run, the long top-level measurements first."""
    words = test['plusargs'].split()
    if '+test=meas' in words or '+test=dr13' in words:
        return 0
    return 1 if test['top'] == 'tb_top' else 2


# -----------------------------------------------------------------------------
# Run times of earlier runs
# -----------------------------------------------------------------------------
DURATIONS = 'durations.tsv'


def read_durations(folder):
    """Seconds of each passing test and seed, by (name, seed), as the last
    runs in folder took them."""
    found = {}
    path = os.path.join(folder, DURATIONS)
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.rstrip('\n').split('\t')
                if len(words) == 3:
                    found[(words[0], words[1])] = float(words[2])
    return found


def write_durations(folder, results):
    found = read_durations(folder)
    for result in results:
        if result['ok']:
            found[(result['test']['name'], result['test']['seed'])] = result['secs']
    with open(os.path.join(folder, DURATIONS), 'w') as handle:
        for (name, seed), secs in sorted(found.items()):
            handle.write(f'{name}\t{seed}\t{secs:.1f}\n')


def longest_first(test, durations):
    """Rank of a run, lowest first. Runs that were timed before go longest
    first, behind those not yet timed, which go by long_first."""
    secs = durations.get((test['name'], test['seed']))
    if secs is None:
        return (0, long_first(test), 0.0)
    return (1, 0, -secs)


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
    for result in results:
        test, ok, log = result['test'], result['ok'], result['log']
        tag = f"{test['name']} seed {test['seed']}"
        if not log or not os.path.exists(log):
            rows.append((tag, 'test', 'failed', '', '', 'no log'))
            continue
        with open(log, errors='replace') as handle:
            for line in handle:
                match = MEASURE.match(line)
                if match:
                    figure = match.groups()
                    # one row's share is judged only in the pooled line below
                    if '_accuracy_row' in figure[0]:
                        figure = (*figure[:4], 'pooled')
                    rows.append((tag, *figure))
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
    jobs = int(os.environ.get('JOBS', usable_cores()))
    timeout = int(os.environ.get('TEST_TIMEOUT', '900'))
    only = sys.argv[1:]
    os.makedirs(build, exist_ok=True)
    tests = [t for path in lists for t in parse(path, only)]
    if not tests:
        print('no test selected')
        return 2
    for number, test in enumerate(tests):
        test['index'] = number
    counts = dict(passed=0, failed=0, known_fail=0, known_pass=0)
    results = []

    def report(result):
        test, ok = result['test'], result['ok']
        results.append(result)
        tag = f"{test['name']} seed {test['seed']}"
        if test['known']:
            state = 'PASS (known issue)' if ok else 'FAIL (known issue)'
            counts['known_pass' if ok else 'known_fail'] += 1
        else:
            state = 'PASS' if ok else 'FAIL'
            counts['passed' if ok else 'failed'] += 1
        detail = result['log'] or result.get('error', '')
        print(f"{state:20s} {tag:40s} {result['secs']:7.1f} s  {detail}", flush=True)

    if simulator == 'verilator':
        optimize = os.environ.get('VERILATOR_OPT', '-O1')
        models = os.path.join(build, 'verilator')
        os.makedirs(models, exist_ok=True)
        durations = read_durations(models)
        tests.sort(key=lambda test: not whole_block(test))
        # a shared model holds every test body of its testbench, so its
        # build has a limit of its own
        build_timeout = int(os.environ.get('BUILD_TIMEOUT', '1800'))
        run_shared(tests, jobs,
                   verilator_model(models, build_timeout, optimize, workers=jobs),
                   verilator_run(build, timeout), report,
                   rank=lambda test: longest_first(test, durations))
        write_durations(models, results)
    else:
        durations = read_durations(build)
        pool = Pool(jobs)
        cores = Cores(jobs)
        for number, test in enumerate(tests):
            pool.submit((longest_first(test, durations), number), test, run_template, test,
                        template, build, timeout, None, cores)
        for _ in tests:
            test, value, error = pool.done.get()
            report(value if error is None else run_error(test, error))
        write_durations(build, results)
    summary = os.environ.get('SUMMARY')
    if summary:
        summarize(sorted(results, key=lambda result: result['test']['index']), summary)
    print(f"known issues: {counts['known_fail']} failing, {counts['known_pass']} passing")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts['failed'] else 0


if __name__ == '__main__':
    sys.exit(main())
