#!/usr/bin/env python3
# =============================================================================
# run_tests.py : runs the test list and prints one closing line
# =============================================================================
"""Each line of the list is: name top dut filelist testbench seeds... [known].

A test passes when the simulator exits 0 and the log holds the line
TEST PASSED. A test marked known is a listed known issue: it runs, its
result is printed, and it does not fail the run.
"""
import glob
import os
import shlex
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor


def parse(path, only):
    tests = []
    with open(path) as handle:
        for raw in handle:
            line = raw.split('#', 1)[0].strip()
            if not line:
                continue
            words = line.split()
            known = words[-1] == 'known'
            if known:
                words = words[:-1]
            name, top, dut, filelist, bench = words[:5]
            defines = [w for w in words[5:] if w.startswith('+define+')]
            seeds = [w for w in words[5:] if not w.startswith('+define+')]
            if only and not any(name.startswith(o) for o in only):
                continue
            for seed in seeds:
                tests.append(dict(name=name, top=top, dut=dut, filelist=filelist,
                                  tb=bench, seed=seed, known=known,
                                  defines=' '.join(defines)))
    return tests


def run(test, template, build, timeout):
    log = os.path.join(build, f"{test['name']}_s{test['seed']}.log")
    cmd = template.format(**test)
    start = time.time()
    try:
        proc = subprocess.run(shlex.split(cmd), stdout=subprocess.PIPE,
                              stderr=subprocess.STDOUT, timeout=timeout, text=True)
        out, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as exc:
        out = (exc.stdout or b'').decode(errors='replace') if isinstance(exc.stdout, bytes) else (exc.stdout or '')
        out += f'\nwall-clock limit of {timeout} s reached\n'
        code = -1
    with open(log, 'w') as handle:
        handle.write(cmd + '\n' + out)
    ok = code == 0 and 'TEST PASSED' in out
    return test, ok, time.time() - start, log


def main():
    template = os.environ.get('SIM_CMD')
    if not template:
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
    passed = failed = known_fail = known_pass = 0
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = [pool.submit(run, t, template, build, timeout) for t in tests]
        for future in futures:
            test, ok, secs, log = future.result()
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
    print(f'known issues: {known_fail} failing, {known_pass} passing')
    print(f'{passed} passed, {failed} failed')
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
