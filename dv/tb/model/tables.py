"""Constant tables of the sampling arithmetic, built from their defining formulas."""
import math
from fractions import Fraction


# log2 of the mantissa, Q.8, decided exactly: 256*log2(1 + k/128) + 1/2 is never
# within 1e-6 of an integer, which the self-check asserts
T_LOG = [math.floor(256 * math.log2(1 + k / 128) + 0.5) for k in range(128)]

LOGK = [None, 0, 256, 406, 512, 594, 662, 719, 768, 812, 850, 886, 918, 947, 975, 1000, 1024]

T_RCP = [Fraction((2 * 65536 * 256 + (257 + 2 * k)) // (2 * (257 + 2 * k)), 65536) for k in range(128)]
T_RCP_F32 = [float(value) for value in T_RCP]


def _probe_offset(count, index):
    # floor(65536 * (i / (N + 1) - 1/2) + 1/2), exact
    return math.floor(Fraction(65536 * index, count + 1) - 32768 + Fraction(1, 2))


PROBE = {count: [None] + [_probe_offset(count, i) for i in range(1, count + 1)] for count in range(1, 17)}


def srgb_linear(c):
    if c <= 0.04045:
        return c / 12.92
    return ((c + 0.055) / 1.055) ** 2.4


def _srgb_entry(code):
    # linear value rounded to 13 significant bits
    if code == 0:
        return 0.0
    value = srgb_linear(code / 255)
    exponent = math.frexp(value)[1] - 1
    return math.ldexp(math.floor(math.ldexp(value, 12 - exponent) + 0.5), exponent - 12)


SRGB = [_srgb_entry(code) for code in range(256)]

# Channel denominators and the final scale Q = 3 * N * D
DENOMINATORS = (1, 3, 255, 1023)


def _ceil_log2(value):
    return (value - 1).bit_length()


def scale_shift(q):
    """k(Q) = -ceil(log2 Q)."""
    return -_ceil_log2(q)


def _scale_constant(q):
    # floor(2^(15 - k) / Q + 1/2), with k = -ceil(log2 Q)
    return (2 ** (16 + _ceil_log2(q)) + q) // (2 * q)


SCALE = {3 * n * d: _scale_constant(3 * n * d) for n in range(1, 17) for d in DENOMINATORS}
