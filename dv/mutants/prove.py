#!/usr/bin/env python3
# =============================================================================
# prove.py : proves a surviving fault equivalent with eqy
# =============================================================================
"""Usage: prove.py ID...

Each ID must have a line in equivalent.tsv. Its fault is applied to a copy of
rtl/, and eqy compares the module of the fault's file (one module per file,
so the smallest module that holds the line) in the product and in the copy,
with each parameter set that the table gives for the large build (sets are
separated by semicolons, one for each distinct instance). The module is
flattened with its submodules. Submodules are not read as black boxes,
because a black box takes one port width for all its parameter sets and
would cut the wider connections. The SRAM macro models of rtl/models are
the exception: their ports have fixed widths, so they are read as black
boxes, and both sides drive them from the same wrapper.

The module is cut at each named net, and the bits of one net are proved as
one partition, which keeps the count of solver runs near the count of nets.

A proof passes only when eqy exits 0 and reports every partition proved. A
failed, unknown or timed-out partition, or a run that did not finish, fails.
"""
import glob
import os
import re
import shutil
import subprocess
import sys

import table

sys.path.insert(0, os.path.dirname(table.HERE))
import run_tests  # noqa: E402

EQY = """[gold]
plugin -i slang
read_slang {options} -f {gold_list}
prep -top {module}
memory_map

[gate]
plugin -i slang
read_slang {options} -f {gate_list}
prep -top {module}
memory_map

[collect {module}]
group * \\0

[strategy sat]
use sat
depth 2

[strategy sby]
use sby
depth 2
engine smtbmc yices
"""


def sources():
    """RTL files of the synthesis list, in order."""
    with open(os.path.join(table.ROOT, 'rtl/mlh.f')) as handle:
        return [line.strip() for line in handle
                if line.strip() and not line.strip().startswith('//')]


def macros():
    """SRAM macro models, read as black boxes."""
    return sorted(os.path.relpath(path, table.ROOT)
                  for path in glob.glob(os.path.join(table.ROOT, 'rtl/models/*.sv')))


def module_of(text):
    return re.search(r'^module\s+(\w+)', text, re.M).group(1)


def prove(row, module, parameters, work, jobs):
    copy = os.path.join(work, 'copy')
    os.makedirs(work, exist_ok=True)

    text, number = table.faulty_text(row)
    found = module_of(text)
    if found != module:
        return False, f'the fault lies in {found}, the table names {module}'

    # fault applied to a copy of rtl/ only
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(os.path.join(table.ROOT, 'rtl'), os.path.join(copy, 'rtl'))
    with open(os.path.join(copy, row['path']), 'w') as handle:
        handle.write(text)

    files = sources() + macros()
    boxes = []
    for path in macros():
        with open(os.path.join(table.ROOT, path)) as handle:
            boxes.append(f'--blackboxed-module {module_of(handle.read())}')
    options = ' '.join([f'-G {p}' for p in parameters] + boxes + [f'--top {module}'])
    for side, root in (('gold', table.ROOT), ('gate', copy)):
        with open(os.path.join(work, f'{side}.f'), 'w') as handle:
            handle.write(''.join(os.path.join(root, path) + '\n' for path in files))
    config = os.path.join(work, 'fault.eqy')
    with open(config, 'w') as handle:
        handle.write(EQY.format(options=options, module=module,
                                gold_list=os.path.join(work, 'gold.f'),
                                gate_list=os.path.join(work, 'gate.f')))

    proof = os.path.join(work, 'proof')
    proc = subprocess.run(['eqy', '-f', '-j', str(jobs), '-d', proof, config],
                          capture_output=True, text=True, env=dict(os.environ, TMPDIR='/tmp'))
    with open(os.path.join(work, 'eqy.log'), 'w') as handle:
        handle.write(proc.stdout + proc.stderr)
    passed = (proc.returncode == 0 and os.path.exists(os.path.join(proof, 'PASS'))
              and 'Successfully proved designs equivalent' in proc.stdout)
    partitions = 0
    if os.path.exists(os.path.join(proof, 'partition.list')):
        with open(os.path.join(proof, 'partition.list')) as handle:
            partitions = sum(1 for line in handle if line.strip())
    where = f"{module} {' '.join(parameters)}, line {number}, {partitions} partitions"
    if not passed:
        failed = sorted(set(re.findall(r'Failed to prove equivalence of partition (\S+)', proc.stdout)))
        detail = f"partitions not proved: {' '.join(failed)}" if failed else f'eqy exit {proc.returncode}'
        return False, f'{where}; {detail}, see {work}/eqy.log'
    return True, where


def main():
    build = os.path.abspath(os.environ.get('BUILD_DIR', 'build/mutants'))
    jobs = int(os.environ.get('JOBS', run_tests.usable_cores()))
    listed = {key: value.split('\t') for key, value in table.notes('equivalent.tsv').items()}
    by_id = {row['ident']: row for row in table.rows()}
    code = 0
    for ident in sys.argv[1:]:
        if ident not in by_id or ident not in listed:
            print(f'NOT PROVED {ident}: no such row in mutants.tsv and equivalent.tsv')
            code = 1
            continue
        module, sets = listed[ident][0], listed[ident][1].split(';')
        passed, details = True, []
        for index, parameters in enumerate(sets):
            work = os.path.join(build, f'{ident}_eqy' + (f'_{index}' if len(sets) > 1 else ''))
            try:
                good, detail = prove(by_id[ident], module, parameters.split(), work, jobs)
            except table.LineError as error:
                good, detail = False, str(error)
            passed = passed and good
            details.append(detail)
        print(f"{'PROVED' if passed else 'NOT PROVED'} {ident} {'; '.join(details)}")
        code |= 0 if passed else 1
    return code


if __name__ == '__main__':
    sys.exit(main())
