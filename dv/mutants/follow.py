#!/usr/bin/env python3
# =============================================================================
# follow.py : traces fault lines from a base commit
# =============================================================================
"""Usage: follow.py BASE [--write]

For each row of mutants.tsv whose file changed since BASE, the row's line at
BASE is traced to the working tree through a line diff of the two versions.
A line that lies in an unchanged run moves with it. A line inside a changed
run is reported as rewritten, and the row must leave the table by hand.
--write sets the traced line numbers in mutants.tsv.

The line numbers of BASE's own table are the ones traced, so BASE must be a
commit at which every row was checked. The exit code is 1 when a row is
rewritten or its line at BASE does not hold the old text.
"""
import difflib
import os
import subprocess
import sys

import table


def show(base, path):
    proc = subprocess.run(['git', 'show', f'{base}:{path}'], cwd=table.ROOT,
                          capture_output=True, text=True)
    return proc.stdout.splitlines() if proc.returncode == 0 else None


def trace(before, after, index):
    """Index of line index of before in after, or None when rewritten."""
    matcher = difflib.SequenceMatcher(None, before, after, autojunk=False)
    for tag, low, high, target, _ in matcher.get_opcodes():
        if low <= index < high:
            return target + index - low if tag == 'equal' else None
    return None


def main():
    if len(sys.argv) < 2:
        sys.exit(__doc__)
    base, write = sys.argv[1], '--write' in sys.argv[2:]
    then = {}
    for line in (show(base, 'dv/mutants/mutants.tsv') or [])[1:]:
        fields = line.split('\t')
        then[fields[0]] = fields[3]

    code = 0
    rows = table.rows()
    for row in rows:
        ident, path = row['ident'], row['path']
        before = show(base, path)
        with open(os.path.join(table.ROOT, path)) as handle:
            after = handle.read().splitlines()
        if ident not in then:
            print(f'{ident:4s} new since {base}, line {row["number"]} as drawn')
            continue
        if before == after:
            continue
        index = int(then[ident]) - 1
        if before is None or index >= len(before) or before[index].strip() != row['old']:
            print(f'{ident:4s} {path}:{then[ident]} does not hold the old text at {base}')
            code = 1
            continue
        found = trace(before, after, index)
        if found is None:
            print(f'{ident:4s} {path}:{then[ident]} rewritten since {base}')
            code = 1
            continue
        note = '' if str(found + 1) == row['number'] else f', table says {row["number"]}'
        print(f'{ident:4s} {path}:{then[ident]} now line {found + 1}{note}')
        row['number'] = str(found + 1)

    if write:
        with open(os.path.join(table.HERE, 'mutants.tsv'), 'w') as handle:
            handle.write('\t'.join(('id', 'class', 'file', 'line', 'old', 'new', 'test')) + '\n')
            for row in rows:
                handle.write('\t'.join(row[field] for field in table.FIELDS) + '\n')
    return code


if __name__ == '__main__':
    sys.exit(main())
