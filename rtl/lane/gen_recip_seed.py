#!/usr/bin/env python3
# =============================================================================
# gen_recip_seed.py : writes the reciprocal seed table
# =============================================================================
"""Entry i is round(1024 / (1 + (i + 0.5) / 64)), the reciprocal of the middle
of the interval of normalized inputs that share the six bits below the leading
one, in UQ0.10.

Run from the repository root:
    python3 rtl/lane/gen_recip_seed.py > rtl/lane/mlh_recip_seed.sv
"""
from fractions import Fraction
import sys

ENTRIES = 64


def entry(index):
    middle = 1 + Fraction(2 * index + 1, 2 * ENTRIES)
    return round(Fraction(1024) / middle)


def main():
    lines = [
        '// =============================================================================',
        '// mlh_recip_seed.sv : reciprocal seed table, written by gen_recip_seed.py',
        '// =============================================================================',
        '',
        'module mlh_recip_seed (',
        '    input  logic [5:0] i_index,',
        '    output logic [9:0] o_seed',
        ');',
        '',
        '  always_comb begin',
        '    case (i_index)',
    ]
    for index in range(ENTRIES):
        label = f"6'd{index}:"
        lines.append(f"      {label:<7s}o_seed = 10'd{entry(index)};")
    lines += [
        '    endcase',
        '  end',
        '',
        'endmodule',
    ]
    sys.stdout.write('\n'.join(lines) + '\n')


if __name__ == '__main__':
    main()
