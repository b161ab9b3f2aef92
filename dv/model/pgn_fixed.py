"""Perugia-GNN fixed-point arithmetic and table functions."""

from decimal import ROUND_HALF_EVEN, Context, Decimal
from fractions import Fraction

INT16_MIN = -(1 << 15)
INT16_MAX = (1 << 15) - 1

FUNC_EXP = 0
FUNC_LOG = 1
FUNC_SQRT = 2
FUNC_RECIP = 3
FUNC_NAMES = ("EXP", "LOG", "SQRT", "RECIP")

EXP_SCALE = 378194
EXP_OVERFLOW_MIN = 1420
RECIP_POS_OVERFLOW_MAX = 128
RECIP_NEG_OVERFLOW_MIN = -127

_CONTEXT = Context(prec=60)


def rne(value):
    """Round a Fraction (or int) half to even."""
    value = Fraction(value)
    floor = value.numerator // value.denominator
    rest = value - floor
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and floor % 2 == 1):
        return floor + 1
    return floor


def rne_decimal(value):
    return int(value.to_integral_value(rounding=ROUND_HALF_EVEN))


def sat16(value):
    """Saturate to INT16, returning (result, saturated)."""
    if value > INT16_MAX:
        return INT16_MAX, True
    if value < INT16_MIN:
        return INT16_MIN, True
    return value, False


def round_shift(value, shift):
    """value / 2^shift rounded half to even, unsaturated."""
    if shift == 0:
        return value
    return rne(Fraction(value, 1 << shift))


def round_sat16(value, shift):
    """value / 2^shift rounded half to even and saturated, returning (result, saturated)."""
    return sat16(round_shift(value, shift))


def to_signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


# Table contents


def _pow2(value):
    return _CONTEXT.exp(_CONTEXT.multiply(value, _CONTEXT.ln(Decimal(2))))


def _table_function(func, segment):
    """F, a and b of one segment, as Decimals."""
    if func == FUNC_EXP:
        start = Decimal(segment) / Decimal(128)
        return _pow2, start, start + Decimal(1) / Decimal(128)
    if func == FUNC_LOG:
        start = 1 + Decimal(segment) / Decimal(128)
        return _CONTEXT.ln, start, start + Decimal(1) / Decimal(128)
    if func == FUNC_SQRT:
        if segment < 64:
            start = 1 + Decimal(segment) / Decimal(64)
            return _CONTEXT.sqrt, start, start + Decimal(1) / Decimal(64)
        start = 1 + Decimal(segment - 64) / Decimal(64)
        return (lambda w: _CONTEXT.sqrt(2 * w)), start, start + Decimal(1) / Decimal(64)
    start = 1 + Decimal(segment) / Decimal(128)
    return (lambda w: _CONTEXT.divide(Decimal(1), w)), start, start + Decimal(1) / Decimal(128)


def _build_tables():
    tables = []
    scale = Decimal(1 << 17)
    for func in range(4):
        entries = []
        for segment in range(128):
            function, start, end = _table_function(func, segment)
            middle = (start + end) / 2
            low = function(start)
            mid = function(middle)
            high = function(end)
            base = rne_decimal(scale * (3 * low + 2 * mid - high) / 4)
            slope = rne_decimal(scale * (high - low))
            entries.append((base, slope))
        tables.append(entries)
    return tables


_TABLES = None


def tables():
    global _TABLES
    if _TABLES is None:
        _TABLES = _build_tables()
    return _TABLES


# Table functions

_LOG_OFFSETS = {}


def _log_offset(leading):
    if leading not in _LOG_OFFSETS:
        offset = rne_decimal((leading - 4) * _CONTEXT.ln(Decimal(2)) * Decimal(1 << 17)) * 1024
        _LOG_OFFSETS[leading] = offset + (1 << 15)
    return _LOG_OFFSETS[leading]



def _special(func, x):
    if func == FUNC_EXP and x >= EXP_OVERFLOW_MIN:
        return INT16_MAX, True
    if func == FUNC_LOG and x <= 0:
        return INT16_MIN, True
    if func == FUNC_SQRT and x < 0:
        return 0, True
    if func == FUNC_SQRT and x == 0:
        return 0, False
    if func == FUNC_RECIP and 0 <= x <= RECIP_POS_OVERFLOW_MAX:
        return INT16_MAX, True
    if func == FUNC_RECIP and RECIP_NEG_OVERFLOW_MIN <= x <= -1:
        return INT16_MIN, True
    return None


def table_function(func, x):
    """Result and overflow flag of the function unit for a signed INT16 argument."""
    special = _special(func, x)
    if special is not None:
        return special
    if func == FUNC_EXP:
        product = x * EXP_SCALE
    elif func == FUNC_RECIP and x < 0:
        product = -x
    else:
        product = x

    if func == FUNC_EXP:
        exponent = product >> 29
        fraction = product & ((1 << 29) - 1)
        segment = fraction >> 22
        step = (fraction >> 12) & 0x3FF
        if -16 <= exponent <= -1:
            shift = 13 - exponent
        elif exponent < -16:
            shift = 29
        else:
            shift = 13
        leading = 0
    else:
        magnitude = product & 0xFFFF
        zeros = 16 - magnitude.bit_length()
        leading = 15 - zeros
        mantissa = (magnitude << zeros) & 0x7FFF
        if func == FUNC_LOG:
            segment = mantissa >> 8
            step = 4 * (mantissa & 0xFF)
            shift = 16
        elif func == FUNC_SQRT:
            segment = 64 * (leading % 2) + (mantissa >> 9)
            step = 2 * (mantissa & 0x1FF)
            shift = 20 - leading // 2
        else:
            segment = mantissa >> 8
            step = 4 * (mantissa & 0xFF)
            shift = 5 + leading

    base, slope = tables()[func][segment]
    value = base * 1024 + slope * step
    if func == FUNC_LOG:
        offset = _log_offset(leading)
    else:
        offset = 1 << (shift - 1)
    if func == FUNC_RECIP and x < 0:
        total = offset - value
    else:
        total = offset + value
    return total >> shift, False


def correctly_rounded(func, x):
    """Correctly rounded and saturated result and the exact overflow flag."""
    if func == FUNC_EXP:
        exact = _CONTEXT.exp(Decimal(x) / Decimal(1 << 11)) * Decimal(1 << 14)
    elif func == FUNC_LOG:
        if x <= 0:
            return INT16_MIN, True
        exact = _CONTEXT.ln(Decimal(x) / Decimal(16)) * Decimal(1 << 11)
    elif func == FUNC_SQRT:
        if x < 0:
            return 0, True
        exact = _CONTEXT.sqrt(Decimal(x) / Decimal(256)) * Decimal(1 << 11)
    else:
        if x == 0:
            return INT16_MAX, True
        exact = _CONTEXT.divide(Decimal(256 << 14), Decimal(x))
    return sat16(rne_decimal(exact))


# Degree scalars


def degree_scalars(degree):
    """s0 to s3 of a node with in-degree d."""
    clamped = Decimal(max(degree, 1))
    inv_sqrt = rne_decimal(_CONTEXT.divide(Decimal(1 << 14), _CONTEXT.sqrt(clamped)))
    inv = rne_decimal(_CONTEXT.divide(Decimal(1 << 14), clamped))
    log1p = rne_decimal(_CONTEXT.ln(Decimal(degree + 1)) * Decimal(1 << 11))
    return [inv_sqrt, inv, log1p, degree]


def inverse_count(count):
    """inv(n) = RNE(2^14 / max(n, 1))."""
    return rne(Fraction(1 << 14, max(count, 1)))
