"""Float64 values with a bound on the fixed-point result's distance from them."""

import numpy as np

# Error of a table function beyond the correctly rounded result, in LSB of its output
TABLE_LSB = 1.5


class Bounded:
    """A float64 value and a bound on how far the fixed-point result lies from it."""

    def __init__(self, value, bound=0.0):
        self.value = np.asarray(value, dtype=np.float64)
        self.bound = np.broadcast_to(np.asarray(bound, dtype=np.float64),
                                     self.value.shape).copy()

    def __add__(self, other):
        other = exact(other)
        return Bounded(self.value + other.value, self.bound + other.bound)

    def __sub__(self, other):
        other = exact(other)
        return Bounded(self.value - other.value, self.bound + other.bound)

    def __mul__(self, other):
        other = exact(other)
        bound = np.abs(self.value) * other.bound + np.abs(other.value) * self.bound + \
            self.bound * other.bound
        return Bounded(self.value * other.value, bound)

    def __getitem__(self, index):
        return Bounded(self.value[index], self.bound[index])

    def rounded(self, fraction_bits):
        """Rounding to a format with the given fraction bits adds half an LSB."""
        return Bounded(self.value, self.bound + 2.0 ** -(fraction_bits + 1))


def exact(item):
    return item if isinstance(item, Bounded) else Bounded(item, 0.0)


def relu(item):
    return Bounded(np.maximum(item.value, 0.0), item.bound)


def leaky_relu(item, slope):
    """LeakyReLU with a slope below 1 is 1-Lipschitz, so the bound is kept."""
    return Bounded(np.where(item.value >= 0, item.value, slope * item.value), item.bound)


def gemm(weights, inputs):
    """weights[out][in] applied to rows of inputs, exact in the accumulator."""
    return Bounded(inputs.value @ weights.T, inputs.bound @ np.abs(weights).T)


def exp_nonpositive(item, out_bits):
    """exp of a value whose fixed-point and float64 versions are both at most 0."""
    high = np.minimum(item.value + item.bound, 0.0)
    bound = np.exp(high) * item.bound + TABLE_LSB * 2.0 ** -out_bits
    return Bounded(np.exp(item.value), bound)


def reciprocal(item, out_bits):
    """1/x for a positive x whose bound is smaller than its value."""
    low = item.value - item.bound
    if np.any(low <= 0):
        raise ValueError("reciprocal bound not below the value")
    bound = item.bound / (item.value * low) + TABLE_LSB * 2.0 ** -out_bits
    return Bounded(1.0 / item.value, bound)


def square_root(item, out_bits):
    """sqrt of a non-negative value, using the smaller of two bounds on the difference."""
    value = np.sqrt(np.maximum(item.value, 0.0))
    with np.errstate(divide="ignore", invalid="ignore"):
        slope = np.where(value > 0, item.bound / np.maximum(value, 1e-300), np.inf)
    bound = np.minimum(np.sqrt(item.bound), slope) + TABLE_LSB * 2.0 ** -out_bits
    return Bounded(value, bound)
