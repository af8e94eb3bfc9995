# =============================================================================
# table.py : fault table rows and the lines they change
# =============================================================================
"""A row names its line by number and old text. Edits above a line move it,
so a row whose line no longer holds the old text is looked for within
WINDOW lines either side, where the old text must occur exactly once. A row
whose line still holds its old text is taken as it stands. No match, or more
than one, is an error, and the row is not run."""
import os
import shutil

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
WINDOW = 100

FIELDS = ('ident', 'kind', 'path', 'number', 'old', 'new', 'test')


class LineError(Exception):
    pass


def rows():
    with open(os.path.join(HERE, 'mutants.tsv')) as handle:
        table = [line.rstrip('\n').split('\t') for line in handle if line.strip()][1:]
    return [dict(zip(FIELDS, row)) for row in table]


def notes(name):
    """Second column of a two-column table by row id, empty if absent."""
    path = os.path.join(HERE, name)
    found = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in list(handle)[1:]:
                if line.strip():
                    key, rest = line.rstrip('\n').split('\t', 1)
                    found[key] = rest
    return found


def locate(lines, row):
    """Index of the row's line in lines, or LineError."""
    index = int(row['number']) - 1
    old = row['old']
    if 0 <= index < len(lines) and lines[index].strip() == old:
        return index
    low = max(index - WINDOW, 0)
    high = min(index + WINDOW + 1, len(lines))
    places = [i for i in range(low, high) if lines[i].strip() == old]
    if not places:
        raise LineError(f'line gone, old text not within {WINDOW} lines')
    if len(places) > 1:
        where = ', '.join(str(i + 1) for i in places)
        raise LineError(f'old text found {len(places)} times near the line (lines {where})')
    return places[0]


def faulty_text(row, root=ROOT):
    """Text of the row's file with the fault applied, and the line number used."""
    with open(os.path.join(root, row['path'])) as handle:
        lines = handle.readlines()
    index = locate(lines, row)
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    lines[index] = indent + row['new'] + '\n'
    return ''.join(lines), index + 1


def faulty_copy(row, work):
    """Copy of the repository parts a test needs, with the fault applied."""
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    for item in ('rtl', 'dv'):
        source = os.path.join(ROOT, item)
        target = os.path.join(work, item)
        (shutil.copytree if os.path.isdir(source) else shutil.copy)(source, target)
    text, number = faulty_text(row)
    with open(os.path.join(work, row['path']), 'w') as handle:
        handle.write(text)
    return number
