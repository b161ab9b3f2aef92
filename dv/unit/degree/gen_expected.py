#!/usr/bin/env python3
"""Degree scalars, correctly rounded."""

import argparse
import os
import sys
from decimal import ROUND_HALF_EVEN, Context, Decimal
from pathlib import Path

DEGREES = 1025


def rounded(value):
    return int(value.to_integral_value(rounding=ROUND_HALF_EVEN))


def scalars(degree):
    """1/sqrt(d) and 1/d in Q1.14 and ln(d + 1) in Q4.11, with d clamped to 1 where it divides."""
    context = Context(prec=50)
    clamped = Decimal(max(degree, 1))
    inv_sqrt = context.divide(Decimal(1 << 14), context.sqrt(clamped))
    inv = context.divide(Decimal(1 << 14), clamped)
    log1p = context.multiply(context.ln(Decimal(degree + 1)), Decimal(1 << 11))
    return rounded(inv_sqrt), rounded(inv), rounded(log1p)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("output", type=Path, help="memory file, one degree a line")
    args = parser.parse_args()

    lines = []
    for degree in range(DEGREES):
        values = scalars(degree)
        for value in values:
            if not -(1 << 15) <= value < (1 << 15):
                print(f"gen_expected: degree {degree} does not fit INT16: {values}")
                return 1
        lines.append("".join(f"{value & 0xFFFF:04x}" for value in values))
    print(f"gen_expected: degree 1024 gives {scalars(DEGREES - 1)}")

    # Write under a temporary name, so a concurrent run never reads half a file
    args.output.parent.mkdir(parents=True, exist_ok=True)
    temporary = args.output.with_name(f"{args.output.name}.{os.getpid()}")
    temporary.write_text("\n".join(lines) + "\n")
    os.replace(temporary, args.output)
    print(f"gen_expected: wrote {len(lines)} degrees to {args.output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
