"""Constant tables of the sampling arithmetic, built from their defining formulas."""
import math
from fractions import Fraction

from .fp import round_f32


def nearest_f32(value):
    """RNE binary32 of an exact rational (no double rounding)."""
    value = Fraction(value)
    if value == 0:
        return 0.0
    sign = -1.0 if value < 0 else 1.0
    value = abs(value)
    exponent = math.floor(math.log2(value.numerator) - math.log2(value.denominator))
    # fix the estimate so that 2^exponent <= value < 2^(exponent + 1)
    while Fraction(2) ** exponent > value:
        exponent -= 1
    while Fraction(2) ** (exponent + 1) <= value:
        exponent += 1
    scale = Fraction(2) ** (23 - exponent)
    scaled = value * scale
    whole = math.floor(scaled)
    rest = scaled - whole
    if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and whole % 2 == 1):
        whole += 1
    return sign * float(Fraction(whole) / scale)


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
AVERAGE = {count: math.floor(Fraction(65536, count) + Fraction(1, 2)) / 65536 for count in range(1, 17)}

UNORM8 = [nearest_f32(Fraction(v, 255)) for v in range(256)]
UNORM10 = [nearest_f32(Fraction(v, 1023)) for v in range(1024)]
UNORM2 = [nearest_f32(Fraction(v, 3)) for v in range(4)]


def srgb_linear(c):
    if c <= 0.04045:
        return c / 12.92
    return ((c + 0.055) / 1.055) ** 2.4


SRGB = [round_f32(srgb_linear(v / 255)) for v in range(256)]

ONE_THIRD = 0.3333333432674408  # 0x3EAAAAAB
