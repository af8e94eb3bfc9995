#!/usr/bin/env python3
# =============================================================================
# gen_ghost_log.py : writes the photon estimate tables
# =============================================================================
"""E[e] = round(256 x e x ln 2) for the leading zeros e of 65,536 - prob, and
F[j] = round(-256 x ln((32,768 + 256 x j + 128) / 65,536)) for the seven
mantissa bits j below the leading one, both in UQ4.8 photons.

Run from the repository root:
    python3 rtl/zoom/gen_ghost_log.py > rtl/zoom/mlh_ghost_log.sv
"""
import math
import sys

EXP_BITS = 4
MANT_BITS = 7
PHOTON_BITS = 12
SCALE = 256


def exp_entry(e):
    return round(SCALE * e * math.log(2))


def mant_entry(j):
    middle = (32768 + 256 * j + 128) / 65536
    return round(-SCALE * math.log(middle))


def check(entries):
    for value in entries:
        if abs(value % 1 - 0.5) < 1e-6 or value >= (1 << PHOTON_BITS):
            raise SystemExit('table entry on a half or out of range')


def main():
    exp_table = [exp_entry(e) for e in range(1 << EXP_BITS)]
    mant_table = [mant_entry(j) for j in range(1 << MANT_BITS)]
    check([SCALE * e * math.log(2) for e in range(1 << EXP_BITS)])
    check([-SCALE * math.log((32768 + 256 * j + 128) / 65536) for j in range(1 << MANT_BITS)])
    lines = [
        '// =============================================================================',
        '// mlh_ghost_log.sv : photon estimate tables, written by gen_ghost_log.py',
        '// =============================================================================',
        '',
        'module mlh_ghost_log (',
        f'    input  logic [{EXP_BITS - 1}:0]  i_exp,',
        f'    input  logic [{MANT_BITS - 1}:0]  i_mant,',
        f'    output logic [{PHOTON_BITS - 1}:0] o_exp_term,',
        f'    output logic [{PHOTON_BITS - 1}:0] o_mant_term',
        ');',
        '',
        '  always_comb begin',
        '    case (i_exp)',
    ]
    for e, value in enumerate(exp_table):
        label = f"{EXP_BITS}'d{e}:"
        lines.append(f"      {label:<8s}o_exp_term = {PHOTON_BITS}'d{value};")
    lines += [
        '    endcase',
        '  end',
        '',
        '  always_comb begin',
        '    case (i_mant)',
    ]
    for j, value in enumerate(mant_table):
        label = f"{MANT_BITS}'d{j}:"
        lines.append(f"      {label:<8s}o_mant_term = {PHOTON_BITS}'d{value};")
    lines += [
        '    endcase',
        '  end',
        '',
        'endmodule',
    ]
    sys.stdout.write('\n'.join(lines) + '\n')


if __name__ == '__main__':
    main()
