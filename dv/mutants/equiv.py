#!/usr/bin/env python3
# =============================================================================
# equiv.py : proves a surviving fault unobservable under its interface rules
# =============================================================================
"""Usage: equiv.py ID

The row ID of mutants.tsv is applied to a copy of its file, whose module is
renamed with the suffix _fault. The harness equiv/ID.sv instantiates the
product module and the faulty copy on the same inputs and states, as
assertions, what the interface promises. SymbiYosys must prove them by
induction. Any other outcome, an undecided proof included, is a failure.
"""
import os
import re
import subprocess
import sys

import table

HERE = table.HERE
ROOT = table.ROOT

SBY = """[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
plugin -i slang
read_slang -DSYNTHESIS -DFORMAL --top {top} {product} fault.sv harness.sv
prep -top {top}

[files]
{product_path}
fault.sv
harness.sv
"""


def main():
    ident = sys.argv[1]
    row = [r for r in table.rows() if r['ident'] == ident]
    if not row:
        sys.exit(f'{ident}: no such row')
    row = row[0]
    path, number = row['path'], row['number']
    harness = os.path.join(HERE, 'equiv', f'{ident}.sv')
    try:
        text, number = table.faulty_text(row)
    except table.LineError as error:
        sys.exit(f'{ident}: {error}')
    module = re.search(r'^module\s+(\w+)', text, re.M).group(1)
    text = re.sub(rf'^module\s+{module}\b', f'module {module}_fault', text, flags=re.M)
    with open(harness) as handle:
        top = re.search(r'^module\s+(\w+)', handle.read(), re.M).group(1)

    work = os.path.abspath(os.path.join(os.environ.get('BUILD_DIR', 'build/mutants'),
                                        f'{ident}_equiv'))
    os.makedirs(work, exist_ok=True)
    with open(os.path.join(work, 'fault.sv'), 'w') as handle:
        handle.write(text)
    with open(os.path.join(work, 'harness.sv'), 'w') as handle:
        handle.write(open(harness).read())
    with open(os.path.join(work, 'equiv.sby'), 'w') as handle:
        handle.write(SBY.format(top=top, product=os.path.basename(path),
                                product_path=os.path.join(ROOT, path)))
    proc = subprocess.run(['sby', '-f', 'equiv.sby'], cwd=work, capture_output=True, text=True)
    passed = proc.returncode == 0 and 'DONE (PASS' in proc.stdout
    print(f"{'PROVED' if passed else 'NOT PROVED'} {ident} {path}:{number}")
    if not passed:
        print(proc.stdout[-2000:])
    return 0 if passed else 1


if __name__ == '__main__':
    sys.exit(main())
