#!/usr/bin/env python3
"""Correctly rounded results of the four table functions."""

import argparse
import os
import sys
from decimal import ROUND_FLOOR, ROUND_HALF_EVEN, Context, Decimal, Inexact
from pathlib import Path

# Input and output fraction bits, in the order of the function code
FORMATS = {
    "EXP": (11, 14),
    "LOG": (4, 11),
    "SQRT": (8, 11),
    "RECIP": (8, 14),
}
LOW = -(1 << 15)
HIGH = (1 << 15) - 1
TIE_GUARD = Decimal("1e-30")


def exact(context, name, x):
    """Exact result scaled by 2^f, or None outside the domain."""
    in_frac, out_frac = FORMATS[name]
    argument = context.divide(Decimal(x), Decimal(1 << in_frac))
    if name == "EXP":
        value = context.exp(argument)
    elif name == "LOG":
        if x <= 0:
            return None
        value = context.ln(argument)
    elif name == "SQRT":
        if x < 0:
            return None
        value = context.sqrt(argument)
    else:
        if x == 0:
            return None
        value = context.divide(Decimal(1), argument)
    return context.multiply(value, Decimal(1 << out_frac))


def correctly_rounded(name, x):
    """Round half to even, saturate, and flag overflow or a domain error."""
    context = Context(prec=50)
    value = exact(context, name, x)
    if value is None:
        return {"EXP": HIGH, "LOG": LOW, "SQRT": 0, "RECIP": HIGH}[name], 1

    # A tie is only trusted when the value is exact
    fraction = context.subtract(value, value.to_integral_value(rounding=ROUND_FLOOR))
    if context.flags[Inexact] and abs(context.subtract(fraction, Decimal("0.5"))) < TIE_GUARD:
        raise ArithmeticError(f"{name} {x}: too close to a tie to round")

    rounded = int(value.to_integral_value(rounding=ROUND_HALF_EVEN))
    if rounded > HIGH:
        return HIGH, 1
    if rounded < LOW:
        return LOW, 1
    return rounded, 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("output", type=Path, help="memory file, one word per line")
    args = parser.parse_args()

    # One word per input: overflow flag over the 16-bit result
    lines = []
    for name in FORMATS:
        overflows = 0
        for pattern in range(1 << 16):
            x = pattern - (1 << 16) if pattern > HIGH else pattern
            result, overflow = correctly_rounded(name, x)
            overflows += overflow
            lines.append(f"{(overflow << 16) | (result & 0xFFFF):05x}")
        print(f"gen_expected: {name} done, {overflows} inputs overflow or leave the domain",
              flush=True)

    # Write under a temporary name, so a concurrent run never reads half a file
    args.output.parent.mkdir(parents=True, exist_ok=True)
    temporary = args.output.with_name(f"{args.output.name}.{os.getpid()}")
    temporary.write_text("\n".join(lines) + "\n")
    os.replace(temporary, args.output)
    print(f"gen_expected: wrote {len(lines)} words to {args.output}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
