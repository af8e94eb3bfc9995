#!/usr/bin/env python3
# =============================================================================
# gen_recip_seed.py : writes the reciprocal seed table
# =============================================================================
"""Entry i is round(2^10 / (1 + (i + 0.5) / 64)), the reciprocal of the middle
of the interval of normalized inputs that share the six bits below the leading
one, in UQ0.10.

Run from the repository root:
    python3 rtl/lane/gen_recip_seed.py > rtl/lane/mlh_recip_seed.sv
"""
from fractions import Fraction
import sys

INDEX_BITS = 6
SEED_BITS = 10
ENTRIES = 1 << INDEX_BITS


def entry(index):
    middle = 1 + Fraction(2 * index + 1, 2 * ENTRIES)
    return round(Fraction(1 << SEED_BITS) / middle)


def main():
    lines = [
        '// =============================================================================',
        '// mlh_recip_seed.sv : reciprocal seed table, written by gen_recip_seed.py',
        '// =============================================================================',
        '',
        'module mlh_recip_seed (',
        f'    input  logic [{INDEX_BITS - 1}:0] i_index,',
        f'    output logic [{SEED_BITS - 1}:0] o_seed',
        ');',
        '',
        '  always_comb begin',
        '    case (i_index)',
    ]
    for index in range(ENTRIES):
        label = f"{INDEX_BITS}'d{index}:"
        lines.append(f"      {label:<7s}o_seed = {SEED_BITS}'d{entry(index)};")
    lines += [
        '    endcase',
        '  end',
        '',
        'endmodule',
    ]
    sys.stdout.write('\n'.join(lines) + '\n')


if __name__ == '__main__':
    main()
