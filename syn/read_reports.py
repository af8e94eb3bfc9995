#!/usr/bin/env python3
# =============================================================================
# read_reports.py : cell, flop, timing and routing figures from the reports
# =============================================================================
"""Prints the figures of make synth or make pnr and exits 1 when a report or
one of its sections is missing, a line is not understood, or a check fails.

  read_reports.py synth STEM...     STEM_stat.txt and STEM.log of each build
  read_reports.py pnr UNIT_DIR...   the folders of make pnr
"""
import json
import re
import sys

FLOP = re.compile(r'^(DFF|DHL|DLL|SDF|ASYNC_DFF)')
MACRO = re.compile(r'^fake(ram|regfile)')
STAT_HEAD = re.compile(r'^=== (\S+|design hierarchy) ===$')
STAT_PORTS = re.compile(r'^\s+\d+\s+-\s+(ports|port bits|submodules)$')
STAT_TOTAL = re.compile(r'^\s+(\d+)\s+([\d.]+) cells$')
STAT_CELL = re.compile(r'^\s+(\d+)\s+([\d.]+)\s+(\S+)$')
STAT_INST = re.compile(r'^\s+(\d+)\s+-\s+(\S+)$')
STAT_AREA = re.compile(r"^\s+(Chip area for (top )?module '\\\S+': [\d.]+|of which used for sequential elements: .*)$")
SIGNOFF = re.compile(r'^(setup|hold) (\w+) (-?[\d.]+)$|^(routed_nets|unrouted_nets|hold_buffers) (\d+)$'
                     r'|^(clock_earliest|launch_latency) (-?[\d.]+)$')
LAUNCH = re.compile(r'^launch_latency (-?[\d.]+)$')
CLOCK_NOTE = re.compile(r'\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); '
                        r'the clock of (\d+) ps is (met with|missed by) (\d+) ps')
CORNERS = ('WC', 'BC')
LATEST_NOTE = re.compile(r'\[FLOW-046\] the latest path runs from (\S+) to (\S+?)[,;]? ')
ESTIMATE_MODULE = re.compile(r'^Module (\S+): period [\d.]+, of which the aim leaves ([\d.]+) unused')
ESTIMATE_PATH = re.compile(r'^Path from (\S+) to (\S+): starts at .* slack (-?[\d.]+)$')


class ReportError(Exception):
    pass


def read_lines(path):
    try:
        with open(path) as handle:
            return handle.read().splitlines()
    except OSError as exc:
        raise ReportError(f'{path}: missing ({exc.strerror})')


# -----------------------------------------------------------------------------
# Synthesis statistics
# -----------------------------------------------------------------------------
def parse_stat(path):
    """Returns {module: {'leaf': {cell: n}, 'subs': {module: n}}}."""
    modules = {}
    current = None
    for number, line in enumerate(read_lines(path), 1):
        if not line.strip() or STAT_PORTS.match(line) or STAT_AREA.match(line):
            continue
        head = STAT_HEAD.match(line)
        if head:
            current = {'leaf': {}, 'subs': {}}
            modules[head.group(1)] = current
            continue
        if current is None:
            raise ReportError(f'{path}:{number}: line before the first module: {line!r}')
        if STAT_TOTAL.match(line):
            continue
        inst = STAT_INST.match(line)
        if inst:
            current['subs'][inst.group(2)] = int(inst.group(1))
            continue
        cell = STAT_CELL.match(line)
        if cell:
            current['leaf'][cell.group(3)] = int(cell.group(1))
            continue
        raise ReportError(f'{path}:{number}: not understood: {line!r}')
    if len(modules) > 1 and 'design hierarchy' not in modules:
        raise ReportError(f'{path}: no design hierarchy section')
    return modules


def totals(modules, name, memo):
    if name in memo:
        return memo[name]
    if name not in modules:
        raise ReportError(f'module {name} is instantiated but has no section')
    cells = flops = macros = 0
    for cell, count in modules[name]['leaf'].items():
        cells += count
        flops += count if FLOP.match(cell) else 0
        macros += count if MACRO.match(cell) else 0
    for sub, count in modules[name]['subs'].items():
        sub_cells, sub_flops, sub_macros = totals(modules, sub, memo)
        cells += count * sub_cells
        flops += count * sub_flops
        macros += count * sub_macros
    memo[name] = (cells, flops, macros)
    return memo[name]


def unit_name(module):
    return re.split(r'__|\$', module)[0]


def read_synth(stem):
    modules = parse_stat(stem + '_stat.txt')
    note = None
    latest = None
    for line in read_lines(stem + '.log'):
        if 'ERROR' in line or '[SDC-002]' in line:
            raise ReportError(f'{stem}.log: {line}')
        found = CLOCK_NOTE.search(line)
        if found:
            note = found
        found = LATEST_NOTE.search(line)
        if found:
            latest = found
    if note is None:
        raise ReportError(f'{stem}.log: no FLOW-040 summary')
    tops = [m for m in modules if m != 'design hierarchy'
            and not any(m in other['subs'] for other in modules.values())]
    if len(tops) != 1:
        raise ReportError(f'{stem}_stat.txt: expected one top, found {tops}')
    memo = {}
    top = tops[0]
    whole = totals(modules, top, memo)
    units = {}
    own = [0, 0, 0]
    for cell, count in modules[top]['leaf'].items():
        own[0] += count
        own[1] += count if FLOP.match(cell) else 0
        own[2] += count if MACRO.match(cell) else 0
    for sub, count in modules[top]['subs'].items():
        figures = totals(modules, sub, memo)
        entry = units.setdefault(unit_name(sub), [0, 0, 0, 0])
        entry[0] += count
        for index in range(3):
            entry[index + 1] += count * figures[index]
    hierarchy = sum(modules.get('design hierarchy', modules[top])['leaf'].values())
    if hierarchy != whole[0]:
        raise ReportError(f'{stem}_stat.txt: units sum to {whole[0]} cells, hierarchy has {hierarchy}')
    slack = int(note.group(6)) * (1 if note.group(5) == 'met with' else -1)
    print(f'{stem}: {whole[0]} cells, {whole[1]} flops, {whole[2]} macros, '
          f'slack estimate {slack} ps at {note.group(4)} ps')
    if latest is None:
        raise ReportError(f'{stem}.log: no FLOW-046 latest path')
    print(f'  latest path {latest.group(1)} -> {latest.group(2)}')
    print(f'  {"unit":18s} {"copies":>6s} {"cells":>9s} {"flops":>8s} {"macros":>6s}')
    for name in sorted(units, key=lambda n: -units[n][1]):
        copies, cells, flops, macros = units[name]
        print(f'  {name:18s} {copies:6d} {cells:9d} {flops:8d} {macros:6d}')
    print(f'  {"top level glue":18s} {1:6d} {own[0]:9d} {own[1]:8d} {own[2]:6d}')
    print(f'  {"module":18s} worst path, slack estimate at the clock (ps)')
    for module, (worst, start, end) in read_estimate(stem + '_estimate.txt').items():
        print(f'  {module:18s} {worst:9.1f}  {start} -> {end}')


def read_estimate(path):
    """Worst path of each module in the estimate report, with its slack at
    the clock rather than at the aim."""
    worst = {}
    module = None
    for number, line in enumerate(read_lines(path), 1):
        if line.startswith('Module '):
            head = ESTIMATE_MODULE.match(line)
            if not head:
                raise ReportError(f'{path}:{number}: not understood: {line!r}')
            module = head.group(1)
            unused = float(head.group(2))
            continue
        found = ESTIMATE_PATH.match(line)
        if found:
            if module is None:
                raise ReportError(f'{path}:{number}: path before the first module')
            # slack against the aim, plus the share of the period it leaves free
            slack = float(found.group(3)) + unused
            if module not in worst or slack < worst[module][0]:
                worst[module] = (slack, found.group(1), found.group(2))
    if not worst:
        raise ReportError(f'{path}: no paths')
    return worst


# -----------------------------------------------------------------------------
# Layout and equivalence
# -----------------------------------------------------------------------------
def read_unit(folder):
    unit = folder.rstrip('/').split('/')[-1]
    base = f'{folder}/reports/asap7/{unit}/base'
    figures = {}
    for number, line in enumerate(read_lines(f'{base}/signoff.rpt'), 1):
        found = SIGNOFF.match(line)
        if not found:
            raise ReportError(f'{base}/signoff.rpt:{number}: not understood: {line!r}')
        if found.group(1):
            figures[(found.group(1), found.group(2))] = float(found.group(3))
        elif found.group(4):
            figures[found.group(4)] = int(found.group(5))
        else:
            figures[found.group(6)] = float(found.group(7))
    for key in [(kind, corner) for kind in ('setup', 'hold') for corner in CORNERS] + \
               ['routed_nets', 'unrouted_nets', 'hold_buffers', 'clock_earliest', 'launch_latency']:
        if key not in figures:
            raise ReportError(f'{base}/signoff.rpt: no line for {key}')

    # launch latency of the inputs, set at the clock tree stage
    launch = [LAUNCH.match(line) for line in read_lines(f'{base}/launch_latency.rpt')]
    if len(launch) != 1 or not launch[0]:
        raise ReportError(f'{base}/launch_latency.rpt: not understood')
    figures['stage_latency'] = float(launch[0].group(1))

    # router violations, one line per violation after its type
    drc = 0
    for line in read_lines(f'{base}/5_route_drc.rpt'):
        if line.startswith('violation type:'):
            drc += 1
        elif line.strip() and not re.match(r'^\s+(srcs|bbox|congestion):|^\s*layer', line):
            raise ReportError(f'{base}/5_route_drc.rpt: not understood: {line!r}')

    # placed cells without tap cells (fill cells are not counted there)
    with open_json(f'{folder}/logs/asap7/{unit}/base/6_report.json') as metrics:
        cells = metrics.get('finish__design__instance__count__stdcell')
        if cells is None:
            raise ReportError(f'{folder}: no cell count in 6_report.json')
        cells -= metrics.get('finish__design__instance__count__class:tap_cell', 0)

    synth_cells = None
    for line in read_lines(f'{folder}/synth/synth_stat.txt'):
        found = STAT_TOTAL.match(line)
        if found:
            synth_cells = int(found.group(1))
            break
    if synth_cells is None:
        raise ReportError(f'{folder}/synth/synth_stat.txt: no cell total')

    exit_lines = read_lines(f'{folder}/equiv/exit.txt')
    if len(exit_lines) != 1 or not exit_lines[0].strip().isdigit():
        raise ReportError(f'{folder}/equiv/exit.txt: not understood')
    equiv = int(exit_lines[0])

    times = []
    for name in ('start', 'routed', 'equiv_start', 'end'):
        text = read_lines(f'{folder}/{name}.txt')
        if len(text) != 1 or not text[0].strip().isdigit():
            raise ReportError(f'{folder}/{name}.txt: not understood')
        times.append(int(text[0]))
    return dict(unit=unit, figures=figures, drc=drc, cells=int(cells), synth_cells=synth_cells, equiv=equiv,
                layout_min=(times[1] - times[0]) / 60, equiv_min=(times[3] - times[2]) / 60)


class open_json:
    def __init__(self, path):
        self.path = path

    def __enter__(self):
        try:
            with open(self.path) as handle:
                return json.load(handle)
        except (OSError, ValueError) as exc:
            raise ReportError(f'{self.path}: {exc}')

    def __exit__(self, *args):
        return False


def read_pnr(folders):
    failed = False
    print(f'{"unit":18s} {"synth":>7s} {"placed":>7s} {"hold buf":>8s} {"launch":>13s} '
          f'{"setup WC":>9s} {"setup BC":>9s} {"hold WC":>8s} '
          f'{"hold BC":>8s} {"unrouted":>8s} {"drc":>5s} {"equiv":>6s} {"layout":>7s} {"equiv":>6s}')
    for folder in folders:
        try:
            unit = read_unit(folder)
        except ReportError as exc:
            print(f'{folder}: FAIL {exc}')
            failed = True
            continue
        fig = unit['figures']
        good = (min(fig[(kind, corner)] for kind in ('setup', 'hold') for corner in CORNERS) >= 0
                and fig['unrouted_nets'] == 0 and unit['drc'] == 0 and unit['equiv'] == 0)
        failed |= not good
        print(f'{unit["unit"]:18s} {unit["synth_cells"]:7d} {unit["cells"]:7d} {fig["hold_buffers"]:8d} '
              f'{fig["stage_latency"]:6.1f} {fig["launch_latency"]:6.1f} {fig[("setup", "WC")]:9.1f} {fig[("setup", "BC")]:9.1f} '
              f'{fig[("hold", "WC")]:8.1f} {fig[("hold", "BC")]:8.1f} {fig["unrouted_nets"]:8d} '
              f'{unit["drc"]:5d} {"pass" if unit["equiv"] == 0 else "exit " + str(unit["equiv"]):>6s} '
              f'{unit["layout_min"]:6.1f}m {unit["equiv_min"]:5.1f}m {"" if good else "FAIL"}')
    return 1 if failed else 0


def main():
    if len(sys.argv) < 3 or sys.argv[1] not in ('synth', 'pnr'):
        print(__doc__)
        return 2
    if sys.argv[1] == 'pnr':
        return read_pnr(sys.argv[2:])
    try:
        for stem in sys.argv[2:]:
            read_synth(stem)
    except ReportError as exc:
        print(f'FAIL {exc}')
        return 1
    return 0


if __name__ == '__main__':
    sys.exit(main())
