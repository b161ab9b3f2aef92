#!/usr/bin/env python3
"""Function unit and degree tables."""

import argparse
import functools
import os
import sys
from decimal import ROUND_FLOOR, ROUND_HALF_EVEN, Decimal, getcontext
from fractions import Fraction
from pathlib import Path

getcontext().prec = 40

EXP, LOG, SQRT, RECIP = range(4)
NAMES = ("EXP", "LOG", "SQRT", "RECIP")

# Pipeline depth of pgn_func_unit, in advancing cycles
LATENCY = 8

# Datapath formats
SEGMENT_BITS = 7
SEGMENTS = 1 << SEGMENT_BITS
STEP_BITS = 10
TABLE_FRAC_BITS = 17
BASE_WIDTH = TABLE_FRAC_BITS + 1
SLOPE_WIDTH = TABLE_FRAC_BITS - 5
SCALE_WIDTH = 20
SCALE_FRAC_BITS = 18
PRODUCT_WIDTH = 36
VALUE_WIDTH = TABLE_FRAC_BITS + STEP_BITS + 3
SUM_WIDTH = TABLE_FRAC_BITS + STEP_BITS + 5
SHIFT_WIDTH = 6
EXPONENT_WIDTH = 4
ADDRESS_WIDTH = 2 + SEGMENT_BITS

# Input and output fraction bits
EXP_IN_FRAC = 11
EXP_OUT_FRAC = 14
LOG_IN_FRAC = 4
LOG_OUT_FRAC = 11
SQRT_IN_FRAC = 8
SQRT_OUT_FRAC = 11
RECIP_IN_FRAC = 8
RECIP_OUT_FRAC = 14

# Fraction bits of the interpolated value, and the shifts that denormalize it
VALUE_FRAC_BITS = TABLE_FRAC_BITS + STEP_BITS
EXP_FRAC_BITS = EXP_IN_FRAC + SCALE_FRAC_BITS
EXP_SHIFT_LIMIT = VALUE_FRAC_BITS + 2
LOG_SHIFT = VALUE_FRAC_BITS - LOG_OUT_FRAC
SQRT_SHIFT = VALUE_FRAC_BITS - SQRT_OUT_FRAC + SQRT_IN_FRAC // 2
RECIP_SHIFT = VALUE_FRAC_BITS - RECIP_IN_FRAC - RECIP_OUT_FRAC

INT16_MIN = -32768
INT16_MAX = 32767

# Special results, as encoded in the unit
SPECIAL_NONE, SPECIAL_MAX, SPECIAL_MIN, SPECIAL_ZERO = range(4)
SPECIAL_VALUE = {SPECIAL_MAX: INT16_MAX, SPECIAL_MIN: INT16_MIN, SPECIAL_ZERO: 0}

# Degree table
DEGREE_MAX = 1024
DEGREE_WIDTH = 11

LN2 = Decimal(2).ln()
LOG2E = 1 / LN2


def require(condition, message):
    """Stop the generator when an invariant of the datapath fails."""
    if not condition:
        raise SystemExit(f"gen_tables: FAIL, {message}")


def round_even(value):
    """Round a Decimal half to even, to an int."""
    return int(value.to_integral_value(rounding=ROUND_HALF_EVEN))


def round_coefficient(value):
    """Round a table value, refusing one too close to a tie to round reliably."""
    fraction = value - value.to_integral_value(rounding=ROUND_FLOOR)
    require(abs(fraction - Decimal("0.5")) > Decimal("1e-30"), f"{value} is too close to a tie")
    return round_even(value)


def fits_signed(value, width):
    return -(1 << (width - 1)) <= value < (1 << (width - 1))


def fits_unsigned(value, width):
    return 0 <= value < (1 << width)


EXP_SCALE = round_even(LOG2E * (1 << SCALE_FRAC_BITS))
require(fits_signed(EXP_SCALE, SCALE_WIDTH), f"EXP scale {EXP_SCALE}")


# Segment functions
def segment_function(func, segment):
    """Return the function of one segment and its interval [a, b]."""
    width = Decimal(1) / SEGMENTS
    if func == EXP:
        start = segment * width
        return (lambda w: (w * LN2).exp()), start, start + width
    if func == LOG:
        start = 1 + segment * width
        return (lambda w: w.ln()), start, start + width
    if func == RECIP:
        start = 1 + segment * width
        return (lambda w: 1 / w), start, start + width
    half = SEGMENTS // 2
    width = Decimal(1) / half
    start = 1 + (segment % half) * width
    if segment < half:
        return (lambda w: w.sqrt()), start, start + width
    return (lambda w: (2 * w).sqrt()), start, start + width


def coefficients(func, segment):
    """Base and slope of one segment."""
    function, start, end = segment_function(func, segment)
    scale = Decimal(1 << TABLE_FRAC_BITS)
    at_start = function(start)
    at_middle = function((start + end) / 2)
    at_end = function(end)
    base = round_coefficient(scale * (3 * at_start + 2 * at_middle - at_end) / 4)
    slope = round_coefficient(scale * (at_end - at_start))
    require(fits_unsigned(base, BASE_WIDTH), f"{NAMES[func]} segment {segment} base {base}")
    require(fits_signed(slope, SLOPE_WIDTH), f"{NAMES[func]} segment {segment} slope {slope}")
    return base, slope


TABLE = [[coefficients(func, segment) for segment in range(SEGMENTS)] for func in range(4)]


def log_offset(exponent):
    """LOG exponent term with the rounding half."""
    term = round_coefficient((exponent - LOG_IN_FRAC) * LN2 * (1 << TABLE_FRAC_BITS))
    return (term << STEP_BITS) + (1 << (LOG_SHIFT - 1))


LOG_OFFSETS = [log_offset(exponent) for exponent in range(1 << EXPONENT_WIDTH)]


# Correctly rounded results
@functools.lru_cache(maxsize=None)
def correct_value(func, x):
    """Exact result scaled to the output format, or None outside the domain."""
    if func == EXP:
        return (Decimal(x) / (1 << EXP_IN_FRAC)).exp() * (1 << EXP_OUT_FRAC)
    if func == LOG:
        if x <= 0:
            return None
        return (Decimal(x) / (1 << LOG_IN_FRAC)).ln() * (1 << LOG_OUT_FRAC)
    if func == SQRT:
        if x < 0:
            return None
        return (Decimal(x) / (1 << SQRT_IN_FRAC)).sqrt() * (1 << SQRT_OUT_FRAC)
    if x == 0:
        return None
    return Decimal(1 << (RECIP_IN_FRAC + RECIP_OUT_FRAC)) / x


@functools.lru_cache(maxsize=None)
def correct(func, x):
    """Correctly rounded and saturated result and its overflow flag."""
    value = correct_value(func, x)
    if value is None:
        return {EXP: INT16_MAX, LOG: INT16_MIN, SQRT: 0, RECIP: INT16_MAX}[func], True
    rounded = round_even(value)
    if rounded > INT16_MAX:
        return INT16_MAX, True
    if rounded < INT16_MIN:
        return INT16_MIN, True
    return rounded, False


def thresholds():
    """Input bounds of the overflow flag, read off the correctly rounded results."""
    exp_overflow = [x for x in range(INT16_MIN, INT16_MAX + 1) if correct(EXP, x)[1]]
    recip_positive = [x for x in range(1, INT16_MAX + 1) if correct(RECIP, x)[1]]
    recip_negative = [x for x in range(INT16_MIN, 0) if correct(RECIP, x)[1]]
    bounds = {
        "EXP_OVERFLOW_MIN": exp_overflow[0],
        "RECIP_POS_OVERFLOW_MAX": recip_positive[-1],
        "RECIP_NEG_OVERFLOW_MIN": recip_negative[0],
    }
    require(exp_overflow == list(range(exp_overflow[0], INT16_MAX + 1)), "EXP overflow bound")
    require(recip_positive == list(range(1, recip_positive[-1] + 1)), "RECIP positive bound")
    require(recip_negative == list(range(recip_negative[0], 0)), "RECIP negative bound")
    return bounds


# Bit-exact model of pgn_func_unit
def special(func, x, bounds):
    """Special result and overflow flag decoded from the input."""
    if func == EXP and x >= bounds["EXP_OVERFLOW_MIN"]:
        return SPECIAL_MAX, True
    if func == LOG and x <= 0:
        return SPECIAL_MIN, True
    if func == SQRT and x <= 0:
        return SPECIAL_ZERO, x < 0
    if func == RECIP:
        if 0 <= x <= bounds["RECIP_POS_OVERFLOW_MAX"]:
            return SPECIAL_MAX, True
        if bounds["RECIP_NEG_OVERFLOW_MIN"] <= x < 0:
            return SPECIAL_MIN, True
    return SPECIAL_NONE, False


def model(func, x, bounds):
    """Output and overflow flag of the unit for one input."""
    kind, overflow = special(func, x, bounds)

    # Scale
    negate = func == RECIP and x < 0
    factor = EXP_SCALE if func == EXP else (-1 if negate else 1)
    product = x * factor
    require(fits_signed(product, PRODUCT_WIDTH), f"product of {x}")

    # Normalize
    exponent = 0
    if func == EXP:
        integer = product >> EXP_FRAC_BITS
        fraction = product & ((1 << EXP_FRAC_BITS) - 1)
        segment = fraction >> (EXP_FRAC_BITS - SEGMENT_BITS)
        step = (fraction >> (EXP_FRAC_BITS - SEGMENT_BITS - STEP_BITS)) & ((1 << STEP_BITS) - 1)
        scale_shift = VALUE_FRAC_BITS - EXP_OUT_FRAC - min(integer, 0)
        shift = min(scale_shift, EXP_SHIFT_LIMIT)
    else:
        magnitude = product & 0xFFFF
        if magnitude == 0:
            require(kind != SPECIAL_NONE, f"{NAMES[func]} {x} has no magnitude")
            return SPECIAL_VALUE[kind], overflow, None
        zeros = 16 - magnitude.bit_length()
        exponent = 15 - zeros
        normal = (magnitude << zeros) & 0xFFFF
        if func == SQRT:
            segment = ((exponent & 1) << (SEGMENT_BITS - 1)) | ((normal >> 9) & 0x3F)
            step = (normal & 0x1FF) << (STEP_BITS - 9)
            shift = SQRT_SHIFT - (exponent >> 1)
        else:
            segment = (normal >> 8) & 0x7F
            step = (normal & 0xFF) << (STEP_BITS - 8)
            if func == LOG:
                shift = LOG_SHIFT
            else:
                shift = RECIP_SHIFT + exponent
        scale_shift = shift
    require(fits_unsigned(shift, SHIFT_WIDTH), f"{NAMES[func]} {x} shift {shift}")

    # Interpolate
    base, slope = TABLE[func][segment]
    value = (base << STEP_BITS) + slope * step
    require(fits_signed(value, VALUE_WIDTH), f"{NAMES[func]} {x} value {value}")

    # Offset or round, then denormalize
    if func == LOG:
        rounding = LOG_OFFSETS[exponent]
    else:
        rounding = 1 << (shift - 1)
    total = rounding - value if negate else rounding + value
    require(fits_signed(total, SUM_WIDTH), f"{NAMES[func]} {x} sum {total}")
    result = total >> shift

    # The unit keeps 16 bits of the result, so every result that counts must fit them
    if kind != SPECIAL_NONE:
        return SPECIAL_VALUE[kind], overflow, None
    require(INT16_MIN <= result <= INT16_MAX, f"{NAMES[func]} {x} result {result} needs a clamp")
    return result, overflow, Fraction(total - (1 << (shift - 1)), 1 << scale_shift)


def verify(bounds):
    """Check the model against the correctly rounded results on every input."""
    failures = 0
    words = []
    for func in range(4):
        worst = 0
        worst_unrounded = Decimal(0)
        histogram = {}
        for x in range(INT16_MIN, INT16_MAX + 1):
            expected, expected_overflow = correct(func, x)
            result, overflow, unrounded = model(func, x, bounds)
            words.append((int(overflow) << 16) | (result & 0xFFFF))
            error = result - expected
            histogram[error] = histogram.get(error, 0) + 1
            worst = max(worst, abs(error))
            if unrounded is not None:
                exact = correct_value(func, x)
                difference = abs(Decimal(unrounded.numerator) / unrounded.denominator - exact)
                worst_unrounded = max(worst_unrounded, difference)
            if abs(error) > 1 or overflow != expected_overflow:
                failures += 1
                if failures <= 10:
                    print(f"gen_tables: {NAMES[func]} x {x}: {result} overflow {int(overflow)}, "
                          f"expected {expected} overflow {int(expected_overflow)}")
        spread = ", ".join(f"{error:+d}: {count}" for error, count in sorted(histogram.items()))
        print(f"gen_tables: {NAMES[func]} worst error {worst} LSB ({spread}), "
              f"before rounding {float(worst_unrounded):.3f} LSB")

    # Order the words by function, then by input bit pattern
    for func in range(4):
        block = words[func << 16:(func + 1) << 16]
        words[func << 16:(func + 1) << 16] = block[1 << 15:] + block[:1 << 15]
    return failures, words


# Degree scalars
def degree_scalars(degree):
    clamped = max(degree, 1)
    inv_sqrt = round_even(Decimal(1 << 14) / Decimal(clamped).sqrt())
    inv = round_even(Decimal(1 << 14) / clamped)
    log1p = round_even(Decimal(degree + 1).ln() * (1 << 11))
    for value in (inv_sqrt, inv, log1p):
        require(INT16_MIN <= value <= INT16_MAX, f"degree {degree} scalar {value}")
    return inv_sqrt, inv, log1p


# SystemVerilog writers
def hex_field(value, width):
    return f"{width}'h{value & ((1 << width) - 1):0{(width + 3) // 4}x}"


def signed_decimal(value, width):
    return f"-{width}'sd{-value}" if value < 0 else f"{width}'sd{value}"


def package_text(bounds):
    lines = [
        "// Function unit tables, generated by rtl/gen/gen_tables.py, do not edit",
        "",
        "package pgn_func_table_pkg;",
        "",
        "  // Pipeline depth of pgn_func_unit",
        f"  localparam int unsigned FUNC_LATENCY = {LATENCY};",
        "",
        "  // Datapath formats",
        f"  localparam int unsigned FUNC_SEGMENT_W = {SEGMENT_BITS};",
        f"  localparam int unsigned FUNC_STEP_W = {STEP_BITS};",
        f"  localparam int unsigned FUNC_BASE_W = {BASE_WIDTH};",
        f"  localparam int unsigned FUNC_SLOPE_W = {SLOPE_WIDTH};",
        f"  localparam int unsigned FUNC_SCALE_W = {SCALE_WIDTH};",
        f"  localparam int unsigned FUNC_PRODUCT_W = {PRODUCT_WIDTH};",
        f"  localparam int unsigned FUNC_VALUE_W = {VALUE_WIDTH};",
        f"  localparam int unsigned FUNC_SUM_W = {SUM_WIDTH};",
        f"  localparam int unsigned FUNC_SHIFT_W = {SHIFT_WIDTH};",
        f"  localparam int unsigned FUNC_EXPONENT_W = {EXPONENT_WIDTH};",
        f"  localparam int unsigned FUNC_ADDRESS_W = {ADDRESS_WIDTH};",
        "",
        "  // EXP scaling by log2(e), 18 fraction bits",
        f"  localparam logic signed [FUNC_SCALE_W-1:0] EXP_SCALE = {signed_decimal(EXP_SCALE, SCALE_WIDTH)};",
        f"  localparam int unsigned EXP_FRAC_W = {EXP_FRAC_BITS};",
        "",
        "  // Denormalizing shifts",
        f"  localparam int unsigned EXP_SHIFT = {VALUE_FRAC_BITS - EXP_OUT_FRAC};",
        f"  localparam int unsigned EXP_SHIFT_LIMIT = {EXP_SHIFT_LIMIT};",
        f"  localparam int unsigned LOG_SHIFT = {LOG_SHIFT};",
        f"  localparam int unsigned SQRT_SHIFT = {SQRT_SHIFT};",
        f"  localparam int unsigned RECIP_SHIFT = {RECIP_SHIFT};",
        "",
        "  // Inputs whose correctly rounded result overflows",
    ]
    for name in ("EXP_OVERFLOW_MIN", "RECIP_POS_OVERFLOW_MAX", "RECIP_NEG_OVERFLOW_MIN"):
        lines.append(f"  localparam logic signed [15:0] {name} = {signed_decimal(bounds[name], 16)};")
    lines += [
        "",
        "  // Segment base and slope",
        "  typedef struct packed {",
        "    logic [FUNC_BASE_W-1:0]         base;",
        "    logic signed [FUNC_SLOPE_W-1:0] slope;",
        "  } func_entry_t;",
        "",
        "  // LOG exponent term plus the rounding half",
        "  function automatic logic signed [FUNC_SUM_W-1:0] log_offset(",
        "      input logic [FUNC_EXPONENT_W-1:0] exponent);",
        "    logic signed [FUNC_SUM_W-1:0] offset;",
        "    case (exponent)",
    ]
    labels = [f"{EXPONENT_WIDTH}'d{exponent}:" for exponent in range(len(LOG_OFFSETS))]
    for label, offset in zip(labels, LOG_OFFSETS):
        lines.append(f"      {label:<{max(map(len, labels))}} offset = "
                     f"{signed_decimal(offset, SUM_WIDTH)};")
    lines += [
        "    endcase",
        "    return offset;",
        "  endfunction",
        "",
        "  // Segment table, addressed by function and segment",
        "  function automatic func_entry_t func_entry(input logic [FUNC_ADDRESS_W-1:0] address);",
        "    func_entry_t entry;",
        "    case (address)",
    ]
    for func in range(4):
        for segment, (base, slope) in enumerate(TABLE[func]):
            address = (func << SEGMENT_BITS) | segment
            lines.append(f"      {hex_field(address, ADDRESS_WIDTH)}: entry = '{{"
                         f"{hex_field(base, BASE_WIDTH)}, {hex_field(slope, SLOPE_WIDTH)}}};")
    lines += [
        "    endcase",
        "    return entry;",
        "  endfunction",
        "",
        "endpackage",
        "",
    ]
    return "\n".join(lines)


def degree_rom_text():
    lines = [
        "// Degree scalar table, generated by rtl/gen/gen_tables.py, do not edit",
        "",
        "module pgn_degree_rom",
        "  import pgn_pkg::*;",
        "(",
        "    input  logic                       clk,",
        "    input  logic                       rst_n,",
        "    input  logic                       in_valid,",
        "    input  logic        [DEGREE_W-1:0] in_degree,",
        "    output logic                       out_valid,",
        "    output logic signed [  DATA_W-1:0] out_inv_sqrt,",
        "    output logic signed [  DATA_W-1:0] out_inv,",
        "    output logic signed [  DATA_W-1:0] out_log1p",
        ");",
        "",
        "  typedef struct packed {",
        "    logic signed [DATA_W-1:0] inv_sqrt;",
        "    logic signed [DATA_W-1:0] inv;",
        "    logic signed [DATA_W-1:0] log1p;",
        "  } degree_entry_t;",
        "",
        "  degree_entry_t entry;",
        "",
        "  // Look up",
        "  always_comb begin",
        "    case (in_degree)",
    ]
    for degree in range(DEGREE_MAX + 1):
        inv_sqrt, inv, log1p = degree_scalars(degree)
        lines.append(f"      {DEGREE_WIDTH}'d{degree}: entry = '{{"
                     f"{hex_field(inv_sqrt, 16)}, {hex_field(inv, 16)}, {hex_field(log1p, 16)}}};")
    lines += [
        "      default: entry = '0;",
        "    endcase",
        "  end",
        "",
        "  // Register the scalars",
        "  always_ff @(posedge clk) begin",
        "    if (!rst_n) begin",
        "      out_valid <= 1'b0;",
        "    end else begin",
        "      out_valid <= in_valid;",
        "    end",
        "  end",
        "",
        "  always_ff @(posedge clk) begin",
        "    if (in_valid) begin",
        "      out_inv_sqrt <= entry.inv_sqrt;",
        "      out_inv      <= entry.inv;",
        "      out_log1p    <= entry.log1p;",
        "    end",
        "  end",
        "",
        "endmodule",
        "",
    ]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", type=Path, default=Path(__file__).resolve().parents[1] / "engine",
                        help="folder of the generated files (default rtl/engine)")
    parser.add_argument("--check", action="store_true",
                        help="compare with the files in place instead of writing them")
    parser.add_argument("--model", type=Path,
                        help="also write the unit's result for every input to this memory file")
    args = parser.parse_args()

    # Verify before writing anything
    print("gen_tables: deriving overflow bounds")
    bounds = thresholds()
    for name, value in bounds.items():
        print(f"gen_tables: {name} = {value}")
    print("gen_tables: verifying every input of every function")
    failures, words = verify(bounds)
    if failures:
        print(f"gen_tables: FAIL, {failures} inputs off by more than one LSB or with a wrong flag")
        return 1

    outputs = {
        "pgn_func_table_pkg.sv": package_text(bounds),
        "pgn_degree_rom.sv": degree_rom_text(),
    }
    stale = 0
    for name, text in outputs.items():
        path = args.out / name
        if args.check:
            if not path.exists() or path.read_text() != text:
                print(f"gen_tables: {path} differs from the generator")
                stale += 1
        else:
            path.write_text(text)
            print(f"gen_tables: wrote {path}")
    if stale:
        return 1

    # Write under a temporary name, so a concurrent run never reads half a file
    if args.model:
        args.model.parent.mkdir(parents=True, exist_ok=True)
        temporary = args.model.with_name(f"{args.model.name}.{os.getpid()}")
        temporary.write_text("".join(f"{word:05x}\n" for word in words))
        os.replace(temporary, args.model)
        print(f"gen_tables: wrote {len(words)} model results to {args.model}")
    print("gen_tables: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
