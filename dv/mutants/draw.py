#!/usr/bin/env python3
# =============================================================================
# draw.py : draws one unit's share of one-line RTL faults
# =============================================================================
"""Usage: draw.py [--changed BASE] [--files GLOB] UNIT COUNT [SEED]

Lines of rtl/UNIT/*.sv are split into control and datapath lines, shuffled
with shuf from a fixed random source, and the first lines that an operator
of the fixed list changes are taken, half from each class. Rows are appended
to mutants.tsv: id, class, file, line, old text, new text, catching test.
The catching test of each file is given in catchers.tsv.

--changed BASE keeps only the lines that git diff -U0 BASE shows as added
or changed, and --files keeps only the files of rtl/UNIT that match GLOB.
"""
import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
TABLE = os.path.join(HERE, 'mutants.tsv')
CATCHERS = os.path.join(HERE, 'catchers.tsv')

# operator list, tried in this order on a drawn line
OPERATORS = [
    (r'==', '!='),
    (r'!=', '=='),
    (r'&&', '||'),
    (r'\|\|', '&&'),
    (r'>=', '>'),
    (r'(?<![<=!>])<(?![<=])', '<='),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r'\+ 1', '- 1'),
    (r'- 1', '+ 1'),
    (r' \+ ', ' - '),
    (r' - ', ' + '),
    (r'!', ''),
    (r' & ', ' | '),
    (r' \| ', ' & '),
    (r'<<', '>>'),
    (r'>>', '<<'),
]

CONTROL = re.compile(r'(\bif\b|\bcase\b|state|valid|ready|busy|done|start|\bend|full|empty|pending|enable|clear|last|first|grant|req|stall)')
# checker code that synthesis never sees, nested conditionals included
CHECKS = re.compile(r'^\s*`(ifndef\s+SYNTHESIS|ifdef\s+FORMAL)\b')
IFDEF = re.compile(r'^\s*`(ifdef|ifndef)\b')
ENDIF = re.compile(r'^\s*`endif\b')
SKIP = re.compile(r'^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|logic|assert|assume|cover|a_|else \$|\$)')


def changed_lines(base, path):
    """Line numbers of path that git diff -U0 base shows as added."""
    out = subprocess.run(['git', 'diff', '-U0', base, '--', path],
                         capture_output=True, text=True, check=True).stdout
    lines = set()
    for hunk in re.finditer(r'^@@ -\S+ \+(\d+)(?:,(\d+))? @@', out, re.M):
        start = int(hunk.group(1))
        length = 1 if hunk.group(2) is None else int(hunk.group(2))
        lines.update(range(start, start + length))
    return lines


def candidates(unit, base=None, files='*'):
    rows = []
    for path in sorted(glob.glob(f'rtl/{unit}/*.sv')):
        if not fnmatch.fnmatch(os.path.basename(path), files):
            continue
        keep = changed_lines(base, path) if base else None
        depth = 0
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                body = text.rstrip('\n')
                if CHECKS.match(body) or (depth and IFDEF.match(body)):
                    depth += 1
                if depth:
                    if ENDIF.match(body):
                        depth -= 1
                    continue
                if not body.strip() or SKIP.match(body):
                    continue
                if keep is not None and number not in keep:
                    continue
                code = body.split('//', 1)[0]
                for pattern, new in OPERATORS:
                    if re.search(pattern, code):
                        mutated = re.sub(pattern, new, code, count=1)
                        kind = 'control' if CONTROL.search(code) else 'data'
                        rows.append((kind, path, number, body,
                                     mutated + body[len(code):]))
                        break
    return rows


def shuffled(items, seed):
    data = '\n'.join(str(i) for i in range(len(items))) + '\n'
    source = f'<(yes {seed})'
    out = subprocess.run(['bash', '-c', f'shuf --random-source={source}'],
                         input=data, capture_output=True, text=True, check=True)
    return [items[int(i)] for i in out.stdout.split()]


def main():
    parser = argparse.ArgumentParser(description='Appends drawn faults to mutants.tsv.')
    parser.add_argument('--changed', metavar='BASE', help='draw only from lines changed since BASE')
    parser.add_argument('--files', metavar='GLOB', default='*', help='draw only from files matching GLOB')
    parser.add_argument('unit')
    parser.add_argument('count', type=int)
    parser.add_argument('seed', nargs='?')
    args = parser.parse_args()
    unit, count = args.unit, args.count
    seed = args.seed or unit
    with open(CATCHERS) as handle:
        catchers = dict(l.rstrip('\n').split('\t', 1) for l in handle if l.strip())
    rows = candidates(unit, args.changed, args.files)
    if not rows:
        sys.exit(f'no candidate line in rtl/{unit}')
    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            existing = [l.rstrip('\n').split('\t') for l in handle if l.strip()]
    taken = {(r[2], r[3]) for r in existing[1:]}
    # ids continue after the highest one, since rows whose line is gone leave
    next_id = max((int(r[0][1:]) for r in existing[1:]), default=0) + 1
    picked = []
    want = {'control': (count + 1) // 2, 'data': count // 2}
    rows = [r for r in rows if r[1] in catchers]
    for row in shuffled(rows, seed):
        kind = row[0]
        if (row[1], str(row[2])) in taken or want[kind] == 0:
            continue
        want[kind] -= 1
        picked.append(row)
    # a unit short of one class takes the rest from the other
    for row in shuffled(rows, seed + '2'):
        if len(picked) >= count:
            break
        if row not in picked and (row[1], str(row[2])) not in taken:
            picked.append(row)
    if len(picked) < count:
        sys.exit(f'only {len(picked)} candidate lines in rtl/{unit}, {count} wanted')
    with open(TABLE, 'a') as handle:
        if not existing:
            handle.write('id\tclass\tfile\tline\told\tnew\ttest\n')
        for kind, path, number, old, new in picked:
            handle.write(f'M{next_id:02d}\t{kind}\t{path}\t{number}\t{old.strip()}\t{new.strip()}\t{catchers[path]}\n')
            next_id += 1


if __name__ == '__main__':
    main()
